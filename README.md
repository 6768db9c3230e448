# Fritillary-AER

Fritillary-AER is a five-port, lossless multicast address-event router for 2D
torus fabrics of neuro-core tiles. It carries 64-bit single-flit events on
three virtual channels, looks each spike up in a 4,096-tree route table, copies
it to every output the entry names, and tells the local core when all spikes
of a timestep have arrived. One instance sits in every tile, and the same
netlist serves every position of tori from 1x1 to 256x256.

This is version 1.0 of the router, a pre-release. A release passes `make pnr`,
and the unit layouts of this version do not meet their budgets (see known
issues). Its `ID` register reads `0x46410180`.

```
             north link            south link
                 |                     |
   west  +-------v---------------------v-------+  east
   link ->| input port -> route unit (table)   |-> link
          |     |  slot pools, 8 flits per VC  |
          |     v                              |
          | multicast allocator -> crossbar ---+--> output ports (credits,
          |     ^            flush unit -------+     link registers, VC2 mark)
          |     |                              |
          | local port: injection, ejection,   |
          |             release                |
          | management: APB4, remote access,   |
          |             error counters         |
          +------------------------------------+
              |  AXI4-Stream in/out, release  |  APB4
                         neuro-core
```

## Features

- Four credit-based torus ports and an AXI4-Stream local port, all 64 bits.
- VC0 and VC1 for spikes on either side of each ring's dateline, VC2 for
  management with a critical bubble per ring. An output whose only VC2 credit
  is the bubble hands it upstream, so remote access works with any initial
  credit count from 1 to 8.
- Route table of 4,096 five-bit output masks per input, in one
  `fakeram7_2048x39` macro each, writable per entry at any time.
- Turn, U-turn, dateline and disabled-port checks with per-branch counting.
- Separable multicast allocation where a blocked branch never holds its
  siblings, with a round-robin pointer per output and VC.
- Hardware flush of timesteps: flush tokens, per-channel flags, a release
  strobe per step, and a hold of the core that keeps the fabric within two
  steps.
- APB4 registers, in-band remote reads and writes over VC2 with a stated
  ordering per source and destination, 13 error classes with sticky status and
  saturating counters.
- Build options for reduced configurations (torus ports present, slots per VC,
  table depth). The shipped build is the full five-port router.

The interface is specified in [doc/interface.rst](doc/interface.rst), the
design is explained in [doc/architecture.rst](doc/architecture.rst), and the
design review is kept in [doc/design_review.rst](doc/design_review.rst). The
register header for software is [sw/fa_regs.h](sw/fa_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Synthesizable RTL (`fa_router.f`), bound checkers and cover modules (`fa_chk.f`) |
| `dv/` | Reference model in C (`dv/ref`), testbenches (`dv/tb`), macro simulation model, test list, coverage report, mutation table |
| `formal/` | SymbiYosys harness and proofs on the reduced three-port router |
| `model/` | Murphi models of the flush protocol and of VC2 flow control |
| `syn/` | Elaboration script, synthesis and layout configurations, constraints |
| `sw/` | C register header |
| `doc/` | Specification, architecture, design review |

## Use

The test command is `make ci`. It runs lint, elaboration, every test in
`dv/tests.list` with coverage, the coverage report, the formal proofs and the
mutation table, and ends with the line `N passed, N failed`. CI calls it
through `.ci/run`, which installs the Debian packages it needs. The tools
needed are Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
yices, eqy, ccache, gcc and GNU make.

`make ci` takes its job count from `nproc`, so it uses the cores it is given,
including a `taskset` mask. The bench builds share one pool of make jobs, the
tests run side by side, and the mutation rows run under one make whose job
slots their rebuilds share. One run of `.ci/run` on a fresh clone with an
empty `HOME`, held to two cores with `taskset -c 0,1`, took 73 minutes
(4,389 s) and ended with `104 passed, 0 failed` and the known progress proof.
Other jobs kept the 8-core machine at a load average of about 5 to 20 during
that run. The bench builds took 20 minutes, the tests 5, `make formal` 2.5 and
`make mutants` 46, and lint, elaboration and the coverage report together
took under a minute. That run was of the tree before the VC2 tests of reset in flight and
of contention were added. Those seven tests (two of them seed runs listed as
known failures) took 1,192 s of test time on one core each in a later run of
`.ci/run` held to six cores with `taskset -c 2-7`, so on two cores they add
about ten minutes to the 73, which has not been measured. That six-core run,
of this tree before the three VC2 contention cover points were added, took
59 minutes and ended with `109 passed, 0 failed` and three known failures,
while other jobs kept the 8-core machine at a load average of 13 to 20. The
half-hour aim on eight cores has not been measured on a quiet machine.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build with its checkers |
| `make elab` | Yosys elaboration of the whole router: no latch, loop, undriven or multiply driven net |
| `make test` | Reference model self-test, unit and top-level testbenches, every test from a random initial state seeded from its name |
| `make coverage` | `make test` with the single-router and unit benches built for coverage, then line, branch and cover point figures from that run |
| `make formal` | SymbiYosys proofs on the reduced three-port router, one line per property, and the harness's reachability covers |
| `make mutants` | Each row of the mutation table on its own copy of the tree, against its test or eqy proof. A row's bench is rebuilt from the objects of the test bench, recompiling only the generated files that its fault changes |
| `make model` | Murphi models (outside CI, installs rumur) |
| `make synth` | Stock OpenROAD flow synthesis of the full router and slow-corner timing (outside CI) |
| `make pnr` | Layout of each unit at full size with the stock OpenROAD flow, and its sign-off check (outside CI) |
| `make pnr-budgets` | Synthesis of the full router with its unit hierarchy kept, and the arrival and required time of every unit port for the layout budgets (outside CI) |
| `make gatesim` | The `make synth` netlist in one router test (Verilator) and from X through reset (Icarus) (outside CI) |

The full router is about 94,000 cells, past the 40,000 cells that a layout on
these machines can take. We therefore lay out each unit on its own at full
size, from one configuration (`syn/pnr/config.mk`) and one SDC
(`syn/pnr/constraint.sdc`). Yosys with `read_slang` does not accept interface
ports on the top module, so every unit is laid out inside a thin wrapper in
`syn/pnr` that only gives it flat ports. Port delays are budgeted from the full
router synthesized with its unit hierarchy kept (`make pnr-budgets`), because
the flat `make synth` netlist has no unit boundaries left to time. Only the
east instance of the input port, route unit and output port is laid out. The
other instances differ only in port constants, and their budgets are the worst
over every instance.

## Measured results

The targets are the requirements' figures. Every figure below was measured
by the make target named beside it.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Hop latency, idle router, every input to every output, every multicast branch | 3 cycles | 3 cycles for every pair, local to local included | `make test` (`router.latency`) |
| Output busy under saturation, weighted single-destination traffic | at least 70% on every output | east 82.1%, west 82.2%, north 88.2%, south 89.1%, local 86.0% (seed 1). Seeds 2 and 3, run by hand on the same bench with `+seed=`: lowest output 82.8% and 81.1% | `make test` (`router.saturation`) |
| Release after the last token, idle 4x4 torus | at most 3 cycles per hop of the longest token path plus 8 | 46 cycles against a bound of 50 (longest path 14 links) | `make test` (`torus.release_latency`) |
| Clock, ASAP7 slow corner, after synthesis | 400 MHz (2.5 ns) | worst setup slack 299 ps, no negative slack, 95,027 cells | `make synth` |
| Line coverage of the RTL | at least 90% | 99.6% (230 of 231 points) | `make coverage` |
| Branch coverage of the RTL | at least 90% | 96.2% (229 of 238 points) | `make coverage` |
| Cover points of the test plan | every point hit | 115 of 115 hit | `make coverage` |
| Formal proofs, reduced router (east, west, local, 2 slots per VC, 4-word table) | no loss or duplication, credit bounds, no token ahead of a spike of its parity, progress within a bound | loss (k-induction, depth 3), credit and flush (depth 6) proved. Progress not closed (see known issues) | `make formal` |
| Mutation table, 30 deliberate test bugs | every row killed or proved equivalent, at most two waived | 27 killed, 2 proved equivalent with eqy (M11, M28), 1 waived with its reason (M09) | `make mutants` |
| Synthesized netlist in a router test | passes one top-level test | passed `router.unicast_multicast` before the bench wrapper change, not rerun on this tree (see known issues) | `make gatesim` (`gatesim-router`) |
| Reset from X, synthesized netlist | every control output known after reset | known on the last reset cycle and the 64 cycles after | `make gatesim` (`gatesim-reset`) |
| Layout per unit, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | not met. 6 of 8 units routed with no DRC violation and no unrouted net, each missing WC setup (-34.5 ps to -167.4 ps). `fa_mc_alloc` and `fa_input_port` not routed (see the table below and known issues) | `make pnr` |

Unit layouts, each from `make pnr UNIT=<unit>` with the budgets of
`make pnr-budgets`, read by `make pnr-check` (slack in ps):

| Unit | Cells | WC setup | BC setup | WC hold | BC hold | DRC | Unrouted |
|---|---|---|---|---|---|---|---|
| `fa_mc_alloc` | 20,164 after synthesis | -150.0 after global route | - | - | +21.0 after global route | not routed | - |
| `fa_input_port` | 18,833 after synthesis | -231.7 after global route | - | - | +0.6 after global route | not routed | - |
| `fa_route_unit` (with its macro) | 1,669 | -34.5 | +12.2 | +39.2 | +6.7 | 0 | 0 |
| `fa_crossbar` | 2,890 | -54.7 | +40.0 | +60.0 | +60.0 | 0 | 0 |
| `fa_output_port` | 838 | -52.8 | +94.8 | +31.3 | +18.6 | 0 | 0 |
| `fa_flush_unit` | 758 | -87.1 | +66.1 | +31.3 | +25.0 | 0 | 0 |
| `fa_local_port` | 2,242 | -72.1 | +34.6 | +22.9 | +21.3 | 0 | 0 |
| `fa_mgmt` | 14,955 | -167.4 | -11.5 | +39.5 | +18.1 | 0 | 0 |

The synthesis figure has ideal clocks and no wire load. The line and branch
figures count Verilator's points (a line point is a block of statements, a
branch point one arm of a condition). `make model` checks the flush protocol
models and the VC2 flow-control model, each with negative variants that must
fail. Its last run passed the VC2 models and their variants, and stopped the
two flush models at the time limit (see known issues).

## Known issues

Each line is an open item with its reason. A test listed as known stays in
the suite, and `make ci` lists it without counting it.

- `formal-progress` is not closed. Its k-induction at depth 17 on the
  allocator of the reduced build did not finish within 480 s, so the bound
  N = 16 is unconfirmed (a bounded search from reset found a wait of 10
  cycles, so N is at least 11). Two formulations were tried, on the whole
  reduced router and on the allocator alone. `make formal` now stops it after
  120 s (the other proofs keep 480 s), and `make ci` lists it as known.
- The proofs cut the management unit's outputs and hold the configuration at
  symbolic legal values, so the management unit is not covered by them. The
  full-size progress bound of 1,024 cycles in the allocator checker is a
  simulation check, not a proved figure.
- The torus and management benches are built without coverage, because a
  `--hierarchical` Verilator 5.052 build with coverage crashes when it writes
  its data at the end of a run. The line and branch figures come from the
  single-router and unit benches, and the cover points from the single-router
  bench.
- The cover points `c_vc2_two_heads`, `c_vc2_wait_while_straight` and
  `c_vc2_response_queue_full` of the allocator's cover module were hit 140,
  22 and 4 times by `router.vc2_same_cycle`, `router.vc2_mark_contention` and
  `router.vc2_response_queue_full` in one run of those three tests on a
  coverage build, but a whole `make coverage` has not been run with them, so
  the cover point figure above (115 of 115) is from the run before they were
  added. The bubble returned to the dateline output in `router.vc2_mark` comes
  from the peer model, not from a downstream router.
- The allocation cycle does not fit 2.5 ns when the units keep their
  boundaries, so no unit layout meets its budget. With the unit hierarchy
  kept, the synthesized router has a worst setup slack of -465 ps at the slow
  corner (`make pnr-budgets`), against +299 ps for the flat netlist of
  `make synth`, which optimizes across the units. The path runs from the input
  port's slot state and the flush unit's token choice through the allocator,
  the slot read and the crossbar into registers of the output port, the local
  port and the management unit. The budgets ask every unit on it to be about
  16% faster than its synthesized share, and the layouts miss by 35 to 232 ps
  at WC (`fa_mgmt` also by 11.5 ps at BC). Closing it needs pipelining inside
  the allocation cycle, which changes the three-cycle hop or the credit timing
  and has not been done. The figures are the best of two layout attempts per
  unit, except `fa_mgmt`, laid out once with these budgets, and
  `fa_mc_alloc`, whose attempt with them was stopped in detailed routing.
- `fa_route_unit` misses WC setup by 34.5 ps on the feedthrough from
  `route_rq_valid` to `route_rq_take`. That path has 1,076 ps of slack in the
  router, but the proportional budget leaves the unit a 60 ps window, less
  than its two port buffers and one gate.
- `fa_mc_alloc` (20,164 cells) and `fa_input_port` (18,833 cells) have not
  been routed. Detailed routing of `fa_mc_alloc` left 12,471 violations after
  its first pass (about 25 minutes a pass) and was stopped, and that of
  `fa_input_port` was stopped with 3,770 violations after its first pass.
  Their figures in the table are from global routing.
- The unit layouts buffer every port, as the stock flow does, which adds
  about 45 ps per unit crossing that the full router would not have. The
  maximum port delays credit 40 ps of the neighbouring unit's clock insertion
  delay. The input port is repaired with no hold margin, the other units with
  20 ps.
- `make gatesim` was last passed before the testbenches moved the router
  behind the bench wrapper `fa_tb_router_block`. The wrapper has since been
  changed so that the netlist build accepts it, but `gatesim-router` has not
  finished a run on this tree.
- The minimum input delay of the unit layouts is an estimate of the launching
  clock tree (120 ps), not a figure taken from a layout of the full router.
- The flush models `flush_msgs` and `flush_pipe` run past the 300 s limit of
  `make model` on a loaded machine. In the last run, pinned to two cores with
  `taskset -c 6,7` and timed with `/usr/bin/time` while other builds kept the
  8-core machine at a load average of 13 to 16, `flush_msgs` stopped at its
  limit after 398 s and `flush_pipe` after 312 s (counting generation and
  compilation), the two VC2 models passed and the five negative variants
  failed with their expected errors, in 15 min 47 s in all. The run script does not record how many states a model had
  reached when it was stopped, and no quiet machine was available to time
  them again. The VC2 model covers rings of 2 and 3 with one credit per link
  (two on the ring of 2), and treats a disable and enable of a ring as one step
  with VC2 empty.
- Remote writes are posted. Software must keep the outstanding-request rule of
  "Remote access" in the specification. Breaking it can stop VC2, and no test
  runs that case.
- The reset-in-flight tests check that VC0 and VC1 of every link have all
  their credits out at once at least once over the three steps after the
  rejoin, because a single step does not fill every VC. A credit lost after
  its VC has filled once in those steps is not caught by that check. VC2 is
  not checked that way. In `torus.reset_in_flight_vc2` and
  `torus.reset_in_flight_vc2_ring2` a lost VC2 credit shows only where it
  stops remote accesses, so one lost on a link with two credits can pass. The
  log gives the number of links that had all their VC2 credits out at once.
- The VC2 variants of the reset-in-flight tests give the victim's links
  longer wires and other credits than the spike-only tests, and run the
  remote accesses before the reset in waves, so that requests and responses
  for the victim and through it are on its wires together. In the 2x2 run of
  `torus.reset_in_flight_vc2_ring2` the four kinds were never there together
  within the 30,000-cycle search, so that run resets without a response for
  the victim on its wires (the 2x1 run has one). The testbench predicts a
  stray response only for a late response that arrives after the drain of
  the rejoin, and fails the test if a response arrives within 200 cycles of
  its read's timeout, where the outcome cannot be told. With seed 1 no stray
  response and no undeliverable management flit occurred, so those
  predictions have not been exercised.
- The full-credit check after the rejoin depends on the seed. With the seed
  of the test list (1) every reset-in-flight test passes. Run by hand with
  other seeds, `torus.reset_in_flight` passes with seed 2 and fails with seed
  3, `torus.reset_in_flight_vc2` fails with seeds 2 and 3, and
  `torus.reset_in_flight_vc2_ring2` passes with both. Every failure is a VC1
  link that reached 1 of its 2 credits in steps t+1 to t+3 (seed 3:
  `link(1,0).west` in both tests, seed 2: `link(1,1).east` and both y links
  of (3,2)), and all but `link(1,1).east` carry only spikes that have crossed
  the victim after the dateline. A likely cause is that the checkerboard hold
  also stops the tile between the victim and such a link, so that only one
  spike reaches it while its far end is held, but this has not been
  confirmed, and a VC1 credit lost in the rejoin has not been ruled out. The
  seed-3 runs of both tests are in the test list as known failures.
- `mgmt.multi_master_*` and `mgmt.write_read_order` catch a read that
  overtakes the same master's earlier write only if that write still waits
  behind another request when the read arrives, which did not happen in
  their seed-1 runs without a fault. The deliberate test bug that showed the
  checks work had to hold the write at the head as well. None of the three
  tests lets a read time out, so they miss a new read given a tag still held
  by a timed-out read (`mgmt.late_response` catches it). The design review
  (row S11) gives the runs.
- A mutation row whose fault changes the number of Verilator's DFG
  temporaries recompiles its whole bench, because the temporaries are
  renumbered in the class header and the precompiled header changes with it.
  In the two-core run above this held for 9 of the 27 simulated rows (M01,
  M07, M08, M14, M17, M18, M19, M23, M27), and the four router rows among them
  took 13 to 15 minutes each while other rows built beside them. The other
  rows recompiled 1 to 12 generated files.
