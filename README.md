# Fritillary-AER

Fritillary-AER is a five-port, lossless multicast address-event router for 2D
torus fabrics of neuro-core tiles. It carries 64-bit single-flit events on
three virtual channels, looks each spike up in a 4,096-tree route table, copies
it to every output the entry names, and tells the local core when all spikes
of a timestep have arrived. One instance sits in every tile, and the same
netlist serves every position of tori from 1x1 to 256x256.

This is version 1.1 of the router, a pre-release. A release passes `make pnr`
and has no liveness weakness open. Every block of this version passes `make
pnr`, but the waits of VC2 flits have no bound yet (see known issues).
Its `ID` register reads `0x46410181`.

```
   links in x4            local port (core beats, management flits)
        |                     |
   +----v---------------------v-------------------------+
   | input slice x5: input port, 3 pools of 8 slots in  |--> credits
   |   2 slot memory banks, route unit with its table,  |    upstream
   |   input stage of the allocator (2 nominations)     |
   +----------------------------------------------------+
        | nominations, slot memory read data    ^ grants
        v                                       |
   +------------------------+   +-------------------------------+
   | output slice x4:       |   | local slice: output stage,    |
   |   output stage, column,|   |   column, ejection, release,  |
   |   output port          |   |   injection                   |
   +------------------------+   +-------------------------------+
        |          ^ tokens         |  AXI4-Stream, release
    links out  +------------+   management unit: APB4, remote
               | flush unit |   access, error counters
               +------------+
```

## Features

- Four credit-based torus ports and an AXI4-Stream local port, all 64 bits.
- VC0 and VC1 for spikes on either side of each ring's dateline, VC2 for
  management with a critical bubble per ring. An output whose only VC2 credit
  is the bubble hands it upstream and keeps the freed credit for its waiting
  entering flits, so remote access works with any initial credit count from
  1 to 8.
- Route table of 4,096 five-bit output masks per input, in one
  `fakeram7_2048x39` macro each, writable per entry at any time.
- Turn, U-turn, dateline and disabled-port checks with per-branch counting,
  and U-turn and Y-to-X checks on the next hop of every management flit.
- Multicast allocation over two cycles. Each input keeps its flits in two
  `fakeregfile_64x64` slot memory banks and nominates up to two slots per
  cycle toward disjoint outputs, each bank taking its least recently
  nominated (output, group) pair, held spike groups first. Each output
  grants one nomination with least-recently-used arbiters over its groups
  and its ten bank requesters.
  A slot that misses is held in its group, and a held requester that keeps
  missing is owed and keeps its group from the requesters below it. Every
  spike branch leaves within a stated number of its cycles with room. A
  blocked branch never holds its siblings.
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
| `dv/` | Reference model in C (`dv/ref`), cycle model of the allocator, testbenches (`dv/tb`), macro simulation models, test list, coverage report, mutation table |
| `formal/` | SymbiYosys harness and proofs on the reduced three-port router |
| `model/` | Murphi models of the flush protocol, the flush pipeline and VC2 flow control |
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
slots their rebuilds share. `make formal` runs at most three proofs at once,
and no more than there are cores. Held to two cores with `taskset -c 0,1`,
one run of `.ci/run` on a clean clone of commit a3fea1d with an empty `HOME`
took 81 minutes (4,858 s), of which `make mutants` took 53 (3,188 s), while
two long torus tests and light work ran on the other six cores at a load
average of about 2 to 3. It ended with `135 passed, 0 failed`, with the three
seeds of `router.saturation_uniform`, `router.one_credit_clash` and
`torus.reset_in_flight_vc2` seed 1 listed as known. The half-hour aim on
eight cores has not been measured on a quiet machine.

The tests that take too long for every landing are kept in
`dv/tests-long.list`, which `make test-long` runs on the same benches outside
CI, with its results in `build/results-long.txt`. Every test in the long list
also runs with seed 1 in `dv/tests.list`.

| Long test | Seed | Why it is not run at every landing |
|---|---|---|
| `torus.reset_in_flight` | 3 | Second seed of the 4x4 reset-in-flight test, 132 s of CPU time (11,113 cycles) |
| `torus.reset_in_flight_vc2` | 3 | Second seed of its VC2 variant, 237 s of CPU time (24,709 cycles) |

Both long tests passed on commit 704f4b5, which has the RTL of this tree,
each run by hand on the torus bench with the arguments and random initial
state that `make test-long` gives it: `torus.reset_in_flight` seed 3 in 75.5 s
of CPU time (reset in cycle 552) and `torus.reset_in_flight_vc2` seed 3 in
162.8 s (reset in cycle 4,397). `make test-long` itself was not run on this
tree. The CPU times of the table are from the full run of commit 6170d65.

The flat benches (`router`, `mc_alloc`, `route_unit`), on which the mutation
rows run, are verilated with `-fno-dfg`. With Verilator's DFG pass on, a
one-line change to the RTL renumbers its temporaries in the bench's class
header, and the precompiled header changes with it, so a mutant rebuild
recompiled the whole bench. Their code that runs in every cycle is compiled at
`-O1` and the code that runs once (constructors, the settle at time zero) at
`-O0`. The hierarchical benches (`torus`, `mgmt`) keep the full optimization
and `-O1` throughout. Every bench goes through ccache in `$(BUILD)/ccache`,
which the mutation rows read as well. The management bench's single router is
one more instance of the shared router block (`fa_tb_router_block`, the
wrapper every bench uses), so that bench compiles the router once, and its
generated C++ went from 85.6 MB to 58.7 MB.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build with its checkers |
| `make elab` | Yosys elaboration of the whole router: no latch, loop, undriven or multiply driven net |
| `make test` | Reference model self-test, unit and top-level testbenches, every test from a random initial state seeded from its name |
| `make test-long` | The tests of `dv/tests-long.list`, too slow for every landing, on the same benches (outside CI) |
| `make coverage` | `make test` with the single-router and unit benches built for coverage, then line, branch and cover point figures from that run |
| `make formal` | SymbiYosys proofs on the reduced three-port router, one line per property, and the harness's reachability covers |
| `make mutants` | Each row of the mutation table on its own copy of the tree, against its test or eqy proof. A row's bench is rebuilt from the objects of the test bench, recompiling only the generated files that its fault changes |
| `make model` | Murphi models (outside CI, installs rumur) |
| `make alloc-model` | Cycle model of the two-stage allocator under the weighted saturation load, seeds 1 to 3 (outside CI) |
| `make synth` | Stock OpenROAD flow synthesis of the flat router and slow-corner timing (outside CI) |
| `make synth-slices` | The same synthesis with the slice hierarchy kept, and the critical path of each pipeline cycle (outside CI) |
| `make pnr` | Layout of each block at full size with the stock OpenROAD flow at both corners, then `make pnr-check` (`BLOCK=<name>` for one block) (outside CI) |
| `make pnr-check` | Sign-off check of the layout reports: every figure present and parsed, no negative slack, no DRC violation, no unrouted net |
| `make pnr-budgets` | Boundary time of every block port on the `make synth-slices` netlist, for the layout budgets (outside CI) |
| `make gatesim` | The `make synth` netlist in one router test (Verilator) and from X through reset (Icarus) (outside CI) |

The full router is about 88,000 cells with 15 macros, past the 40,000 cells
that a layout on these machines can take, so it is laid out block by block at
full size from one configuration (`syn/pnr/config.mk`, the block chosen by
`BLOCK`) and one SDC (`syn/pnr/constraint.sdc`). The blocks are the east input
slice, the local input slice (the same wrapper built for the local port), the
east output slice, the local slice, the flush unit and the management unit.
The other three torus input and output slices differ from the east ones only
in port constants, which pick bits of the configuration and token vectors and
the turn rules, and every port budget of the east slices is the worst over
the four instances they stand for. Yosys with `read_slang` does not accept
interface ports on the top module, so each block is laid out inside a thin
wrapper in `syn/pnr` that gives it flat ports. The port delays come from the
router synthesized with the slice hierarchy kept (`make pnr-budgets` on the
`make synth-slices` netlist), and the SDC states the clock uncertainty (50 ps
for setup, 10 ps for hold) and takes every block port delay from the clock
arrival at a register of the block, so that the same clock insertion delay is
assumed at every block. Each port has a minimum and a maximum delay, the link
pins included, and every driver is checked for the times its receiver assumes.
A block input may change 15 ps after the clock, so every block output is held
for 15 ps, with the 10 ps hold uncertainty on top for the skew between blocks.
A router input may change 50 ps after the edge at the router's clock pin and
arrive until 500 ps after it. Both ends of a torus link are this router, and
the clock pins of neighbouring tiles may be up to 25 ps apart, so a link output
is checked to change no earlier than 75 ps and to be stable by 475 ps after
the edge (interface specification, "Torus links"). `make pnr` lays out each
block from an empty folder and fails if any block's flow fails or any figure
of `make pnr-check` is missing or out of bounds. The router's top-level assembly, which places the blocks and
routes between them, is not laid out, because it would take the whole router
at once.

## Measured results

The targets are the requirements' figures. Every figure below was measured
by the make target named beside it.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Hop latency, idle router, every input to every output, every multicast branch | 3 cycles | 3 cycles for every pair, local to local included | `make test` (`router.latency`) |
| Output busy with all five inputs saturated by uniform random single-destination spikes, each to an output its input may reach | at least 70% on every output | not met (see known issues). East 37.3%, west 35.2%, north 75.6%, south 78.8%, local 100.0% (seed 1). With seed 2 east 37.2% and west 38.8%, with seed 3 east 36.0% and west 38.0%, and north, south and local at 77.8% or more with both | `make test` (`router.saturation_uniform` seeds 1, 2 and 3, listed as known) |
| Output busy under the weighted saturation load, which offers every output one flit per cycle and is not the load of the target above | none in the requirements, 70% on every output in the test | east 84.9%, west 86.8%, north 90.8%, south 92.2%, local 97.4% (seed 1). Lowest output 83.0% (west) with seed 2 and 82.6% (west) with seed 3 | `make test` (`router.saturation` seeds 1, 2 and 3) |
| Release after the last token, idle 4x4 torus | at most 3 cycles per hop of the longest token path plus 8 | 46 cycles against a bound of 50 (longest path 14 links) | `make test` (`torus.release_latency`) |
| Clock, ASAP7 slow corner, flat synthesis | 400 MHz (2.5 ns), no negative slack | worst setup slack +354.6 ps (`rst_n` to `pslverr`), no negative slack, 91,144 cells, 30,921 um2, on the RTL of this tree | `make synth` |
| Clock, ASAP7 slow corner, synthesis with the slice hierarchy kept | at least +250 ps worst setup slack | not met. +172.8 ps (see known issues) | `make synth-slices` |
| Line coverage of the RTL | at least 90% | 98.9% (269 of 272 points) | `make coverage` |
| Branch coverage of the RTL | at least 90% | 96.6% (255 of 264 points) | `make coverage` |
| Cover points of the test plan | every point hit | 139 of 139 hit | `make coverage` |
| Formal proofs, reduced router (east, west, local, 2 slots per VC, 4-word table) | no loss or duplication, credit bounds, no token ahead of a spike of its parity, progress within a bound | loss (k-induction, depth 3), credit and flush (depth 6) proved, reachability covers reached. The progress facts of the input stage (`formal-progress-in`, depth 2) and of the output stages (`formal-progress-out`, depth 4) proved, both with local-to-local traffic. The count of cycles itself is asserted in simulation only, and the argument gives no bound for VC2 (see known issues) | `make formal` |
| Mutation table, deliberate test bugs | 30 rows, every row killed or proved equivalent, at most two waived | 35 rows: 31 killed, 2 proved equivalent by eqy (M11, M28), 2 waived (M09, M43, see known issues), in the two-core run of commit a3fea1d | `make mutants` |
| Synthesized netlist in a router test | passes one top-level test | passed `router.unicast_multicast` with the slot memory and table macro models | `make gatesim` (`gatesim-router`) |
| Reset from X, synthesized netlist | every control output known after reset | known on the last reset cycle and the 64 cycles after | `make gatesim` (`gatesim-reset`) |
| Layout per block, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack | met by all six blocks (table below), each laid out from this tree's RTL of the block | `make pnr` |

Block layouts, each from `make pnr BLOCK=<block>` and read by `make pnr-check`
(slack in ps against the block's budgets in the SDC, cells without fillers and
tap cells, area of the die), all under the constraints of this tree. Each
block was laid out from the commit in its row, and each has the synthesized
RTL and constraints of this tree: the input slices (ce7aff8, only a comment
of the input stage changed after it), the output slice and local slice
(84b615f), the flush unit (fa908f0) and the management unit (326a617, only
its checker changed after it).

| Block | Commit | Cells | Macros | Area (um2) | WC setup | BC setup | WC hold | BC hold | DRC | Unrouted |
|---|---|---|---|---|---|---|---|---|---|---|
| `fa_input_slice` (east, with its three macros) | ce7aff8 | 18,472 | 3 | 11,776 | +10.3 | +94.2 | +49.1 | +26.1 | 0 | 0 |
| `fa_input_slice_local` (with its three macros) | ce7aff8 | 18,601 | 3 | 11,776 | +19.3 | +94.9 | +45.6 | +23.2 | 0 | 0 |
| `fa_output_slice` (east) | 84b615f | 2,733 | 0 | 2,042 | +35.0 | +193.5 | +44.8 | +29.0 | 0 | 0 |
| `fa_local_slice` | 84b615f | 4,971 | 0 | 2,701 | +75.5 | +197.7 | +53.0 | +22.5 | 0 | 0 |
| `fa_flush_unit` | fa908f0 | 690 | 0 | 217 | +51.4 | +168.3 | +34.9 | +19.7 | 0 | 0 |
| `fa_mgmt` | 326a617 | 12,929 | 0 | 4,243 | +6.3 | +81.5 | +50.8 | +24.3 | 0 | 0 |

The input slices took about 45 minutes each on three threads of the 8-core
machine, run side by side beside bench builds, tests and a synthesis at a
load average of about 7 to 10.

The coverage figures come from the `make coverage` run inside the two-core
`.ci/run` of commit a3fea1d, which has the RTL of this tree.

The synthesis figures have ideal clocks and no wire load. The line and branch
figures count Verilator's points (a line point is a block of statements, a
branch point one arm of a condition). The cycle model of the allocator
(`make alloc-model`) fixed the allocator's form before its RTL was written.
With the shipped rules and two slot memory banks per input it keeps every
output at least 83.6% busy under the weighted load on seeds 1 to 3, while one
nomination per input with the rules of design review P6 and P7 leaves the
lowest output at 65.4% to 67.3%. Its figures are in "Throughput" of the specification. `make model` checks the flush protocol
models, the flush pipeline model and the VC2 flow-control model, each with
negative variants that must fail. Its last runs are described under known
issues.

## Known issues

Each line is an open item with its reason. A test listed as known stays in
the suite, and `make ci` lists it without counting it.

- `grant_keep`, the output stages' `keep` to the input stages, has a
  hand-set budget of 430 ps at both ends that neither `make synth-slices`
  nor `make pnr-budgets` has measured. All four slices that carry it passed
  `make pnr` with it on this tree's RTL.
- After the mend of design review P16 two outcomes that the input stage
  cannot know when it chooses can still keep a bank out for its owed sibling
  for one cycle: the sibling's nomination names the group and is not granted,
  or the bank's own nomination is granted and puts the owed sibling above it.
  `a_sibling_foreseen` allows exactly these. A bank can also fail to nominate
  a held pair with room for one cycle when a passed pair goes ahead of it,
  when another of its held pairs is above it, or when it loses a clash at
  the output (architecture, "Input stage"). No test measures how often these
  occur.
- A clash of the two banks of an input that the held pairs do not settle
  still costs a one-credit output a cycle. When the core sends trees 2, 1, 1
  in turn (east, east and north, east and north) with one credit on east and
  north, one bank near the end of the burst holds slots for both east and
  north and takes east, which is above north in its pair arbiter. It wins
  the clash at east, where the registered count still shows the credit that
  the output grants in that cycle to the other bank's nomination of the cycle
  before, and the other bank has nothing else. North gets no nomination in
  that cycle, and one north flit leaves four cycles after its credit pulse.
  The input has branches at two outputs, so this is outside the condition
  under which "Torus links" in the specification gives cycle k+3, but taking
  north in that cycle would have sent the flit in time.
  `router.one_credit_clash` shows it and is listed as known. A clash rule
  that gives the output to a bank with no other candidate would need a mark
  per entry to keep the wait of the other bank bounded, and was not made.
  Two more states outside that condition cost a cycle by the rules
  (architecture, "Input stage"), and no test of the suite runs them. A bank
  can be owed at one output and hold the only slot for a second output when
  both outputs' room comes back in one cycle and its sibling is kept out at
  the first; this was found by reading the rules. A slot granted in a cycle
  is still pending in that cycle as the input stage sees it, so a bank can
  nominate it again through a held pair, or through another pair of a
  multicast slot, while another of its pairs has a candidate, and the output
  ignores the repeat. A probe in a scratch copy of the router bench saw such
  repeats in `router.random_traffic` and `router.saturation`, among them held
  pairs that went ahead of a pair of another VC at the same output.
- The synthesis with the slice hierarchy kept misses its +250 ps target, with
  a worst setup slack of +172.8 ps at the slow corner (`make synth-slices`).
  Two attempts were made. The first left +188 ps on a path from an input
  slice's pending flags through the flush unit's token choice and an output
  stage's arbiter into the input slice's credit return counter. The second
  applies a ready token after the output arbiters and took the token choice
  off that path, but the path from the port enable register of the management
  unit through its buffer tree, an output stage's arbiter and the grant into
  the input slice's slot state and return counter then gave +179 ps. The
  entering room hint of the VC2 handback fix (design review P11) then added a
  path from the `*_in_mark_ack` pins, with their 500 ps input delay, through
  the output port into the input stages' pointers, which was the worst path of
  that tree. The reserved credit (design review P14) removed the hint and that
  path, and the slice synthesis has not been run again since. The flat
  synthesis of this tree meets 2.5 ns with margin (table above).
- The throughput target is not met on its own load. With uniform random
  single-destination spikes at every input (see "Throughput" in the
  specification), `router.saturation_uniform` keeps east at 36.0% to 37.3%
  and west at 35.2% to 38.8% busy on seeds 1 to 3, against 70%. The turn rules
  let only the west and local inputs reach the east output, with a quarter of
  the west input's spikes and a fifth of the core's, so east is offered at
  most 0.45 flits per cycle, and west likewise. No allocator can meet the
  target with these turn rules. The test fails on that check alone and is
  listed as known. Whether the target or the turn rules change is for the
  customer to settle.
- VC2 waits have no bound (architecture, "Progress bound", and design review
  P15). The bound of the architecture covers spike branches only (N = 1,301,468
  cycles with room at a shipped torus output and 1,359,601 at the local output,
  tokens and markers included, with no port disable and no `FLUSH.PARITY`
  write during the wait). No bound follows for a VC2 flit at any output, in
  these schedules, none of which a test or model has run:
  - A VC2 head holds back no token or release marker. If one takes the
    head's output in every cycle in which a nomination of the head arrives
    there, the head is never owed and never granted. The neighbours can time
    their tokens that way, and the core its release markers at the local
    output.
  - A straight VC2 flit loses its room on the mark when a handoff reserves
    that credit for the entering flits without a send. If the reservation is
    set before each of its nominations arrives, an entering flit leaves on
    the reserved credit, and the mark comes back with another entering flit
    waiting, the straight flit never leaves.
  - An entering VC2 flit loses its room without a send when the output serves
    a downstream mark request on its last free credit. If the mark always
    leaves with a straight flit, comes back round the ring, and a request
    takes the next free credit before each nomination arrives, the entering
    flit never leaves.
  - A VC2 flit behind others in its pool starts its count only when it is the
    head, so one behind a head that waits at a torus output has no bound.
  - At the north and south outputs the handback bound holds per output (a
    mark is released at most once while entering flits wait there, asserted
    by `a_handback_bound`), and per flit only if the flit's own wait is
    bounded. At east and west only the local input enters, so the bound of
    one is per flit there.
  This is why the version is still a pre-release.
- The progress proofs cover each stage on its own with free inputs, and they
  prove the step facts behind the bounds, not the count of cycles, which
  follows from them by counting. A proof with the summed measure did not close
  in 15 minutes. The counts are asserted in simulation by `fa_alloc_in_chk`
  (`a_pair_bound` with a limit of 60, above M = 55 because the checker takes
  every pair as live, and `a_progress_bound` with N = 1,359,601, the largest
  shipped figure) and `fa_alloc_grant_chk` (`a_miss_bound` with K). A count of
  over a million cycles is far beyond any test, so `a_progress_bound` now
  finds only a wait that never ends within a run. `a_progress_bound` counts
  every cycle with room of every pending branch, VC2 branches included, for
  which the argument gives no bound, so it could fire on one of the VC2
  schedules above. The K argument counts one unheld nomination after a miss
  that no test or proof shows. `a_miss_bound` restarts on any grant to the
  bank in the group, so it did not see the local output's pool starvation of
  design review P15, which `a_progress_bound` caught.
- Mutation rows M09 and M43 are waived, the two the requirements allow. M09
  changes the reset value of the output port's enable register, which differs
  from the real one only while the port enable from the same reset is 0, and
  eqy on the output port alone cannot prove it because the enable is a free
  input there. M43 makes the local input stage build its bubble from the local
  output's grant mark, which the local output stage drives at 0, so no test
  can tell it from the real tree. An eqy proof of the local input stage with
  that mark tied low did not finish in 15 minutes.
- Row M44 (the owed flags of the output stages never block) was added by hand
  and runs on the allocator bench. `router.owed_starvation` kills it as well
  (design review P13), but in that test the held branch always has room and
  loses group contests. No router test has a held branch whose own room comes
  and goes.
- The owed rule of the output stages relies on the reserved VC2 credit of a
  mark handoff (see "Progress bound" in the architecture). No test or cover
  point shows an owed entering flit at an output that holds a reserved
  credit, so that case rests on the argument there.
- The proofs cut the management unit's outputs and hold the configuration at
  symbolic legal values, so the management unit is not covered by them.
- The torus and management benches are built without coverage, because a
  `--hierarchical` Verilator 5.052 build with coverage crashes when it writes
  its data at the end of a run. The line and branch figures come from the
  single-router and unit benches, and the cover points from the single-router
  bench.
- Verilator 5.052 does not count the arms of a function that is called only
  with constant arguments in an unrolled loop, so the three line points of
  `pool_of` in the allocator's input stage stay at zero although the code
  runs (it gives the pool of every nomination, which the input-stage checker
  compares). They are excluded in `dv/coverage/exclusions.txt` with that
  reason.
- The coverage report adds up the hits of a cover point over every instance
  and test, so one output can make up the whole count of a point. All 12
  hits of `c_vc2_wait_while_straight` in the run above come from the north
  output, for example. `router.reset_busy_outputs` was written to hit
  `c_reset_output_east`, which the random timing of `router.reset_mid_traffic`
  no longer reaches with the two-stage allocator, and `c_reset_ejection`,
  which the least-recently-used allocator's timing no longer reached in any
  test. It checks that the spikes waiting in a full ejection queue at the
  reset are not ejected afterwards. It has not been run against a deliberate
  test bug of the RTL. `c_reset_input_local` and `c_reset_mgmt` are still
  reached by the timing of `router.reset_held_flits` only. The bubble
  returned to the dateline output in
  `router.vc2_mark` comes from the peer model, not from a downstream router.
- The `vc2_handoff` model of `make model` covers a ring of 2 with one and
  two credits, two entering inputs per output and an acknowledgement one
  cycle slower than the request, and picks freely among the waiting entering
  flits. It leaves out rings of 3, longer links, port disables while VC2 is
  busy, the spike VCs and any wait of a flit leaving the ring.
- In `router.vc2_entry_saturated` and `torus.vc2_entry_saturated` every spike
  VC is one-credit, so a VC that sends again as soon as its credit returns
  has it out in d of every d + 3 cycles, where d is the time from the flit to
  its credit. A neighbour that only ejects the flit on a zero-delay link gives
  d = 3, which is exactly the tests' 50% figure, so the router bench peers
  return credits after 6 cycles and the torus links are two cycles long each
  way. Both tests give every checked VC a spike stream that the routing rules
  let reach it (for example VC1 of a y output takes only VC1 spikes going
  straight, and VC0 after a dateline input only the tile's own core). On the
  tree before the least-recently-used allocator, with seed 1, the router bench
  had 5,802 loaded cycles and 384 handoffs under load,
  with every checked VC at 66.3% to 66.7% against a ceiling of 66.7%. The
  west output carries no VC2 flits in a ring of 2 and is left out. The torus
  bench had 3,261 and 3,271 loaded cycles with 304 and 324 handoffs under load
  in the 2 by 3 and 3 by 2 tori, and its lowest VCs were at 62.5% and 60.8%
  (59.0% to 62.9% on seeds 2 and 3). The figure
  of 50% is the test's own, and the requirements give none.
- `router.vc2_reserve_cases` reaches `c_reserve_with_mark`,
  `c_reserve_cleared_idle`, `c_ack_with_request` and
  `c_vc2_straight_held_by_reserve` once each, by timing its peers to the
  cycle. A change of the pipeline timing can leave a point unhit while the
  test still passes, which only `make coverage` would show.
- No test measures how long a straight VC2 flit waits behind a reservation.
- The VC2 model of `make model` checks that a drain can always finish in some
  order of its events. The handback livelock depends on the cycle in which
  the room reaches the input stage, which the message-level model does not
  follow, so the model could not have found it.
- The route stage drops a management flit whose next hop is a U-turn or a
  turn from y into x (design review S13), but it cannot see every fault of
  inconsistent `SIZE` or `POSITION` registers. A management flit can circle a
  ring for ever when every tile of the ring sends it straight on (every tile
  of a row of 4 holding a width of 8, for example), because a flit has no room
  for a hop count. Enough circling flits fill the ring's VC2, and a full y
  ring also stops the x rings whose flits wait to turn into it, so remote
  access stops between tiles whose own registers are correct. A tile with a
  wrong coordinate can also execute a flit meant for another tile and answer
  a read with a matching tag. Only the register rule of the specification
  prevents both, and its correction procedure removes circling flits. No test
  runs a circling or misdelivered flit.
- The flush pipeline model `flush_pipe` has one nomination per input, where the
  allocator has one per slot memory bank. It therefore does not check the
  second bank's nomination, the bank order, two departures from one input in a
  cycle or the bank choice of an arriving flit. Its form with both banks
  (`Banks` set to 2) found no error in 1,349,358 states in one run by hand, but
  took 1,265 s pinned to two cores (load average 15.2 before, 19.0 after), past
  the limit. Both forms have fixed output priority, no output or slot pointers,
  no urgent banks, no port disable and upstream spikes on VC0 only. With
  spikes on VC1 as well, one run by hand of an earlier revision of the model,
  before the present allocation rules and its east spike count, found no error
  in 1,759,134 states but took 473 s.
- `make model` has not been timed on a quiet machine. In one run of the
  present `flush_pipe` with the other models, pinned to two cores with
  `taskset -c 6,7` while other builds kept the 8-core machine at a load
  average of 12 to 18, `flush_msgs` took 162 s and `flush_pipe` 176 s
  (counting generation and compilation), against the 300 s limit of each
  checker run, and every check passed. In a later run under a load average of
  13 to 16, `flush_msgs` stopped at its limit after 398 s, with an earlier
  `flush_pipe`. The run script does not record how many states a model had
  reached when it was stopped. In one `make model` run of this tree under a
  load average of 10 to 14, with bench builds beside it, every one of the 18
  checks passed, `flush_msgs` took 291 s and `flush_pipe` 284 s, close to the
  limit, and the six `vc2_handoff` runs took 151 s together, of which
  `vc2_handoff_credits2` took 108 s (142,866 states). The VC2 model covers
  rings of 2 and 3 with one credit per link (two on the ring of 2), and treats
  a disable and enable of a ring as one step with VC2 empty.
- Remote writes are posted. Software must keep the outstanding-request rule of
  "Remote access" in the specification. Breaking it can stop VC2, and no test
  runs that case.
- The reset-in-flight tests read every output credit counter of the torus
  through the router block wrapper whenever the fabric is idle (after the
  rings are disabled, after the idle spell that follows steps 3 and 4, and at
  the end). Every enabled output must hold its configured credits on all
  three VCs and a disabled output none, and a gained credit shows as
  `CREDIT_OVERFLOW` at the end of the run. A credit lost and gained again
  between two of those points is not caught, and the check runs in those four
  tests only. A deliberate test bug in a copy of the output port (a send and a
  credit pulse in one cycle no longer cancel while any port of the router is
  disabled) failed the new check in `torus.reset_in_flight_vc2` seed 3 and
  `torus.reset_in_flight` seed 1. The same bug on VC2 only changed the timing
  of the search for the reset cycle, so no run shows the check catching a VC2
  credit. On commit 54887d6 the seed-3 VC2 run had fallen short of full
  credit on `link(1,0).west` VC1. A copy of that tree with the idle check
  showed every output VC at its configured credits at all three idle points
  and no `CREDIT_OVERFLOW`, so no credit was lost or gained there, and the
  shortfall came from the load.
- `torus.reset_in_flight_vc2` seed 1 is listed as known. On this tree its
  search finds a reset cycle (cycle 2,556), the reset, the rejoin and the
  still-fabric credit checks after the rings were disabled and after steps 3
  and 4 pass, and every spike is delivered, but the run fails its check that
  every link VC had all its credits out at once in steps 3 to 9:
  `link(2,1).east` VC1 reached 1 of its 2 credits (111 of 112 link VCs did).
  The still-fabric check found that VC's counter at 2, so the traffic never
  loaded it fully, which depends on timing. On the tree before the held
  pairs went first its search found no reset cycle at all. It passed on the
  tree before the input stages took the output stages' `keep`.
- The search of the reset-in-flight tests for a reset cycle depends on
  timing and has not been made robust. `torus.reset_in_flight_vc2` seed 3
  (`make test-long`) found no reset cycle on commit 94f9f16 and finds one
  and passes on this tree, and seed 1 (above) found none on the tree before
  this one.
- `torus.reset_in_flight_ring2` seed 1 dropped two flush tokens at the
  victim's disabled ports after its reset, which the testbench now predicts
  as `DEAD_CHANNEL` counts. No test forces a token onto a disabled port, so
  whether the case runs depends on timing.
- The full-credit check after the rejoin (every VC0 and VC1 of every link has
  all its credits out at once at least once in the steps after the rejoin)
  stays as a check of load, because it is the only one that catches a credit
  the counter holds but the port never uses.
- The full-credit check after the rejoin needs spikes waiting at the far end
  of every link. Steps t+1 to t+3 hold the ejection of half the tiles, as on
  a checkerboard, which also holds the tile between the victim and some
  links. In the VC2 variant the victim's outputs have one credit, so the VC1
  spikes that cross it after the dateline leave it one per credit loop, and
  with the checkerboard alone such a link saw only one of them while its far
  end was held (`link(1,0).east`, `link(1,0).west` and `link(3,2).south`
  reached 1 of their 2 VC1 credits in `torus.reset_in_flight_vc2` with seed
  1). A copy of the RTL that printed the credit counter at every VC1 send
  showed that no credit was lost or gained on those links. The tests now run
  one more step per diagonal of the torus, each holding the tiles whose
  x - y is equal modulo the longer side. That is one tile of every ring, so
  the tiles upstream of it keep sending. The check covers every step after
  the rejoin. One diagonal step does not fill every link it holds (the log
  lists the VCs each step left short), so the check relies on the steps
  together, and VC2 is idle in the diagonal steps. A hold lasts at most 600
  cycles and ends early once every link VC has had all its credits out in
  that step, or once the spike VCs have stood still for two of the longest
  credit loops after moving in the hold. The VC2 variants carry three ring
  spikes per tree in the steps after the reset instead of six, so those steps
  load the links less than in the spike-only tests.
- The VC2 variants of the reset-in-flight tests give the victim's links
  longer wires and other credits than the spike-only tests, and run the
  remote accesses before the reset in waves, so that requests and responses
  for the victim and through it are on its wires together. The search for
  that reset cycle depends on timing. With 20 ring spikes per tree in step 2,
  the 2x1 run of `torus.reset_in_flight_vc2_ring2` found no cycle in which a
  request and a response for the victim were on its wires while spikes were
  on every link, so the rings of two now carry 80 ring spikes per tree in
  step 2. In the 2x2 run the four kinds are never there together within the
  30,000-cycle search, so that run resets without a response for the victim
  on its wires (the 2x1 run has one). The testbench predicts a stray response
  only for a late response that arrives after the drain of the rejoin, and
  fails the test if a response arrives within 200 cycles of its read's
  timeout, where the outcome cannot be told. With seed 1 no stray response
  and no undeliverable management flit occurred, so those predictions have
  not been exercised.
- `mgmt.multi_master_*` and `mgmt.write_read_order` catch a read that
  overtakes the same master's earlier write only if that write still waits
  behind another request when the read arrives, which did not happen in
  their seed-1 runs without a fault. The deliberate test bug that showed the
  checks work had to hold the write at the head as well. None of the three
  tests lets a read time out, so they miss a new read given a tag still held
  by a timed-out read (`mgmt.late_response` catches it). The design review
  (row S11) gives the runs.
- A mutation row whose fault adds, removes or moves a member of the bench's
  class still recompiles its whole bench, because the class header and the
  precompiled header change. Without DFG this no longer holds for M01, which
  changed 2 generated files, but comparing the generated files of the real
  and mutated router bench showed it for M08, M14 and M19. M19 indexes past
  the last error class, which gives Verilator a member for the random value of
  `--x-assign unique`, and M08 and M14 move members. Turning off localizing
  as well (`-fno-localize`) kept the header of M08 and M14 in place, but a
  router bench built with it failed `router.vc2_mark_handback`, and a
  management bench built with it, `-fno-dfg` and `-O0` for the run-once code
  failed `mgmt.remote_rw` and `mgmt.vc2_one_credit`. The cause was not found,
  so localizing stays on. Every row's unit sits only in the router, torus and
  management benches or already runs on the smallest bench that holds it, so
  no row was moved to another bench.
- The time of `make ci` rests on one run held to two cores (see "Use") on a
  machine whose other cores were busy, on a commit before the last two test
  fixes. Most of the mutation time goes to the rows whose fault renumbers the
  generated classes of a bench, so that the whole bench recompiles (M08, M14
  and M19 on the router bench, M44 on the allocator bench). `-fno-dfg`
  stopped that for the other router rows, and `-fno-localize` would stop it
  for M08 and M14, but a router bench built with it failed
  `router.vc2_mark_handback` and a management bench failed `mgmt.remote_rw`
  and `mgmt.vc2_one_credit`, for a reason not found.
- `torus.reset_in_flight_vc2` and `torus.reset_in_flight_vc2_ring2` took 180
  to 250 s and 98 to 164 s of CPU time in the runs on commits 9746f38 and
  94f9f16 on the loaded machine, above the aim of about two minutes
  per test. Their cycles go to the search for the reset cycle, to the wait
  after the reset for the remote reads lost in the victim, which end only by
  the 4,000-cycle remote timeout, and to the ring spikes after the rejoin,
  which the victim's one-credit outputs on long wires pace. The steps after
  the rejoin end each hold once the link VCs are full or the spike VCs stand
  still, and the VC2 variants carry three ring spikes per tree after the
  reset where they carried six. A profile of one torus run put about 75% of its
  time in the evaluation of the router blocks, which the torus bench does for
  all 64 tiles of its 8 by 8 build, also in tests of 4 by 4 and smaller tori.
- The SDC budgets of `out_cred_nonmark` are those that `make pnr-budgets`
  measured for `out_nonmark_hint` on the `make synth-slices` netlist of the
  tree with the entering room hint, and the `nom_held` budgets are those of
  the `nom_urgent` flag it replaced. Neither has been measured again, and
  `make synth-slices` has not been run on the allocator of this tree. The
  `flush_src_pend_spike` budgets of the input slices were set by hand to
  460 ps, the flush unit's own input time for those flags, after the east
  input slice had missed WC setup by 14.7 ps at 440 ps (see the SDC).
- The management unit passes WC setup by 6.3 ps only, and the input slices by
  10.3 ps (east) and 19.3 ps (local).
- The router's top-level assembly is not laid out, because the router, about
  91,000 cells with 15 macros, is past what a layout on these machines can
  take, and an assembly of the laid-out blocks with the flow's hierarchical
  option has not been tried. The block layouts show that each block meets its
  share of the cycle, not that the router meets 400 MHz after layout. The
  wires between the blocks are covered only by the 40 ps that the budgets keep
  for each block port on a path, an estimate rather than a figure from an
  assembled router.
- The block layouts take the port delays of their neighbours from the clock
  arrival at one register of the block itself, which assumes that the
  router's clock tree reaches the registers of every block with the same
  insertion delay at each corner. The skew between that register and the rest
  of the block, and between blocks, is covered only by the clock uncertainty
  (50 ps for setup, 10 ps for hold). The minimum input delay of 15 ps (a
  neighbour's clock to output time at the fast corner) is assumed, not
  measured.
- The router inputs take a minimum delay of 50 ps against the router clock
  pin, which gives no credit for the clock tree that launches the neighbour's
  link register. Hold repair therefore pads
  every link input of an input slice on its way into the slot memory, whose
  hold time is 50 ps, and the east input slice took 1,240 hold buffers at
  clock tree synthesis (`make pnr`).
