Fritillary-AER architecture
===========================

Fritillary-AER is a five-port router for a 2D torus of neuro-core tiles. Every
event is one 64-bit flit. Spikes and flush tokens travel on VC0 and VC1, and
management flits have VC2 to themselves. A spike names a multicast tree, the
route table of the input where it arrives turns the tree into a set of outputs,
and the router copies the spike to all of them in a single crossing. The router
also tracks timesteps in hardware and tells its core, with a release strobe,
when every spike of a step addressed to it has been ejected. A hop takes three
cycles at the 400 MHz target on ASAP7.

The interface specification is the reference for everything visible at the
ports and in the registers. We refer to its sections by title and do not repeat
its tables. Case numbers of the design review (R1, S1 and so on) are quoted
where a case shaped a unit.

Block diagram
-------------

::

        links in x4     local port (core beats, management flits)
             |                |
             v                v
     +--------------------------------------+
     | input port x5 (3 pools of 8 slots)   |--> credits upstream
     +--------------------------------------+
        | next flit  ^ result       | pending branches
        v            |              v
     +------------------+     +---------------------+
     | route unit x5    |     | multicast allocator |
     | table copy x5    |     +---------------------+
     +------------------+           | grants, selected slots
        ^          | tokens         v
        |          v          +---------------------+
        |    +------------+   | crossbar            |
        |    | flush unit |   +---------------------+
        |    +------------+      |          |           |
        |          |             v          v           v
        |          +-------->  output     ejection    management
        |       tokens, marker ports x4   queue       unit (APB)
        |                        |          |           |
        |                    links out  ej_*, release_* |
        +------------------ table commands -------------+

Units
-----

====================  =========  ===============================================
Unit                  Instances  Job
====================  =========  ===============================================
``fa_input_port``     5          Slots of one input, arrival order, pending
                                 branches, credit return
``fa_route_unit``     5          Flit checks, branch rules, table lookup,
                                 management next hop, token absorption
``fa_route_table``    5          One table copy in a ``fakeram7_2048x39`` macro
                                 (through ``fa_sram_sp``)
``fa_mc_alloc``       1          One slot per input and cycle, on all outputs
                                 it can use
``fa_crossbar``       1          Flit select per output, local output split
``fa_output_port``    4          Credit counters, VC2 bubble mark and its
                                 handoff, token insertion, link register
``fa_flush_unit``     1          Token flags, token emission, release, parity
                                 flip
``fa_local_port``     1          Injection checks, parity and hold, management
                                 slot write, ejection queue, release strobe
``fa_mgmt``           1          APB, registers, remote requester, responder,
                                 error counters
====================  =========  ===============================================

The management unit contains ``fa_mgmt_regs``, ``fa_mgmt_remote``,
``fa_mgmt_responder`` and ``fa_mgmt_errors``. All units except the crossbar and
the RAM wrapper have a bound assertion module (``fa_input_port_chk`` and its
siblings), and all of these except the route table also have a bound module
with the cover points of the test plan (``fa_input_port_cov`` and its
siblings).

The hop
-------

A flit spends three cycles in the router, from the cycle it is valid at an
input to the cycle it is valid at an output.

=====  ===================================================================
Cycle  Work
=====  ===================================================================
0      The input writes the flit into the lowest free slot of its VC at the
       clock edge. If no older flit waits for routing, the flit bypasses the
       arrival-order queue, and the route unit takes it, starts the macro
       read and registers everything that does not need the entry.
1      The route unit selects the entry from the macro word and masks it
       with the legal outputs. The slot becomes routed, or is freed if the
       flit was dropped or absorbed.
2      The allocator selects slots, the crossbar moves them, and the output
       ports load their link registers (the local output pushes into the
       ejection queue). A slot with no branch left is freed.
3      The flit is valid on ``*_out_flit`` or ``ej_tdata``, and the freed
       slot's credit pulse is on ``*_in_credit``.
=====  ===================================================================

As an example, take tile (1, 1) of a 4 by 4 torus, where tree 0x2A7 has the
entry 0x15 (east, north and local) in byte 3 of table word 0x4A9. A spike of
that tree arrives on the west link on VC0 in cycle 0. It takes slot 0 of the
VC0 pool, and the route unit reads macro word 0xA9 at once. In the same cycle
the unit works out the rules for a flit from west on VC0. East (straight on)
and north (an X to Y turn) are legal on VC0, since neither is a dateline link
at (1, 1). Local is legal, and west would be a U-turn. In cycle 1 field 3 of
the word is ANDed with that set, and slot 0 gets east, north and local as
pending branches. In cycle 2 the three outputs each see one request, from the
west input, and grant it. The input accepts one grant, say east, whose pick on
VC0 is slot 0. Slot 0 also has eligible branches on north and local, which
granted the same input, so it leaves on all three. The east and north VC0
counters drop by one and slot 0 is freed. In cycle 3 the spike is on
``east_out_flit``, ``north_out_flit`` and ``ej_tdata``, and
``west_in_credit[0]`` pulses toward tile (0, 1).

Slot pools
----------

Every input has 24 slots in three pools of eight, one per VC. Flits that find
no slot, and what they count, are listed in "Torus links". The local input is
the same module and receives VC0 (core beats) and VC2 (management flits) only.

A slot is occupied from the edge that writes it, routed when its route result
arrives, and free again when its last branch departs or is removed. Tokens and
flits dropped at the route stage are freed by the route result itself. Unrouted
slots wait in one queue of slot numbers per input, shared by the three VCs,
which is how an input routes its flits in arrival order.

VC0 and VC1 keep no order among their slots. The allocator can pick any routed
slot with a branch to an output, and a spike that waits for one output does not
hold back the spikes behind it. VC2 must leave in arrival order. We still let a
VC2 flit take any free slot and keep an 8 by 8 age matrix beside the pool. When
a VC2 flit is written, its row records every slot then occupied as older, and
its column is cleared in the other rows. The head is the occupied slot with no
occupied older slot, and only the head's branch is shown to the allocator. The
pool thus behaves as a FIFO toward the outputs, while a VC2 flit dropped at the
route stage behind a waiting head (an undeliverable one, for example) frees its
slot at once. A pointer FIFO would hold that slot until the head left.

A freed slot becomes a registered credit pulse on ``*_in_credit`` in the next
cycle. Two slots of one VC can be freed in one cycle (a departure and a
route-stage drop), while the link carries one pulse per VC and cycle. A return
counter per VC keeps the surplus and drains it (R2). Disabling a port clears
its slots, its queue and its return counters without sending credits.

Routing and the route table
---------------------------

The route unit takes the flit its input offers when its table copy is free and
answers in the next cycle. In the take cycle it works out the type and pool
checks, the dead VC0 of a dateline input, the branch rules of "Routing" for all
five outputs with each branch's output VC, and the next hop of a management
flit (X first, the shorter way round, ties to east or north). These are
registered, and the cycle after the take only ANDs the entry with the legal
outputs and counts the removed branches.

Each input has a copy of the 4,096-tree table, which lets five lookups run in
one cycle. A copy is one ``fakeram7_2048x39`` single-port macro. Entry
``tree[1:0]`` of word ``tree[11:2]`` holds a tree's 5-bit mask, with four
entries in the low 20 bits of a word, as in a word of the table window. Only
the lower 1,024 of the 2,048 words are used, and the upper 19 bits are never
read.

Lookups and management commands share the macro port. A read command takes the
port for one cycle and returns the word in the next. A write is a
read-modify-write over two macro cycles. The old word is read in the command
cycle, the enabled entries are merged in, and the merged word is written in the
next cycle. Lookups are refused in both cycles. Because an entry is always
written in a single macro write, a spike sees it wholly old or wholly new. A
refused lookup stalls the take handshake, which all flits of the input share,
and tokens and management flits wait out those cycles too.

The management unit sends each command to all five copies, and copy 0 answers
reads. The copies agree on all entries written since power-up, but an entry
never written can differ between copies. Software must therefore write every
entry it uses before the first spike of that tree.

Allocation
----------

The allocator makes two output-first iterations per cycle over the pending
branches of all 120 slots. A branch is eligible when its output VC has room, which means
a credit of that VC at a torus output (and the VC2 rule below), a free ejection
queue entry for a spike to the local output, and a free responder queue entry
for a management request to the local output. A management response needs no
room, because the management unit consumes it on arrival. An output that sends
a flush token or a release marker in this cycle is eligible for nothing.

Each output keeps a round-robin pointer over the inputs per VC and one over the
VCs. An input requests an output on a VC when it has an eligible branch there.
The output picks a VC among the requesting ones while each VC's input arbiter
picks an input, and it grants the input of the chosen VC.

Beside this output stage, each input precomputes for all fifteen (output, VC)
pairs the slot it would send. For VC0 and VC1 this is round robin over the
slots with a branch there, with a slot pointer per input, output and VC. For
VC2 it is the head. For each pick the allocator also works out on which other
outputs that slot has an eligible branch, and on which VC. The picks depend
only on slot state and pointers, so they stay off the grant path.

An input granted by several outputs accepts one with its own round-robin
pointer, and the accepted pair selects one of the fifteen picks through an
AND-OR tree. That slot leaves on the accepted output and on each other output
that granted the input where the slot's branch is eligible, always on the
slot's branch VC, which can differ from the VC the output granted (R1).

Outputs that no slot uses after the first iteration then grant again, this
time among the inputs that got no first-iteration grant, and those inputs
accept one with the same arbiters. The second iteration's arbiters see only
requests from inputs without a first grant, so they run while the first
iteration's inputs accept, and an output used in the first iteration drops its
second grant. As in iSLIP, output and accept pointers move only for
first-iteration matches, while a slot pointer moves whenever its pair sends.
The single pass lost most idle output cycles to grants declined by an input
that accepted another output, and the local input, which only competes on VC0,
was starved at east and west. The second iteration recovers those cycles.

The crossbar is an AND-OR select of the five selected flits per output. At the
local output it sends spikes to the ejection queue and all other types to the
management unit.

Now suppose a spike in slot 3 of the west VC0 pool has branches east, north and
local while east has no VC0 credit. East is not eligible, and the west input
does not request it. North and local grant the west input, which accepts north,
and if slot 3 is the north pick it leaves on north and local together. Slot 3
is left with its east branch and stays occupied, holding one upstream credit,
while the other slots of the west input go on competing for north and local.
When a VC0 credit returns to east, the branch requests, leaves alone and frees
slot 3, whose credit goes upstream. While it waits, the branch counts as a
spike of its parity waiting for the east VC0 channel, and the east token of
that step cannot pass it. If east is disabled instead, the branch is removed
and counted (``DISABLED_BRANCH``), and the slot is freed.

Output ports and credits
------------------------

An output port holds one credit counter per VC. It loads all three from the
port's ``CREDITS`` field in the cycle after the port is enabled and holds them
at zero while it is disabled. A send and a credit pulse in one cycle cancel. A
pulse that would lift a counter above its initial value is dropped together
with its bubble bit and counted. The link register takes a flush token ahead of
a crossbar flit. The port builds the token from the VC and parity given by the
flush unit, and the allocator has already kept the crossbar off that output.

The credit loop of a die link shows why eight slots sustain full rate. Tile A
sends a flit east on VC0 in its allocation cycle c, and its counter drops at
that edge. The flit is on the link in c+1, which is cycle 0 at tile B. B routes
it in c+2, sends it on in c+3 if nothing is in the way, and frees the slot. The
pulse is on B's ``west_in_credit[0]`` in c+4, A counts it at the end of c+4 and
can spend it in c+5. A credit is out for five cycles, and five credits would
keep an idle path busy. With eight, each flit can spend three more cycles in
the round trip before the link slows down, for instance a lost allocation at B,
a wait behind older flits at B's route stage or a table write that holds B's
lookups for two cycles. A receiver holds at most as many flits of a VC as the
sender has credits, which is why eight credits need eight slots.

Critical bubble on VC2
----------------------

Each output port also holds the mark defined under "Critical bubble on VC2" in
the interface specification, loaded on dateline outputs when the port is
enabled. The port tells the allocator whether it has a VC2 credit, whether it
has one for an entering flit (not the mark and not a credit promised to a
request it serves), and whether the mark is its last VC2 credit. A VC2 flit
continuing straight on, from a torus input to the opposite output, needs any
VC2 credit. Any other VC2 flit toward a torus output, from the local input or
turning from X into Y, needs a credit for an entering flit.

When a straight flit takes the last credit from an output that holds the mark,
the output drops the mark and the allocator flags the selection to the input.
The input returns the credit of the freed VC2 slot with ``*_in_bubble`` set,
and the upstream output that counts it takes the mark. The bubble moves one hop
against the flow each time a flit uses it.

In an idle ring no straight flit comes, and with one initial credit the output
that holds the mark has no other VC2 credit. The allocator therefore also tells
each output whether a VC2 head waits to enter there (``enter_wait``). An output
that holds the mark as its only VC2 credit and sees ``enter_wait`` asks its
upstream neighbour for the mark. Three registers per output run the handoff:

``asking``
   Our request is out. It is set with the request pulse, which leaves from a
   register on the opposite input's ``*_in_mark_req``, and cleared by the
   acknowledgement.
``stale``
   While asking, our mark was taken, a bubble arrived or we served a request
   ourselves. The acknowledgement then leaves the mark alone.
``serving``
   A request from downstream waits for a VC2 credit. While it waits, the last
   credit is kept from entering flits, as with the mark.

A request is served in the cycle in which the counter stays above zero after
that cycle's send and return, by setting the mark (or keeping it) and loading
the acknowledgement into the link register beside the flit. A send in the cycle
the request arrives still sees the old eligibility, which the model covers as
the send coming first. The ``stale`` rule is what the Murphi model asked for: in
a ring of 2 a mark taken while the request is out can come back before the
acknowledgement, and clearing it then would leave the ring without one.

Local port
----------

A core beat is checked and stamped with the tile's coordinates in its handshake
cycle and written straight into the local input on VC0. The local port counts
the free VC0 and VC2 slots of the local input from that input's credit pulses,
and ``inj_tready`` is a register computed from ``CTRL.ENABLE`` and the next
cycle's counts, hold and slot reservation. Beats of a management type or the
wrong parity are dropped and counted and use no slot.

The management unit offers one flit at a time. When a VC2 slot is free, the
local port reserves the slot write one cycle ahead, keeps ``inj_tready`` low in
that cycle and writes the management flit. This choice in front of the slot
write keeps the local input at three cycles to every output (R7). The cycle
after a management write is never reserved, because the management unit still
shows the written flit in its handshake cycle.

An accepted token flips the injection parity and sets the hold, which keeps
``inj_tready`` low until this tile's release of the token's parity. A write of
``FLUSH.PARITY`` sets the injection parity and also clears the hold.

The ejection queue is a 4-entry shift register with the head in entry 0. The
crossbar pushes spikes and the flush unit pushes release markers, which carry
their parity in the spike's parity field. A marker at the head leaves without
``ej_tready`` and raises ``release_strobe`` in the next cycle. A second marker
right behind it waits a cycle, and each strobe is a single pulse.

Timestep flush
--------------

The flush unit implements the rules of "Timestep flush" in the interface
specification. It holds the current parity, a token flag per input channel and
parity, and a sent mark per output channel. A route unit reports an absorbed
token with its VC and parity in the cycle after the take, and the flag is set
at the end of that cycle. Each input reports, per parity, output and output VC,
whether a routed spike still waits with a branch there. The live channels and
each output channel's dependence on the input channels are derived from the
branch rules and the port enables, and registered.

An output channel sends when it is live, has not sent yet, has the flags of all
channels it depends on, has no waiting spike of the current parity and has a
credit (for the release, a free ejection queue entry). VC0 goes before VC1 on
one port. Each token and marker carries the router's current parity, the only
parity the unit can emit. In the cycle after every live output channel and the
release have sent, the unit clears the flags and sent marks of that parity and
flips it. Nothing is sent while a ``FLUSH.PARITY`` write is applied, because
the write clears the sent marks. ``FLUSH.EMPTY`` is set when the five inputs
hold no flit.

A token is absorbed at the route stage in arrival order, so the spikes ahead of
it on its input are routed, and seen as waiting, before its flag is. A token
therefore cannot overtake a spike of its parity inside the router.

As an example, follow the token of step t (parity p) from the core of tile
(0, y) to the release at (2, y) in a row at least four tiles wide. Every router
is at parity p, no spike waits, and all other input channels of (1, y) and
(2, y) already have their flags of p. In a running fabric the last flag to
arrive decides instead.

* Cycle 0. The core's token is accepted, the injection parity flips, and
  ``inj_tready`` stays low from cycle 1 until the release of p at (0, y). The
  route unit takes the token from its VC0 slot.
* Cycle 1. The token is absorbed, its slot is freed, and the local flag is set
  at the end of the cycle.
* Cycle 2. East VC0 at (0, y) depends only on the local injection, because the
  west input's VC0 is dead at x = 0, a VC1 flit from west stays on VC1 and no
  Y input may turn into X. It sends the token, which spends a VC0 credit like
  any flit.
* Cycles 3 to 5. The token reaches the west input of (1, y), sets its flag,
  and east VC0 of (1, y) sends a token in cycle 5.
* Cycles 6 to 8. The same happens at (2, y), where the new flag completes the
  release. The marker enters the ejection queue at the end of cycle 8.
* Cycles 9 and 10. The marker leaves the head in cycle 9, and
  ``release_strobe`` pulses with parity p in cycle 10.

Flush pipeline model
~~~~~~~~~~~~~~~~~~~~

The flush unit and the allocator are also checked together, cycle by cycle, in
the Murphi model ``flush_pipe`` of ``make model``. The model already follows
the allocation split over two cycles that is planned to close the allocation
cycle. The RTL of this version still allocates in cycle 2 alone, as described
under "Allocation", so the model does not check it. The hop keeps its three
cycles:

=====  ===================================================================
Cycle  Work in the model
=====  ===================================================================
0      The flit is written into a free slot of its VC, and the route unit
       takes it.
1      The route result is written into the slot's pending branches and is
       also passed straight to the allocator's input stage. Each input
       nominates at most one slot, with those of its pending branches that
       have room by the registered counters (credits, ejection queue
       entries). The nomination is registered at the end of the cycle, and
       an absorbed token sets its flag at the same edge. A slot nominated in
       one cycle is not a candidate in the next.
2      Each output grants one nominating input after checking the room as it
       is now and that the nomination is still live (slot occupied, branch
       pending, port enabled). A ready token or release marker takes its
       output ahead of any granted flit. Granted branches are cleared, and
       the slot is freed with its last branch.
=====  ===================================================================

A nominated spike keeps its pending branch until an output grants it. The
flush unit takes its waiting spikes from the pending branches and from the
type and parity kept beside each slot, not from the slot memory, so it still
counts a nominated spike as waiting and the token of that step waits behind
it. The only bypass is the route result into the input stage, and the only
stall is the one-cycle exclusion of a nominated slot.

The model checks that no token or marker of parity p leaves an output channel
while a spike of parity p has a branch pending there, nominated or not. Every
spike of a step must have left east before the east token of that step and
reached the core before its release. A nomination must still name an occupied
slot and pending branches when the output stage reads it, and no branch may
leave twice or without room. The fabric must stay within two steps, and every
hold of the core must be able to end, which rules out a deadlock.

To finish within the limit, the model has only the west input, the east
output and the local port of a ring router, 2 slots per VC, an ejection queue
of 2 entries and one downstream credit per VC. The upstream tile sends one
spike per step and only on VC0, so VC1 carries tokens alone. Every spike goes
east and local, both stages have fixed priority (west before local, VC0
before VC1, older slot first), and there is one nomination per input. No port
is disabled, so a nomination is always live at its grant, and the model
asserts that instead of exercising the live check.

Three variants must fail. They are deliberate test bugs applied to copies of
the model by the run script.

==========================  ==============================================  ===========================
Variant                     Change                                          Expected failure
==========================  ==============================================  ===========================
``nominated_not_waiting``   The flush unit ignores a nominated spike        A token or marker ahead of
                                                                            a waiting spike
``no_exclusion``            A slot can be nominated in consecutive cycles   A nomination that names a
                                                                            freed slot or a branch
                                                                            already sent
``hint_room``               The output stage grants on the room seen at     A branch sent without room
                            nomination
==========================  ==============================================  ===========================

Management
----------

APB and the remote responder share one register block. It grants one new access
per cycle, APB first, and a control register answers in the cycle it is
granted. Table window accesses go through a small sequencer that owns the table
command port until the table has taken the write or returned the read, which
gives the waits of "APB". While one requester waits on the table, the other can
still reach the control registers. The byte strobes of an APB table write
select entries. A remote table write selects them with bit 7 of each byte (S4),
and a remote write to any other register writes all bytes.

A remote command builds one flit for an injection stage, which alternates
between the requester's flits and the responder's answers and hands them to the
local port. The requester matches responses and handles timeouts and held tags
as "Remote access" describes. The responder queues up to four requests and runs
them in order, and a read at the head waits until the answer of the previous
read has left its register.

Every unit reports per-cycle increments for each error class. The error block
adds them in two registered stages, so a count and its sticky bit follow the
report by two cycles. When a port disable removes more branches than one
increment can hold, the input reports the rest in later cycles.

Reduced configurations
----------------------

``fa_router`` takes the three build options of the interface specification,
``PortsPresent``, ``SlotsPerVc`` and ``TableDepth``, and their defaults give the
shipped router. We pass them down rather than copy units, so the reduced router
of the formal proofs is the shipped RTL with other values.

``PortsPresent`` masks the ``PORT_ENABLE`` write in ``fa_mgmt_regs``. An absent
port's enable is then a constant 0, its input never takes a slot, its output
counters stay at zero, and synthesis removes that logic. Only the count of a
flit arriving at a disabled input stays, so a valid on an absent port's pins
is still counted (``DEAD_CHANNEL``). ``SlotsPerVc`` sizes
the pools of ``fa_input_port``, the slot vectors of ``fa_slot_if`` and
``fa_route_if``, the allocator's picks and the local port's initial credit
counts, and each unit derives its slot widths from it. The package constants
of the same names keep the shipped values for the testbenches. The allocator
widens its arbiter vectors to at least the port count, because with 2 slots per
VC the 4 spike slots would be narrower than the 5-port pointer masks.

``TableDepth`` goes through ``fa_route_unit`` to ``RamDepth`` of
``fa_route_table`` and ``Depth`` of ``fa_sram_sp``. At 2,048 words the wrapper
places the macro, and at any other depth it is a behavioural array that also
returns the old word on a write. Elaboration stops if ``RamWidth`` (39) cannot
hold the 20 entry bits. With fewer than 1,024 words the upper word address bits
are dropped and trees alias, and the route table checker then skips its shadow
comparison. The upper limit of ``CREDITS`` stays at ``MaxCredits`` (8) in every
build.

The management sub-modules take the counter width, timeout width, number of
read tags and responder queue depth as parameters, and ``fa_mgmt`` fixes them
at the register map's values (16, 24, 4 and 4). The ejection queue depth (4) is
a local constant of ``fa_local_port``.

Implementation
--------------

``make synth`` synthesizes the router on the ASAP7 platform of the OpenROAD
flow, with the five table macros, and times it at the slow corner. The
constraints set a 2.5 ns clock with 50 ps of uncertainty and 500 ps maximum
input and output delays. The allocation cycle is the path at risk (R8). The
README gives the figures that ``make synth`` measured.
