# Fritillary-AER

Fritillary-AER is a five-port, lossless multicast address-event router for 2D
torus fabrics of neuro-core tiles. It carries 64-bit single-flit events on
three virtual channels, looks each spike up in a 4,096-tree route table, copies
it to every output the entry names, and tells the local core when all spikes
of a timestep have arrived. One instance sits in every tile, and the same
netlist serves every position of tori from 1x1 to 256x256.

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
  management with a critical bubble per ring.
- Route table of 4,096 five-bit output masks per input, in one
  `fakeram7_2048x39` macro each, writable per entry at any time.
- Turn, U-turn, dateline and disabled-port checks with per-branch counting.
- Separable multicast allocation where a blocked branch never holds its
  siblings, with a round-robin pointer per output and VC.
- Hardware flush of timesteps: flush tokens, per-channel flags, a release
  strobe per step, and a hold of the core that keeps the fabric within two
  steps.
- APB4 registers, in-band remote reads and writes over VC2, 13 error classes
  with sticky status and saturating counters.

The interface is specified in [doc/interface.rst](doc/interface.rst), the
design is explained in [doc/architecture.rst](doc/architecture.rst), and the
design review is kept in [doc/design_review.rst](doc/design_review.rst). The
register header for software is [sw/fa_regs.h](sw/fa_regs.h).

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Synthesizable RTL (`fa_router.f`) and bound checkers (`fa_chk.f`) |
| `dv/` | Reference model in C (`dv/ref`), testbenches (`dv/tb`), macro simulation model, test list, mutation table |
| `model/` | Murphi models of the flush protocol |
| `syn/` | Elaboration script, flow configuration and constraints |
| `sw/` | C register header |
| `doc/` | Specification, architecture, design review |

## Use

The test command is `make ci`. It runs lint (Verilator `-Wall` and slang),
elaboration (Yosys, no latch, loop, undriven or multiply driven net) and every
test in `dv/tests.list`, and ends with the line `N passed, N failed`. CI calls
it through `.ci/run`. The tools needed are Verilator 5, slang, Yosys with
`read_slang`, gcc and GNU make.

| Target | What it does |
|---|---|
| `make lint` | Verilator and slang on the shipped build with its checkers |
| `make elab` | Yosys elaboration check of the whole router |
| `make test` | Reference model self-test, unit and top-level testbenches |
| `make model` | Murphi models of the flush protocol (outside CI, installs rumur) |
| `make synth` | Stock OpenROAD flow synthesis and slow-corner timing (outside CI) |
| `make mutants` | Runs the mutation table against its tests (outside CI) |

## Measured results

The targets are the requirements' figures. Every figure below was measured
by the make target named beside it, on the RTL of this release.

| Target | Required | Measured | Measured by |
|---|---|---|---|
| Hop latency, idle router, every input to every output, every multicast branch | 3 cycles | 3 cycles for every pair, local to local included | `make test` (`router.latency`) |
| Output busy under saturation, weighted single-destination traffic | at least 70% on every output | east 85.1%, west 83.7%, north 84.4%, south 84.6%, local 87.1% (seed 1) | `make test` (`router.saturation`) |
| Release after the last token, idle 4x4 torus | at most 3 cycles per hop of the longest token path plus 8 | 46 cycles against a bound of 50 (longest path 14 links) | `make test` (`torus.release_latency`) |
| Clock, ASAP7 slow corner, after synthesis | 400 MHz (2.5 ns) | worst setup slack 268 ps, no negative slack, 94,329 cells | `make synth` |

The synthesis figure has ideal clocks and no wire load. Layout has not been
run. The flush protocol models pass under `make model` (two models, and two
negative models that must fail, each under five minutes).

## Known issues

Each line is an open item with its reason. The first two are tests that stay
in the suite and fail. `make ci` lists them and does not count them.

- `mgmt.bubble_idle_ring`: with 1 initial credit, the tile whose output holds a
  ring's critical bubble can never send a management flit into that ring while
  the ring is idle, because the bubble is its only VC2 credit and only a flit
  passing straight through moves it. Remote access needs 2 or more initial
  credits on the links of its path until this is fixed.
- `mgmt.vc2_one_credit`: remote accesses from every tile with 1 initial credit
  hang on rings of 2, 3 and 8. Rings of 2 and 3 follow from the item above. On
  the ring of 8 straight traffic could move the bubble, and why it does not has
  not been analysed, so a second fault may exist there.
- The reset tests reset a router between steps with no flit on its links. A
  reset with flits in flight on the links has not been tested.
- Formal proofs, coverage and `make pnr` are not built yet. There is no
  reduced three-port configuration yet. Only the table storage takes size
  parameters.
- `.ci/run` took 12.5 minutes on this machine, over the ten-minute aim,
  mostly to build the Verilator testbenches.
- The mutation table's first run against the tests named in its rows killed 14
  of 30 faults and 15 survived. One row did not build and was removed, and a
  later draw added one row that has not run yet. Most
  survivors sit in the management unit and were run against a test that does
  not exercise it. Each survivor still needs a test that kills it or an
  equivalence proof, and the mutants do not run in CI yet.
