# Fritillary-AER

Fritillary-AER is a five-port, lossless multicast address-event router for 2D
torus fabrics of neuro-core tiles. It carries 64-bit single-flit events on
three virtual channels, looks each spike up in a 4,096-tree route table, copies
it to every output the entry names, and tells the local core when all spikes
of a timestep have arrived. One instance sits in every tile, and the same
netlist serves every position of tori from 1x1 to 256x256.

This is version 1.0 of the router, a pre-release. A release passes `make pnr`,
and not every block layout of this version has passed it yet (see known
issues). Its `ID` register reads `0x46410100`.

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

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build with its checkers |
| `make elab` | Yosys elaboration of the whole router: no latch, loop, undriven or multiply driven net |
| `make test` | Reference model self-test, unit and top-level testbenches, every test from a random initial state seeded from its name |
| `make coverage` | `make test` with the single-router and unit benches built for coverage, then line, branch and cover point figures from that run |
| `make formal` | SymbiYosys proofs on the reduced three-port router, one line per property, and the harness's reachability covers |
| `make mutants` | Each row of the mutation table on its own copy of the tree, against its test or eqy proof |
| `make model` | Murphi models (outside CI, installs rumur) |
| `make synth` | Stock OpenROAD flow synthesis of the full router and slow-corner timing (outside CI) |
| `make pnr` | Layout of each router block at full size with the stock OpenROAD flow at the WC and BC corners, then `make pnr-check` (outside CI). `BLOCK=<name>` lays out one block |
| `make pnr-check` | Sign-off figures of each block layout. Fails on a missing report or figure, an unparsed line, negative setup or hold slack at either corner, a DRC violation or an unrouted net (outside CI) |
| `make pnr-budgets` | Boundary time of every block port on the `make synth-slices` netlist, for the layout constraints (outside CI) |
| `make gatesim` | The `make synth` netlist in one router test (Verilator) and from X through reset (Icarus) (outside CI) |

The router is about 95,000 cells with 15 macros, past the 40,000 cells that a
layout on these machines can take, so its top-level assembly is not laid out
(see known issues). Each block of the slice hierarchy is laid out on its own
at full size instead, at the slow (WC) and fast (BC) corners, from one
configuration (`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`)
that `BLOCK` selects. The blocks are the east input slice (`fa_input_slice`),
the local input slice (`fa_input_slice_local`, the same module built for the
local port), the east output slice (`fa_output_slice`), the local slice
(`fa_local_slice`), the flush unit (`fa_flush_unit`) and the management unit
(`fa_mgmt`). The west, north and south input and output slices differ from
the east ones only in their port constants, which pick bits of the
configuration, nomination, grant and token vectors and the straight, turn and
U-turn rules. The east slices therefore stand for all four torus instances,
and their port budgets are the worst over the four. Yosys with `read_slang`
does not accept interface ports on the top module, so every block is laid out
inside a thin wrapper in `syn/pnr` that only gives it flat ports (the local
input slice uses the input slice wrapper). The port delays are budgeted from
the router synthesized with the slice hierarchy kept (`make pnr-budgets` on
the `make synth-slices` netlist), as the SDC describes.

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
| Formal proofs, reduced router (east, west, local, 2 slots per VC, 4-word table) | no loss or duplication, credit bounds, no token ahead of a spike of its parity, progress within a bound | loss (k-induction, depth 3), credit and flush (depth 6) proved. Progress fails (see known issues) | `make formal` |
| Mutation table, 30 deliberate test bugs | every row killed or proved equivalent, at most two waived | 27 killed, 2 proved equivalent with eqy (M11, M28), 1 waived with its reason (M09) | `make mutants` |
| Synthesized netlist in a router test | passes one top-level test | passed `router.unicast_multicast` before the bench wrapper change, not rerun on this tree (see known issues) | `make gatesim` (`gatesim-router`) |
| Reset from X, synthesized netlist | every control output known after reset | known on the last reset cycle and the 64 cycles after | `make gatesim` (`gatesim-reset`) |
| Layout per block, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | not met. 5 of 6 blocks routed with no DRC violation, no unrouted net and no negative setup or hold slack at either corner. `fa_input_slice_local` has not been laid out (see known issues) | `make pnr` |

Block layouts, each from `make pnr BLOCK=<block>` and read by `make pnr-check`
(slack in ps against the block's budgets, cells without fillers and tap cells,
area of the die):

| Block | Cells | Macros | Area (µm²) | WC setup | BC setup | WC hold | BC hold | DRC | Unrouted |
|---|---|---|---|---|---|---|---|---|---|
| `fa_input_slice` (east, with its three macros) | 16,243 | 3 | 11,776 | +8.4 | +92.5 | +52.7 | +18.4 | 0 | 0 |
| `fa_input_slice_local` (with its three macros) | not laid out | - | - | - | - | - | - | - | - |
| `fa_output_slice` (east) | 2,068 | 0 | 1,314 | +35.0 | +215.5 | +35.5 | +26.6 | 0 | 0 |
| `fa_local_slice` | 3,821 | 0 | 1,987 | +30.9 | +195.0 | +33.5 | +23.2 | 0 | 0 |
| `fa_flush_unit` | 690 | 0 | 217 | +51.4 | +178.3 | +34.9 | +19.7 | 0 | 0 |
| `fa_mgmt` | 13,296 | 0 | 4,338 | +21.4 | +107.5 | +44.3 | +22.2 | 0 | 0 |

The synthesis figure has ideal clocks and no wire load. The line and branch
figures count Verilator's points (a line point is a block of statements, a
branch point one arm of a condition). `make model` checks the flush protocol
models and the VC2 flow-control model, each with negative variants that must
fail. Its last run passed all 12 checks: `flush_msgs` (1,668,835 states),
`flush_pipe` (457,610 states), `vc2_bubble` and its run with two credits, and
the eight variants, each failing with its expected error. Its time is given
under known issues.

## Known issues

Each line is an open item with its reason. A test listed as known stays in
the suite, and `make ci` lists it without counting it.

- `formal-progress` fails. On the input and output stages of the reduced
  build, the `search` task of `formal/fa_router.sby` finds a branch waiting
  longer than N = 16 cycles, and its `lasso` task finds a schedule of three
  cycles, repeating for ever,
  in which one slot's branch is eligible in every cycle and never leaves while
  its input is served. The output's round robin pointers and the input
  stage's bank choices fall into a repeating pattern that always serves
  another request in the slot's cycles (see "Formal proofs" in the design
  review). The harness holds the stages' free inputs to rules of the
  input port and output ports, and the case has not been confirmed on the whole
  router, where a bounded search did not reach the depth it needs. PDR either
  finds the counterexample within the task's 120 s limit, after which sby ends
  with an error because this Yosys release cannot convert the trace, or runs
  into the limit. `make ci` lists it as known.
- The proofs cut the management unit's outputs and hold the configuration at
  symbolic legal values, so the management unit is not covered by them. The
  full-size progress bound of 1,024 cycles in the allocator checker is a
  simulation check, not a proved figure.
- The torus and management benches are built without coverage, because a
  `--hierarchical` Verilator 5.052 build with coverage crashes when it writes
  its data at the end of a run. The line and branch figures come from the
  single-router and unit benches, and the cover points from the single-router
  bench.
- The VC2 cover points were each hit by a single directed flit without
  contention. `router.vc2_same_cycle` (VC2 heads of two and three inputs for
  one output in one cycle), `router.vc2_mark_contention` (an entering head
  waits for the mark handoff while a straight head takes the mark on the same
  output) and `router.vc2_response_queue_full` (a response reaches the local
  output while the responder queue is full) now make three contention
  situations on purpose and check them against the specification, but the
  cover modules have no points for them yet, and `make coverage` has not been
  run with these tests. The bubble returned to the dateline output in
  `router.vc2_mark` comes from the peer model, not from a downstream router.
- The router's top-level assembly is not laid out. The router is about
  95,000 cells with 15 macros, past what a layout on these machines can take,
  and an assembly of the laid-out blocks with the flow's hierarchical option
  has not been tried. The block layouts show that each block meets its share
  of the cycle, not that the router meets 400 MHz after layout. The wires
  between the blocks are covered only by the 40 ps that the budgets keep for
  each block port on a path, an estimate rather than a figure from an
  assembled router.
- The block layouts take the port delays of their neighbours from the clock
  arrival at one register of the block itself, which assumes that the
  router's clock tree reaches the registers of every block with the same
  insertion delay at each corner. The skew between that register and the rest
  of the block, and between blocks, is covered only by the clock uncertainty
  (50 ps for setup, 10 ps for hold).
- The router pins keep the router's own port delays against the router clock
  pin (500 ps maximum, 50 ps minimum), which give no credit for the clock tree
  that launches the neighbour's link register. Hold repair therefore pads
  every link input of an input slice on its way into the slot memory, whose
  hold time is 50 ps, and the east input slice took 1,168 hold buffers at
  clock tree synthesis (`make pnr`).
- `fa_input_slice_local` has not been laid out. Its run takes about as long as
  that of the east input slice, which took about 2 h 20 min on the shared
  8-core machine beside other builds, and it has not been started. Its budgets
  are in the SDC.
- `router.disable_after_nomination` fails on the router RTL with the
  one-stage allocator (`fa_mc_alloc`). When a port is disabled
  at the edge that ends cycle 1 of a flit held in its input, that flit still
  leaves on its torus branch in cycle 3, although the specification discards
  every flit held in a disabled input. Branches toward a disabled output are
  removed and counted as specified. The two-stage allocator is to stop the
  grant in that cycle (see "Allocation" in the architecture), and the test is
  listed as known until it passes there.
- `make gatesim` was last passed before the testbenches moved the router
  behind the bench wrapper `fa_tb_router_block`. The wrapper has since been
  changed so that the netlist build accepts it, but `gatesim-router` has not
  finished a run on this tree.
- `make model` took 8 min 0 s (479 s) in one run, timed with `/usr/bin/time`
  and pinned to two cores with `taskset -c 6,7`, while other builds ran on this
  8-core machine. The load average was 12.4 before the run and 17.8 after it.
  `flush_msgs` took 162 s and `flush_pipe` 176 s, counting generation and
  compilation, against a 300 s limit on each checker run, so both have little
  margin on a more heavily loaded machine. The VC2 model covers rings of 2 and
  3 with one credit per link (two on the ring of 2), and treats a disable and
  enable of a ring as one step with VC2 empty.
- The flush pipeline model `flush_pipe` has one nomination per input, where the
  allocator has one per slot memory bank. It therefore does not check the
  second bank's nomination, the bank order, two departures from one input in a
  cycle or the bank choice of an arriving flit. Its form with both banks
  (`Banks` set to 2) found no error in 1,349,358 states in one run by hand, but
  took 1,265 s pinned to the same two cores (load average 15.2 before, 19.0
  after), past the limit. Both forms have fixed output priority, no output or
  slot pointers, no port disable and upstream spikes on VC0 only. With spikes
  on VC1 as well, one run by hand of an earlier revision of the model, before
  the present allocation rules and its east spike count, found no error in
  1,759,134 states but took 473 s.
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
- `make ci` takes longer than the half-hour aim. One run of `.ci/run` on a
  clean clone with an empty `HOME` took 51 minutes on this 8-core machine
  while two unit layouts ran beside it: about 20 minutes for lint, elab, the
  bench builds, the tests and coverage, 8 minutes for `make formal` (the
  progress proof runs to its limit) and 22 minutes for `make mutants`.
