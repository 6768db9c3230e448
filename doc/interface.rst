Fritillary-AER interface specification
======================================

Fritillary-AER is a five-port router for a 2D torus of neuro-core tiles. It
carries 64-bit single-flit events on three virtual channels (VC0 and VC1 for
spikes and flush tokens, VC2 for management), copies a spike to every output
that its route table entry names, and tells the local core when all spikes of
a timestep have arrived. This document defines everything that can be seen at
the ports and in the registers. It is the reference for the testbench and the
reference model. Where it and the RTL disagree, the RTL is wrong.

The router runs on one clock (``clk``, 400 MHz target) with one synchronous
active-low reset (``rst_n``). APB runs on the same clock and reset, so there is
exactly one clock domain and one reset.

Top-level ports
---------------

The four torus ports are east (toward x+1), west (x-1), north (y+1) and south
(y-1). The table shows the east port; west, north and south are identical with
their own prefix.

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``east_in_valid``
     - in
     - 1
     - A flit arrives on the east link this cycle
   * - ``east_in_vc``
     - in
     - 2
     - VC of the arriving flit (3 is illegal)
   * - ``east_in_flit``
     - in
     - 64
     - Arriving flit
   * - ``east_in_credit``
     - out
     - 3
     - Bit v pulses for one cycle to return one slot of VC v
   * - ``east_in_bubble``
     - out
     - 1
     - The VC2 slot returned with ``east_in_credit[2]`` is the ring's critical bubble
   * - ``east_in_mark_req``
     - out
     - 1
     - Pulses for one cycle to ask the east neighbour's west output, which feeds
       this input, to mark a VC2 credit (sent for this router's west output)
   * - ``east_in_mark_ack``
     - in
     - 1
     - Acknowledgement of ``east_in_mark_req`` from the east neighbour
   * - ``east_out_valid``
     - out
     - 1
     - A flit leaves on the east link this cycle
   * - ``east_out_vc``
     - out
     - 2
     - VC of the leaving flit
   * - ``east_out_flit``
     - out
     - 64
     - Leaving flit
   * - ``east_out_credit``
     - in
     - 3
     - Credit pulses from the downstream input, one bit per VC
   * - ``east_out_bubble``
     - in
     - 1
     - Bubble bit from the downstream input, valid with ``east_out_credit[2]``
   * - ``east_out_mark_req``
     - in
     - 1
     - Request from the east neighbour that this output mark a VC2 credit
   * - ``east_out_mark_ack``
     - out
     - 1
     - Pulses for one cycle when this output has served ``east_out_mark_req``
   * - ``inj_tvalid``, ``inj_tready``, ``inj_tdata[63:0]``
     - in, out, in
     - 1, 1, 64
     - AXI4-Stream injection from the core (router is the slave)
   * - ``ej_tvalid``, ``ej_tready``, ``ej_tdata[63:0]``
     - out, in, out
     - 1, 1, 64
     - AXI4-Stream ejection to the core (router is the master)
   * - ``release_strobe``
     - out
     - 1
     - One-cycle pulse: every spike of the step with ``release_parity`` has been ejected
   * - ``release_parity``
     - out
     - 1
     - Parity of the released step, valid with ``release_strobe``
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[13:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     -
     - APB4 requester signals
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     -
     - APB4 completer signals

Every output is driven from a register except ``prdata``, ``pready`` and
``pslverr``, which follow the APB access phase.

Flit format
-----------

Bits 63 to 61 hold the type. The eight codes are spike (0), flush token (1),
management write (2), management read (3) and management response with read
tag 0 to 3 (4 to 7). A response has no spare bits, so its tag travels in the
type code.

.. list-table:: Spike and flush token
   :header-rows: 1

   * - Bits
     - Field
     - Notes
   * - 63:61
     - type
     - 0 spike, 1 token
   * - 60
     - parity
     - Timestep parity
   * - 59:48
     - tree
     - Route table index (spike only)
   * - 47:40
     - src_x
     - Source x, written by the router at injection
   * - 39:32
     - src_y
     - Source y, written by the router at injection
   * - 31:16
     - reserved
     - Carried unchanged
   * - 15:0
     - payload
     - Graded payload, carried unchanged

A token sent by a router carries 0 in every field but type and parity.

.. list-table:: Management write, read and response
   :header-rows: 1

   * - Bits
     - Field
     - Notes
   * - 63:61
     - type
     - 2 write, 3 read, 4 + tag response
   * - 60:53
     - dest_x
     - Destination x
   * - 52:45
     - dest_y
     - Destination y
   * - 44:33
     - addr
     - 12-bit register word address at the destination
   * - 32
     - error
     - Response only: the access failed (as ``pslverr`` would)
   * - 31:0
     - data
     - Write data, read data, or for a read the requester field below

In a read, the data field holds the requester: ``req_x`` in bits 31:24,
``req_y`` in bits 23:16 and the 2-bit tag in bits 1:0. The other bits are zero.
The response is sent to (``req_x``, ``req_y``) with the read's address.

Torus links
-----------

A link is credit-based and never stalls a flit that has been sent. It delivers
flits in the order they were sent, whatever its length. The sender
holds one credit counter per VC. A flit may be sent on VC v only while that
counter is above zero, and sending decrements it. The receiver returns one
credit on ``*_in_credit[v]`` for every flit of VC v that it took into a slot,
when that slot is freed. At most one credit per VC is returned per cycle. A
credit pulse seen by the sender in cycle k is counted at the end of cycle k,
and no flit that waited for it is on the link before cycle k+3. If the counter
of VC0 or VC1 reads zero in cycle k and flits wait for the credit, the output
sends one of them in cycle k+3 when every branch pending at the output is on
that VC, no input that holds such a branch has a branch pending at another
output, no flush token takes the output in cycle k+2, and the output and
those inputs stay enabled from cycle k to cycle k+2. Otherwise the allocation
rules ("Allocation and ordering") can delay it.

Each output port loads its three counters with the port's programmed initial
credits (1 to 8, the same for all three VCs) when the port is enabled. The
receiving input has 8 slots per VC, so the value must not exceed the free slots
of the neighbour. The round trip on a die link (send, slot write, route and
nomination, grant, credit register, counter update, room seen by the input
stages) is six cycles, so 8 credits keep a link busy every cycle. Longer links need the same 8 credits and lose rate in
proportion (rate is about credits / round trip).

A credit that would raise a counter above the initial credits is ignored and
counted (``CREDIT_OVERFLOW``).

Times at the pins are taken from the rising edge at the router's clock pin,
at both corners. Every input must be stable from 500 ps after the edge until
50 ps after the next edge. Every link output changes no earlier than 75 ps and
is stable by 475 ps after the edge, so a link works when the clock pins of the
two tiles it joins are at most 25 ps apart. The outputs of the local port and
the APB port change no earlier than 75 ps after the edge and are stable 500 ps
before the next edge.

Flits that a receiver takes into a slot always return their credit, also when
they are dropped later at the route stage. Flits that take no slot return no
credit: a flit with VC 3, a flit arriving at a disabled port, and a flit that
finds no free slot of its VC.

VC rules on the links:

* VC0 and VC1 carry spikes and flush tokens. VC2 carries management flits.
  Another type on a VC is dropped and counted (``BAD_TYPE``).
* The link leaving a ring's last tile is the dateline: east at
  x = width-1, west at x = 0, north at y = height-1, south at y = 0. The same
  link, seen from the receiving end, is a dateline input (west input at x = 0,
  east input at x = width-1, south input at y = 0, north input at y = height-1).
* VC0 on a dateline link is dead. Nothing is sent on it, and a flit arriving on
  it is dropped and counted (``DEAD_CHANNEL``).

Critical bubble on VC2
~~~~~~~~~~~~~~~~~~~~~~

Management flits use one VC, so every ring (one direction of one row or one
column) keeps at least one free VC2 slot marked as its critical bubble. Flits
entering the ring never take it, so the ring is never full and VC2 cannot
deadlock inside it. The output port that holds the credit of that slot holds the
mark, one flag per output. The rules are:

* When a port is enabled, its output takes the mark if it is a dateline output.
  Every other output starts without it.
* A VC2 flit entering a ring (from the local input, or turning from the x ring
  into the y ring) may leave on a credit reserved for it (see below) or on a
  credit that is neither the mark nor promised to a request that the output
  serves (VC2 credits > 1 when the output holds the mark or serves a request,
  > 0 otherwise).
* A VC2 flit continuing straight may take any VC2 credit that is not reserved.
  When the only such credit left is the mark, the flit takes it, the output
  loses the mark, and the input that the flit leaves returns that slot's credit
  with the bubble bit set.
* A credit pulse on VC2 with the bubble bit set gives the receiving output the
  mark. A bubble bit without a VC2 credit pulse is ignored.

With these rules alone, an output whose only VC2 credit is the mark can send no
entering flit until a straight flit moves the mark, and in an idle ring none
comes. With one initial credit this is always the case at the output that holds
the mark. Rings of 2 and 3 never carry straight management flits at all,
because the shorter way round is one hop, so there the mark never moves. Such
an output therefore hands its mark upstream:

* When an output holds the mark, has no other VC2 credit and a VC2 flit waits to
  enter there, it sends a mark request upstream, a one-cycle pulse on the
  ``*_in_mark_req`` of the opposite port (the east output asks on
  ``west_in_mark_req``). It has at most one request out and sends no other
  until the acknowledgement arrives.
* An output that receives a request on ``*_out_mark_req`` serves it in the
  first cycle in which it has a VC2 credit left after that cycle's sends and
  returns, not counting a reserved credit. If it holds the mark it keeps it,
  otherwise it marks that credit.
  It then pulses ``*_out_mark_ack``. From the request until it is served, the
  output keeps its last VC2 credit from entering flits as if it were marked,
  unless it is reserved.
* The acknowledgement on ``*_in_mark_ack`` clears the requesting output's mark,
  unless the mark changed while the request was out: a straight flit took it,
  a bubble arrived at that output, or the output served a request itself. The
  output then keeps whatever mark it holds and asks again if it still needs to.
* The credit freed by the acknowledgement can be reserved for the entering
  flits of that output, and neither straight flits nor requests may take a
  reserved credit. An output holds a reservation after a cycle if its mark was
  released in that cycle, or it held the reservation and no entering flit left
  there, and if a VC2 flit other than the one that left in that cycle still
  waits to enter there. The reservation therefore ends when an entering flit
  leaves, when no VC2 flit waits to enter any more (its input was disabled) or
  when the port is disabled. The credit of a mark released in the cycle in
  which an entering flit leaves on another credit is reserved for the flits
  that still wait. An acknowledgement and a request that arrive in the same
  cycle are taken in that order. The request waits only if the freed credit was
  reserved, otherwise it is served on that credit in the same cycle.
* A port ignores mark requests and acknowledgements while it is disabled, and
  disabling it clears its mark, its reservation and any request it sent or
  serves.

An entering flit thus needs no particular cycle to leave, and an output that
holds a reservation never asks again, because it has the reserved credit
besides any mark. While VC2 flits wait to enter at an output, its mark is
released at most once before one of them leaves there, where a release in the
cycle in which one leaves counts for those that still wait (a handback bound of
1). The bound is per output. Which of several waiting flits takes the reserved
credit is up to the output's arbiters, so a flit can see more than one
handoff while flits of other entering inputs go first. Only the local input
enters at the east and west outputs, so there the bound holds per flit.
Without the reservation, in a ring of 2 with flits waiting to enter at both
outputs, the request of the other output marks the freed credit again before
the waiting flit can be granted on it, and the mark passes back and forth for
ever. The reservation never holds the mark, so the ring keeps its bubble, and
a straight flit kept from a reserved credit waits only for an entering flit
that has room, although a later handoff can reserve its room again (see
"Allocation and ordering").

The request travels with the credit returns and the acknowledgement with the
flits, so each sees the delay of its direction of the link. A port must stay
disabled longer than the delay of its links, so that no request or
acknowledgement sent before the disable arrives after the enable. The rejoin
procedure meets this.

For example, take a row of three tiles with one initial credit, where the east
output of tile 2 holds the mark and tile 2 starts a remote write to tile 0. The
east output asks on ``west_in_mark_req``. The east output of tile 1 has its free
credit, marks it and acknowledges. When the acknowledgement arrives, tile 2
clears its mark and the write leaves on the now ordinary credit. Tile 1 holds
the mark until it needs to enter the ring itself.

In a ring of two tiles with one initial credit, where both outputs have a flit
waiting to enter and output B holds the mark, B asks and A marks its credit and
acknowledges. The acknowledgement clears B's mark and reserves B's credit. A,
whose only credit is now the mark, asks B at once. B keeps that request waiting
while its flit waits for the output, serves it when the credit comes back, and
A's flit enters next. Each handoff lets one flit in.

The handoff was model-checked before it was built (``make model``, model
``vc2_bubble``) on rings of 2 and 3 with one slot per credit, links of any
delay, straight, entering and leaving flits, and disable and enable of the
ring. The model checks that the ring always holds a mark or a bubble in flight,
that a mark sits only on a non-zero counter, that at most one request is out
per link and every acknowledgement answers one, that no state is stuck, and
that with new traffic stopped every entering flit can enter and the ring can
drain. Three variants must fail. Without the handoff the model stops with a flit
that can never enter. If an acknowledgement always cleared the mark, the mark
could go round a ring of 2 while the request was out, return to the requester
and be cleared there, leaving the ring without one. If an output that has a
request out waited before serving one, two outputs that both hold a mark and
ask each other would wait forever. The rules above avoid all three. They can
leave a ring with more than one mark for a while, which is safe, and a request
that reaches an output holding a mark removes one. The reservation and the
cycles of the handoff were checked in a second, cycle-level model
(``vc2_handoff``, see "Critical bubble on VC2" in the architecture).

The model covers one credit per link, and two on the ring of 2 (two credits on
the ring of 3 do not finish in five minutes). A cycle of the RTL in which several
of its events coincide is checked as one order of those events, and a disable
and enable of the ring is taken as one step with VC2 empty.
Verification of the RTL relies on these rules holding at every output: a mark
only on a non-zero VC2 counter, an acknowledgement only while a request is out,
and at most one request out per link.

Local port
----------

Injection
~~~~~~~~~

``inj_tready`` comes from a register. A beat is accepted when ``inj_tvalid``
and ``inj_tready`` are both high. The router overwrites ``src_x`` and ``src_y``
of every accepted spike with its own coordinates. ``inj_tready`` is high when
all of these hold:

* reset has ended and ``CTRL.ENABLE`` is set,
* the local input has a free VC0 slot for the beat,
* the management unit does not own the slot write in this cycle (it asks a cycle
  ahead, and ``inj_tready`` is low in the cycle its flit is written),
* the core is not held for a release (below).

The core may inject spikes and flush tokens. Other types are dropped and
counted (``BAD_TYPE``). The router keeps an injection parity, 0 after reset.
A spike or token whose parity differs from it is dropped and counted
(``INJ_PARITY``). An accepted token flips the injection parity, and from the
next cycle ``inj_tready`` stays low until this tile's ``release_strobe`` for
that token's parity. The core therefore cannot start step t+1 before its own
release of step t. Writing ``FLUSH.PARITY`` also sets the injection parity.

Ejection and release
~~~~~~~~~~~~~~~~~~~~

Spikes for this tile enter a 4-entry ejection queue. The head is presented on
``ej_tdata`` with ``ej_tvalid`` and follows the AXI4-Stream rules (stable until
accepted). The flit is the spike as injected, with the source coordinates
stamped at the source tile. When the flush unit releases a step, a release
marker enters the queue behind the spikes already in it. When the marker
reaches the head, it leaves in that cycle without waiting for ``ej_tready``,
and ``release_strobe`` pulses for one cycle in the next cycle, with
``release_parity``. ``ej_tvalid`` is low while the marker is at the head.
Spikes of the next step may be queued behind the marker.

Routing
-------

Each input routes its flits in arrival order, across all its VCs, at most one
per cycle.

Spikes
~~~~~~

The spike's tree ID indexes the route table. An entry is a 5-bit output mask
(bit 0 east, bit 1 west, bit 2 north, bit 3 south, bit 4 local). The router
removes each branch that breaks a rule below, counts each removed branch, and
chooses the output VC of each remaining branch.

.. list-table::
   :header-rows: 1

   * - Input
     - Output
     - Outcome
   * - any
     - local
     - legal
   * - local
     - torus
     - legal, VC1 on a dateline link, else VC0
   * - x port
     - same port (U-turn)
     - removed (``TURN``)
   * - y port
     - same port (U-turn)
     - removed (``TURN``)
   * - y port
     - x port
     - removed (``TURN``)
   * - x port
     - y port
     - legal, VC1 on a dateline link, else VC0
   * - torus, VC0
     - opposite port (straight)
     - legal, VC1 on a dateline link, else VC0
   * - torus, VC1
     - opposite port, not a dateline link
     - legal, VC1
   * - torus, VC1
     - opposite port, dateline link
     - removed (``TURN``)
   * - any
     - disabled torus port
     - removed (``DISABLED_BRANCH``)

A spike with no branch left, including one whose entry is empty, is dropped
and counted (``NO_BRANCH``). Branch
checks are applied in the order of the table, and a branch is counted once,
under the first rule that removes it. Flush tokens are absorbed at the input
where they arrive and are never forwarded (see Timestep flush).

Management flits
~~~~~~~~~~~~~~~~

Management flits route by destination, x first, around each ring the shorter
way. With dx = (dest_x - x) mod width, the flit goes east when 2 dx <= width
and west otherwise, and the same in y with north and south. When dx and dy are
both zero it goes to the local management unit.

Software must program every tile consistently. Every tile holds in ``SIZE``
the real width and height of the torus. Every tile of a row holds the same y
in ``POSITION``, and every tile of a column the same x. Going one tile east, x
rises by one modulo the width, and going one tile north, y rises by one modulo
the height. With such registers a management flit reaches its destination the
shorter way round, it never leaves by the port it came in on or turns from y
into x, and it crosses each ring's dateline at most once. A skewed numbering
breaks the rule even when every row on its own counts up by one going east.
For example, in a 4 by 2 torus whose row 1 is numbered x = 1, 2, 3, 0 from
west to east, a write from (0,0) to (1,1) goes east to the tile of row 0 that
holds x = 1 and north into row 1, where the tile it reaches holds x = 2. That
tile sends it west, a turn from y into x, and drops it.

A management flit from a torus input may go straight on, turn from an x port
into a y port, or go to the local output, as a spike may. A flit from the local
input may take any next hop. The next hop is checked in the order of the table
below, and a dropped flit is counted once, under the first rule that drops it.

.. list-table::
   :header-rows: 1

   * - Input
     - Next hop
     - Outcome
   * - any
     - none, destination outside the torus (``dest_x > width-1`` or
       ``dest_y > height-1``)
     - dropped (``UNDELIVERABLE``)
   * - torus
     - same port (U-turn)
     - dropped (``TURN``)
   * - y port
     - x port
     - dropped (``TURN``)
   * - any
     - disabled torus port
     - dropped (``UNDELIVERABLE``)
   * - any
     - any other
     - legal, VC2

A destination outside the torus is therefore never a turn drop, whatever port
the shorter way would give, and a turn toward a disabled port counts as
``TURN`` alone.

The turn rules stop the flits that inconsistent registers would lock at the
head of an input or send against the X-then-Y order. For example, in an 8 by 2
torus where tile (7,0) holds a width of 16, a read from (5,0) to (1,0) leaves
east (dx = 4, a tie) and (6,0) sends it on east. At (7,0), dx = (1 - 7) mod 16
= 10, so its next hop would be west, back out of the port it came in on. The
read is dropped at (7,0) and counted there (``TURN``).

Other faults of the registers are not detected, and only the rule above
prevents them. A flit can be delivered to the wrong tile. For example, in an 8
by 2 torus where tile (3,1) holds x = 4, a write from (0,1) to (4,1) goes east
and is executed at (3,1), which finds dx and dy zero. A read to (4,1) is
answered by (3,1), and the response carries the read's tag and address, so the
requester completes it as if (4,1) had answered. A flit can also circle a ring
for ever (below).

A dropped management flit frees its slot and returns its credit like any flit
dropped at the route stage, and its sender gets no sign of the drop. A read
whose request or response is dropped ends with ``timeout`` at its requester
(with ``REMOTE_TIMEOUT`` not 0, otherwise it stays ``busy``). A dropped write
is not reported, but a later read from the same tile to the same
destination takes the same path while the registers on it are unchanged, so
the fencing read times out as well.

Management flits have no dateline rule. VC2 is kept free of deadlock by the
critical bubble of each ring and not by a second VC, so a management flit may
cross a dateline straight on.

The router checks a hop against its own registers only, a management flit has
no room for a hop count, and VC2 has no second channel to mark a dateline
crossing. When the registers of a ring break the rule above so that every tile
of the ring sends a flit straight on, the flit therefore circles that ring for
ever. For example, if every tile of a row of 4 holds a width of 8, a flit for
x = 4 goes east at every tile, with dx of 4, 3, 2 and 1 and then 4 again after
the wrap. Each such flit holds a VC2 slot of the ring, and enough of them fill
every VC2 slot of the ring except the bubble, or every slot when no tile of the
ring holds the dateline (as in this example). No management flit can then
enter the ring. The stop spreads to tiles whose registers are correct. A flit
that waits to turn from an x ring into a full y ring holds the head of its
input's VC2, so the x ring behind it stops as well, and remote access stops
between every pair of tiles whose path uses one of these rings. Circling flits
stay until the ports of their ring are disabled, and registers that break the
rule are corrected as described in Correction of tile registers.

Latency
-------

Latency is counted from the cycle a flit is valid at an input (link valid, or
the injection handshake) to the cycle it is valid at an output (link valid, or
``ej_tvalid``). On an idle router (empty slots, no table write, credits and
ejection space available) a spike crosses in exactly 3 cycles from every input
to every output, including local to local, and every branch of a multicast
spike leaves in the same cycle.

Throughput
----------

With all five inputs saturated by uniform random single-destination spikes,
every output must be busy in at least 70% of the cycles. In that load every
torus input is offered a spike on VC0 and on VC1 in every cycle in which it
holds a credit, and the core offers a spike in every cycle. Each spike goes to
one output drawn uniformly among those that its input may reach by the turn
rules. The peers return each credit 3 cycles after its flit, and the core
takes an ejected spike in every cycle. The east and west inputs thus send a
quarter of their spikes to each of the straight output, north, south and
local, the north and south inputs half straight on and half to local, and the
local input a fifth to each output. ``router.saturation_uniform`` measures
this at tile (1,1) of a 4x4 torus, where no link is a dateline, over 2,500
cycles after 500 cycles of warm-up.

The weighted saturation load of ``router.saturation`` is the same except for
the destinations, which offer every output exactly one flit per cycle. The
east and west inputs send to the straight output, north and south in the
ratio 2:1:1, the north and south inputs straight on or to local in equal
shares, and the local input to east and west in equal shares.

The two-stage allocator, with an input stage in cycle 1 and an output stage in
cycle 2, was sized with a cycle model of the hop before its RTL was written
(``dv/ref/fa_alloc_model.c``). In the input stage each input nominates a slot
together with those of its branches that have room by the registered credit
counters. In the output stage each output grants one nomination after checking
the credit of the branch's VC as it is now. The outcome of a nomination is
known one cycle later. The model runs the weighted load with 500 cycles of
warm-up and 2,500 measured cycles, and busy is the share of measured cycles in
which an output sends a flit. We take one nomination per input only if every
output reaches 75% on all three seeds. Otherwise each input's slots are split
into two banks, each of which nominates one slot per cycle, toward outputs the
other bank did not nominate.

The first three forms below keep a nominated slot out of the next cycle's
candidates. One nomination leaves east at 74.96% on seed 1, just short of the
rule, so the allocator uses two banks. The design review then found that this
exclusion and a fixed bank order can starve an input or a bank (cases P6 and
P7 of the design review), and later that round-robin pointers cannot bound
the wait of a branch whose room comes and goes (P12). The shipped rules, in
the last form, let a slot stay a candidate while an output ignores the slot
it granted in the previous cycle, and choose with least-recently-used
arbiters in both stages, as the rules below say. With them two banks keep
every output at 83% or more, and one nomination stays below 75%. A single
stream from one input to one output (``make alloc-model`` with ``-f`` in
``ALLOC_FLAGS``) fills the output in every cycle. The figures below were
measured by ``make alloc-model``. The form with the outcome at once lets the
input stage see the outcome in the cycle of the grant and shows what the
delay costs.

.. list-table::
   :header-rows: 1
   :widths: 34 8 11 11 11 11 11

   * - Form
     - Seed
     - East
     - West
     - North
     - South
     - Local
   * - One nomination
     - 1
     - 75.0%
     - 77.8%
     - 77.5%
     - 81.9%
     - 84.0%
   * - One nomination
     - 2
     - 76.4%
     - 77.4%
     - 80.7%
     - 79.8%
     - 81.3%
   * - One nomination
     - 3
     - 75.2%
     - 78.2%
     - 79.8%
     - 79.7%
     - 82.7%
   * - Two banks
     - 1
     - 91.1%
     - 93.2%
     - 97.1%
     - 95.8%
     - 96.3%
   * - Two banks
     - 2
     - 94.0%
     - 90.0%
     - 95.8%
     - 97.2%
     - 98.0%
   * - Two banks
     - 3
     - 93.4%
     - 91.5%
     - 95.3%
     - 96.2%
     - 97.4%
   * - One nomination, outcome at once
     - 1
     - 74.5%
     - 75.4%
     - 76.6%
     - 80.6%
     - 85.7%
   * - One nomination, outcome at once
     - 2
     - 76.6%
     - 76.3%
     - 79.0%
     - 79.8%
     - 83.7%
   * - One nomination, outcome at once
     - 3
     - 77.6%
     - 76.7%
     - 76.9%
     - 79.0%
     - 84.5%
   * - One nomination, P6 and P7
     - 1
     - 66.4%
     - 65.4%
     - 71.4%
     - 74.2%
     - 81.8%
   * - One nomination, P6 and P7
     - 2
     - 65.4%
     - 66.4%
     - 75.3%
     - 71.6%
     - 81.3%
   * - One nomination, P6 and P7
     - 3
     - 67.3%
     - 65.7%
     - 71.6%
     - 73.9%
     - 80.0%
   * - Two banks, P6 and P7
     - 1
     - 89.3%
     - 88.4%
     - 96.0%
     - 96.5%
     - 97.1%
   * - Two banks, P6 and P7
     - 2
     - 89.4%
     - 86.8%
     - 96.3%
     - 94.2%
     - 97.5%
   * - Two banks, P6 and P7
     - 3
     - 89.4%
     - 85.9%
     - 95.1%
     - 98.6%
     - 95.0%
   * - Two banks, arbiters (shipped)
     - 1
     - 88.4%
     - 83.6%
     - 90.3%
     - 91.8%
     - 98.1%
   * - Two banks, arbiters (shipped)
     - 2
     - 89.6%
     - 85.0%
     - 91.2%
     - 89.4%
     - 99.5%
   * - Two banks, arbiters (shipped)
     - 3
     - 87.0%
     - 87.0%
     - 90.7%
     - 92.0%
     - 96.9%

An earlier run of the model left the second bank's nomination record
uninitialised in the one-nomination form, and a stale slot number from it was
sometimes kept out of the candidates. It gave east 73.0% on seed 1. The figures
above are from the corrected model. Over 200,000 measured cycles
(``make alloc-model ALLOC_WINDOW=200000``) one nomination with the exclusion
clears 75% by about one point, two banks with the rules of P6 and P7 stay at
88% or more, and two banks with the shipped rules at 86.2% or more (east,
seed 3). The shipped rules cost about two points of the busiest outputs
against P6 and P7, because they give every waiting branch a bound.

The shipped rules, which the RTL follows, are:

* Bank 0 holds the even slots of every pool and bank 1 the odd ones. A flit
  is written into the lowest free slot of its VC in the bank with fewer
  occupied slots (bank 0 on a tie), or in the other bank if that one has no
  free slot of its VC.
* A candidate is an occupied slot that is routed, or routed in this cycle, and
  that has a pending branch whose VC has room by the registered counters. The
  candidates of a bank at one output form the groups of that output's stage:
  one per VC the branch takes at a torus output, and at the local output one
  for the spikes of both pools and one for management flits.
* Both stages choose with least-recently-used arbiters. The winner is the
  requester that asks and has no asking requester above it, and a move puts
  the winner below all others. After reset the requesters are in index order,
  the lowest on top.
* Each bank has an arbiter over its (output, group) pairs and takes the top
  pair with a candidate, in this order: passed pairs, then first pairs, then
  the rest, each part in the arbiter's order. A first pair of a bank is a
  pair of a spike group that holds a slot of the bank (below). When the top
  pair or the chosen pair is a first pair and a pair
  with a candidate is above it in the arbiter, every pair above it in the
  arbiter becomes passed, counting candidates at every output. A pair that
  is both passed and first counts as passed. A nomination clears the mark of
  its pair, even in a cycle that sets it. No pair is passed after reset, and
  a port disable leaves the marks as they are. When both banks take a pair at the same output, an
  arbiter of that output over the (bank, group) entries of both banks decides
  which bank keeps it, and the other bank takes its top pair (in the same
  order) among the outputs left. A bank nominates the slot of its pair with every candidate
  branch, leaving out the other bank's output. Both arbiters move at the
  nomination.
* The slot is the group's held slot if it has one, and otherwise the first
  candidate of the group from the group's slot pointer, which moves past it at
  the nomination.
* When the output of the chosen pair does not grant a nomination, the branch
  is still pending and the group holds no slot, the bank holds the slot for
  that group and sets the pointer just past it. A held slot is the only
  candidate of its group until its branch leaves or is removed. The
  nomination marks each output for which its slot is held (``held``).
* An output ignores a nomination of the slot it granted in the previous cycle.
  A requester is one bank of one input. Among the other nominations whose
  branch VC has room now (a credit, with the VC2 mark rule, or a queue entry
  at the local output), the output's group arbiter picks a group and the
  group's requester arbiter a requester, and both move on the grant. A flush
  token or release marker for the output takes it first.
* A requester whose ``held`` nomination is not granted, for want of room or
  because its group lost, is owed in that group. From the second cycle after
  that, while its branch has room, no requester below it in the group is
  granted. The flag clears when the requester is granted in the group, or its
  input or the output is disabled. A nomination kept out in this way, or one
  that meets a token or marker, makes nobody owed. An output therefore grants
  nothing in a cycle in which every requester that asks is kept out or a
  token or marker takes the output, and in every other cycle in which a
  requester asks it grants one.
* A bank has no candidate in a spike group of an output while the output
  reports that the other bank of its input is owed in the group and above it,
  unless the other bank's nomination at the output in that cycle names the
  group.
* The slot leaves on every output that granted it in that cycle, and it is
  freed with its last branch. Slots of one VC freed in one cycle return their
  credits one per cycle.

The model places the router at tile (1, 1) of a 4 by 4 torus, where no link is
a dateline, so a spike keeps its VC straight on and takes VC0 after a turn. A
torus peer picks between VC0 and VC1 as the testbench peer does, which favours
VC0 two to one while both have credits. Seeds 1 to 3 seed the model's own
random generator, not the testbench's.

Allocation and ordering
-----------------------

Spikes of one step have no order among themselves. The testbench compares
deliveries as a multiset per step. Management flits keep their order between
any source and destination. The guarantees that hold under contention are:

* Each input sends up to two slots per cycle, one from each slot memory bank,
  on disjoint outputs. A multicast slot leaves on every output that granted its
  nomination in that cycle, always on its own branch VC, and its other branches
  wait. A blocked branch never holds its siblings or the other slots of its
  input.
* Every output grants the requester (one bank of one input) that has gone
  longest without a grant in the chosen group, and the group that has gone
  longest among those with a requester, except that a requester owed after a
  miss of its held slot is served before those below it. A pending spike
  branch leaves within 1,301,468 of its cycles with room at a torus output
  and 1,359,601 at the local output (55,586 and 73,905 in the reduced build
  of the proofs), provided that no port is disabled and ``FLUSH.PARITY`` is not
  written while it waits. Room is taken as the input stage sees it, the count
  starts in the cycle in which the slot is routed, and it includes the cycles
  whose nomination meets a flush token or release marker at the output. A
  waiting spike branch meets at most three tokens at a torus output and one
  release marker at the local output. These bounds come from the argument
  under "Progress bound" in the architecture description and are loose.
* No bound is given for a VC2 branch, at any output. A VC2 flit holds back no
  token or release marker, so any number of them can meet its nominations. A
  reservation can also take the room of a straight flit without a send, and a
  served mark request the room of an entering flit. "Progress bound" in the
  architecture description gives the schedules in which a VC2 branch waits
  without limit.
* VC2 flits leave each input in arrival order.

Timestep flush
--------------

A core injects its spikes of step t with parity t mod 2 and then one flush
token of the same parity. The router tells the core with ``release_strobe``
when every spike of step t addressed to it has been ejected. Every spike of
step t for this tile is presented on ``ej_tdata`` before the release of step t,
and none after it.

Channels
~~~~~~~~

The input channels are the eight torus channels (port, VC0 or VC1) and the
local injection. The output channels are the eight torus channels and the
release. A channel is live when its port is enabled and it is not VC0 on a
dateline link. Only live channels take part in the rules below.

An output channel (o, v) depends on input channel (i, w) when a spike arriving
on (i, w) can legally leave on o with VC v by the branch rules above. Every
output channel depends on the local injection. The release depends on every
live input channel.

Rules
~~~~~

Each router holds a current parity P (0 after reset) and, per input channel and
parity, a token flag.

#. A token of parity p arriving on input channel c sets the flag of (c, p) when
   it is routed. Earlier flits of its input are routed before it, so they are
   already seen as waiting. A token whose flag is already set is counted
   (``TOKEN_REPEAT``) and has no effect.
#. A torus output channel sends a token of parity P when it has not sent one
   since P last changed, every channel it depends on has its flag of P set, no
   routed spike of parity P waits with a branch to it, and it has a credit. The
   token takes the output link in that cycle, ahead of any flit. VC0 goes
   before VC1 when both are ready on one port.
#. The release fires for parity P under the same conditions, with the
   ejection queue taking the place of the credit. It puts the release marker
   into the ejection queue.
#. When every live output channel and the release have sent P, the router
   clears all flags of P and all sent marks, and P flips (retire).

Only the current parity is ever emitted. An output channel therefore cannot
send the token of step t+1 before its own router has retired step t, and
together with the injection hold this keeps the network within two steps. When
a tile releases step t, every tile with a route to it has retired step t-1, so
no spike of step t-1 is left anywhere and the spikes in flight belong to steps
t and t+1 only. Spikes of step t+1 may pass pending tokens of step t, both in
slots and in the ejection queue.

A step with no spikes completes like any other: the cores inject only their
tokens.

The two-step bound needs every tile to have a legal route to every other tile
over the enabled ports. A full torus, and a torus with the ports of
size-1 dimensions disabled, meet this. Software must not enable ports so that
some tile cannot reach another (for example a 2x2 torus with one tile's ports
all disabled and its neighbours' facing ports enabled), because a step t+2
spike could then pass through a router whose downstream neighbour has not
released step t.

The core's hold ends with ``release_strobe``, one cycle after the release
marker has reached the head of the ejection queue, and the core's next flit
can be accepted from the cycle after the strobe. The injection parity follows
the core (it flips with each accepted token), not the router's current parity,
because the core may run one step ahead of the router between its release and
the router's retire.

Management
----------

APB
~~~

APB addresses are byte addresses. The register word address is
``paddr[13:2]``, the same 12-bit address carried by management flits.
``paddr[1:0]`` is ignored. ``pprot`` is ignored. ``pready`` is low while the
router is in reset. An access to a control register completes in its first
access cycle. An access to the table window waits (``pready`` low) until the
table has taken it, which is at least one extra cycle for a write and two for
a read. Byte strobes apply to every writable register: a byte whose strobe is
low keeps its value.

An access is answered with ``pslverr`` and has no effect when it reads or
writes an unmapped address, writes a read-only register, or breaks a lock in
the register table below. A write to the counter registers is not an error.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Word
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x46410181: [31:16] block ID 0x4641, [15:8] major version, [7] set in a
       pre-release, [6:0] minor version. This is version 1.1, a pre-release
   * - 0x001
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: open local injection. Reset 0
   * - 0x002
     - ``POSITION``
     - RW, lock A
     - [7:0] x, [15:8] y. Reset 0
   * - 0x003
     - ``SIZE``
     - RW, lock A
     - [7:0] width-1, [15:8] height-1. Reset 0
   * - 0x004
     - ``PORT_ENABLE``
     - RW
     - [0] east, [1] west, [2] north, [3] south. Reset 0
   * - 0x005
     - ``CREDITS``
     - RW, lock B
     - Initial credits, 4 bits each: [3:0] east, [7:4] west, [11:8] north,
       [15:12] south. Legal values 1 to 8. Reset 0x8888
   * - 0x006
     - ``FLUSH``
     - RW, lock C
     - [0] ``PARITY``: current flush parity. [1] ``HOLD`` (RO): the core is
       held for a release. [2] ``EMPTY`` (RO): every input slot is free.
       [3] ``INJ_PARITY`` (RO). [24:16] ``SENT`` (RO): output channels that
       sent the current parity (bit 2o+v for torus channel (o, v), bit 8 the
       release)
   * - 0x007
     - ``FLUSH_FLAGS``
     - RO
     - [8:0] flags of parity 0, [24:16] flags of parity 1 (bit 2i+w for input
       channel (i, w), bit 8 the local injection)
   * - 0x008
     - ``REMOTE_DEST``
     - RW
     - [7:0] x, [15:8] y. Reset 0
   * - 0x009
     - ``REMOTE_ADDR``
     - RW
     - [11:0] register word address at the destination. Reset 0
   * - 0x00A
     - ``REMOTE_WDATA``
     - RW
     - Write data. Reset 0
   * - 0x00B
     - ``REMOTE_CMD``
     - WO
     - [0] start write, [1] start read, [2] abort, [7:4] free (bit 4 + n for
       tag n). Reads as 0
   * - 0x00C
     - ``REMOTE_STATUS``
     - RO
     - [0] busy, [1] done, [2] error, [3] timeout, [7:4] held tags (bit 4 + n
       for tag n). Reset 0
   * - 0x00D
     - ``REMOTE_RDATA``
     - RO
     - Data of the last completed read. Reset 0
   * - 0x00E
     - ``REMOTE_TIMEOUT``
     - RW
     - [23:0] read timeout in cycles, 0 for none. Reset 0x010000
   * - 0x010
     - ``ERR_STATUS``
     - RW1C
     - One sticky bit per error class. Writing 1 clears a bit. Reset 0
   * - 0x020 + n
     - ``ERR_COUNT``\ n
     - RO, write clears
     - [15:0] saturating count of error class n. Any write clears it. Reset 0
   * - 0x400 to 0x7FF
     - ``TABLE``
     - RW
     - Route table window. Word w holds entries 4w to 4w+3, entry 4w+k in
       byte k, mask in bits 4:0 of the byte

Bits that the map does not name read as 0 and ignore writes, except that bit 7
of a table byte selects the entry in a remote write (see Route table writes).

The locks are:

* Lock A: writable only while every torus port is disabled.
* Lock B: a write may change the field of a disabled port only, and every field
  must stay within 1 to 8.
* Lock C: ``PARITY`` is writable only while every torus port is disabled and
  ``EMPTY`` is set. Writing it clears all token flags and sent marks, sets the
  injection parity to the same value and ends a hold of the core. The new
  parity is in effect from the second cycle after the write.

A write breaks lock A or C only when its strobes cover a locked byte (bytes 0
and 1 of ``POSITION`` and ``SIZE``, byte 0 of ``FLUSH``). A write whose strobes
cover no locked byte changes nothing and is not an error. Lock B is checked on
the value after the strobes are applied. ``ERR_STATUS`` honours the strobes,
and an error event in the same cycle as its clear keeps the bit set. A write to
an ``ERR_COUNT`` register clears it whatever the strobes. Error events reach
the counters and status bits within four cycles.

The route table is not reset. Software writes every entry it uses before the
first spike of that tree.

Route table writes
~~~~~~~~~~~~~~~~~~

An APB write to the table window writes the entries whose byte strobe is set. A
remote write carries no strobes, so it writes each entry whose byte has bit 7
set, and leaves the others unchanged. A remote writer can therefore change one
entry of a word without reading the word first. Every write is atomic per
entry: a spike sees an entry wholly before or wholly after the write. A spike
uses the entry as it is when the spike is routed. Because spikes wait for
routing behind the earlier flits of their input, a spike that arrives before a
write's completion may see the old or the new entry. One that arrives more than
three cycles after the completion sees the new entry.

Remote access
~~~~~~~~~~~~~

Software reaches another tile's registers with the remote access registers.
It writes ``REMOTE_DEST``, ``REMOTE_ADDR`` and, for a write, ``REMOTE_WDATA``,
then writes ``REMOTE_CMD``. One remote access is in flight per tile.

* A write command sends a posted write. ``busy`` is set until the flit has been
  handed to the local input, then ``done`` is set.
* A read command sends a read with a 2-bit tag from a rotating counter. The
  counter is 0 after reset. A read takes the first tag from the counter's
  value on that is not held, and the counter moves to the tag after it.
  ``busy`` stays set until the matching response arrives, then ``done`` is
  set, ``REMOTE_RDATA`` takes the data field of the response and ``error`` its
  error flag.
* A response matches when its tag and address equal those of the read in
  flight. Any other response is dropped and counted (``STRAY_RESPONSE``).
* A read that sees no response within ``REMOTE_TIMEOUT`` cycles ends with
  ``timeout`` and ``done`` set.
* A command with a destination outside this tile's ``SIZE`` is refused: no flit
  is sent, and ``done`` and ``error`` are set. A read that finds all four tags
  held is refused the same way. A refused read takes no tag and leaves the
  counter as it is.
* A start command while ``busy`` is set answers ``pslverr``. ``abort`` clears
  ``busy`` and leaves ``done``, ``error`` and ``timeout`` as they are. A flit
  that the injection stage has taken, in the cycle of the abort or before,
  still leaves. A read aborted before then sends nothing. An access that ends
  in the cycle of the abort (its write handed over, its read answered or timed
  out) ends as usual.
* ``abort`` together with a start in one write aborts first and then starts,
  without ``pslverr``. The new read treats the aborted read's tag as held,
  even where the abort holds no tag. Both start bits in one write answer
  ``pslverr`` and have no effect. ``REMOTE_CMD`` acts only when ``pstrb[0]``
  is set.
* The timeout counts from the cycle the read is handed to the local input and
  uses the current ``REMOTE_TIMEOUT``.
* Starting a command clears ``done``, ``error`` and ``timeout``.

A read that times out, or is aborted after the injection stage has taken its
flit, keeps its tag held (``REMOTE_STATUS[7:4]``). A held tag is never given
to a new read, so the late response of such a read cannot complete a later
one. When the late response arrives, it frees the tag, whatever its address.

A read whose request or response was dropped gets no late response, and its
tag stays held until software writes ``free``. A write of ``REMOTE_CMD`` with
bit 4 + n set frees tag n if it was held before the write. The other bits of
the write act as they would without it, and ``busy``, ``done``, ``error``,
``timeout`` and the read in flight are left alone. A response that arrives
after its tag was freed can complete a later read with the same tag and
address, with stale data, so software frees a held tag only in one of two
cases:

* Fence. A later read from the same tile to the same destination has
  completed, and ``POSITION`` and ``SIZE`` of every tile on the paths of both
  reads hold the values they held when the held read was sent. Requests and
  responses between two tiles keep their order on one path (below), so the
  held read's request and response have then been executed or dropped. If its
  response arrived, it has already freed the tag.
* Quiesce. Every torus port of every tile has been disabled for longer than
  the delay of its link, and after that every tile has completed a read of
  itself (``REMOTE_DEST`` set to its own ``POSITION``). A tile's management
  flits leave its local input, its responder queue and its injection stage in
  the order they entered, so that read completes only after every management
  flit the tile held has been delivered or dropped. Flits between the tiles
  were discarded or dropped at the disabled ports. Held tags are then freed at
  every tile before any port is enabled again. A tile whose four tags are all
  held cannot make its read, so its router is reset during the quiesce
  instead (Reset of one router), which removes its flits and clears its held
  tags.

For example, tile (1,1) reads word 0x0AB of (2,1), the response is dropped on
the way back and the read times out with tag 2 held. Once a later read from
(1,1) to (2,1) has returned, with no register on the way changed, software
writes 0x40 to ``REMOTE_CMD``. No fence exists for a destination that cannot be
reached, and a tile whose four tags are held in this way refuses every read
until a quiesce.

The responder of every tile queues up to 4 requests and executes them in the
order they arrive, on the same register block as APB. A remote write that APB
would answer with ``pslverr`` has no effect and is counted (``REMOTE_REJECT``).
A read sends a response with the data, or with data 0 and ``error`` set where
APB would answer ``pslverr``. APB and the responder take turns on the register
block, one access per cycle. When both are ready in the same cycle, APB goes
first and the responder's access follows in a later cycle, so both take effect
in that order.

Requests from one tile to one destination are executed in the order their
commands were started. They all take the same path, because a management flit
is routed by its destination alone, they leave every input in arrival order,
and the responder executes them in arrival order. The responses to S leave D
in the same order and take one path back. When a read from tile S to
tile D completes with its response (with or without ``error``), every write
that S started toward D before that read has therefore been executed, and the
read sees its effect. A read to the same register returns the last value that S wrote
there, unless APB or another tile wrote it in between. There is no order
between the requests of different tiles, or between the requests of one tile
to different destinations.

Responses are consumed in the cycle they reach the local output and need no
queue entry, so a full queue never holds a response back. A response still
shares the local output's management group with requests. A request above it
in the group's arbiter that asks with queue room is granted first, and a
request that is owed after a miss of its held slot keeps the response waiting
while the queue has room, even in cycles in which it does not ask. Requests
need a free entry in the queue, and a request that finds the queue full waits
in its input slot and holds VC2 there.
Software must keep at most 4 requests outstanding toward any one tile, counted
over all tiles that send to it. This rule keeps requests and responses on VC2
free of deadlock. If it is broken, two tiles that post writes to each other
faster than their queues drain can fill both rings with writes while each
responder holds a read whose response cannot enter, and VC2 stops.

A posted write gives its sender no sign of when it has been executed, so we
use a later read to the same tile as a fence. Software counts requests as
follows:

* A read is outstanding from its start command until it completes.
* A write is outstanding from its start command until a later read from the
  same tile to the same destination completes.
* A read that ends with its tag held stays outstanding until its late
  response frees the tag (its bit in ``REMOTE_STATUS`` clears) or a later read
  from the same tile to the same destination completes. Freeing the tag with
  ``free`` does not end the count by itself.
* A refused command, and a read aborted before its flit was taken, send no
  flit and are not counted.
* A quiesce ends every count, because no request is left in the torus.

With several requesting tiles (masters), software gives every master a fixed
budget of outstanding requests toward every tile, and the budgets toward one
tile add up to at most 4. Every master then keeps its own count within its own
budget without talking to the others. The fencing read counts as well, so a
master needs a budget of at least 2 toward a tile that it writes to. Budget can
be handed from one master to another by software, as long as the master that
gives it up no longer counts it.

For example, masters A, B and C share tile (0,0) with budgets 2, 1 and 1. A
posts a table write and then reads the same word, which completes the write's
count and returns A's full budget. B and C read registers of (0,0) one at a
time in the meantime. If A needs two writes before its read, B first stops
sending to (0,0) and hands its budget to A.

Errors
------

Every error is counted and never hangs the router. Each class has a sticky bit
in ``ERR_STATUS`` and a 16-bit saturating counter. Several events in one cycle
count separately.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - n
     - Class
     - Event and action
   * - 0
     - ``TURN``
     - A spike branch is removed for a U-turn, a Y-to-X turn or a second
       dateline crossing on VC1, or a management flit whose next hop is a
       U-turn or a Y-to-X turn is dropped
   * - 1
     - ``DISABLED_BRANCH``
     - A spike branch toward a disabled port is removed at the route stage, or
       any waiting branch toward a port is removed when that port is
       disabled. Removals beyond 31 in one cycle are counted in the following
       cycles
   * - 2
     - ``NO_BRANCH``
     - A spike with no branch left is dropped
   * - 3
     - ``BAD_VC``
     - A flit with VC 3 is dropped (no credit returned)
   * - 4
     - ``BAD_TYPE``
     - A flit of the wrong type for its VC, or a management type from the
       core, is dropped
   * - 5
     - ``DEAD_CHANNEL``
     - A flit on a disabled port (no credit returned) or on VC0 of a dateline
       input is dropped
   * - 6
     - ``UNDELIVERABLE``
     - A management flit to a destination outside the torus or through a
       disabled port is dropped. A management flit that waits in an input when
       the port of its next hop is disabled is counted under
       ``DISABLED_BRANCH`` if it was routed before the disable and here if it
       is routed while the port is disabled, never under both
   * - 7
     - ``CREDIT_OVERFLOW``
     - A credit that would exceed the initial credits is ignored
   * - 8
     - ``TOKEN_REPEAT``
     - A token whose flag is already set has no effect
   * - 9
     - ``SLOT_OVERFLOW``
     - A flit that finds no free slot of its VC is dropped (no credit returned)
   * - 10
     - ``STRAY_RESPONSE``
     - A management response that matches no read in flight is dropped
   * - 11
     - ``INJ_PARITY``
     - A spike or token from the core with the wrong parity is dropped
   * - 12
     - ``REMOTE_REJECT``
     - A remote write that APB would refuse has no effect

A flit at a disabled port is counted as ``DEAD_CHANNEL`` alone, whatever its VC
or type, and so is a flit that takes a VC0 slot of a dateline input, whatever
its type. A flit on VC0 of a dateline input that finds no free slot is counted
as ``SLOT_OVERFLOW``.

Reset and configuration
-----------------------

From the first clock edge at which ``rst_n`` is low, every valid, ready,
credit, bubble, mark and strobe output is low, no input is sampled, and flits
that arrive are lost. The data outputs (``*_out_flit``, ``ej_tdata``,
``prdata``) carry no meaning while their valid or ready signal is low. After
reset every port is disabled, every credit counter is zero, the current and
injection parities are 0, ``CTRL.ENABLE`` is clear and the route table keeps
whatever it held. APB can be used in the first cycle after reset. A flit
arriving in that cycle finds its port disabled and is dropped and counted. An
injection in that cycle is not accepted (``inj_tready`` is low until
``CTRL.ENABLE`` is set).

The bring-up order is: write ``POSITION``, ``SIZE``, ``CREDITS`` and the table
entries, enable the ports on both sides of every link, then set
``CTRL.ENABLE``. In a dimension of size 1 both ports of that dimension must
stay disabled.

Disabling a port makes it safe to enable again against a fresh neighbour.
Branches waiting for that output are removed and counted
(``DISABLED_BRANCH``), flits held in its input are discarded without returning
credits, arriving flits are dropped and counted (``DEAD_CHANNEL``), and credit
pulses are ignored. Enabling a port loads its credits and, on a dateline
output, gives it the ring's critical bubble.

Apart from the two procedures below, coordinates, torus size, port enables
and credits change only between steps, while no flit is in flight on the
affected ports. Table entries can be written at any time.

Reset of one router
~~~~~~~~~~~~~~~~~~~

A router reset while its neighbours run loses every flit it holds. Its
neighbours see its link outputs and credit returns go low. To bring it back:

#. Every core stops after one common release of step t. Software waits until
   no remote access is ``busy`` and the router to be reset holds no tag. It
   frees held tags of that router with a fence (Remote access), or resets the
   router within a quiesce instead. The reset clears the held tags, so a late
   response that reached the router after it could otherwise complete a new
   read with stale data.
#. Every router of the reset router's row and column disables its ports in
   those rings. This clears every critical bubble of those rings.
#. The router is reset and programmed again, and its ``FLUSH.PARITY`` is set
   to the parity of step t+1.
#. The ports are enabled again on both sides of every link. The dateline
   outputs give each ring exactly one critical bubble again.
#. The cores resume with step t+1.

A reset in mid-traffic looks like this to the neighbours. The link outputs
are registers, so a flit that the router drives in the cycle in which
``rst_n`` falls still reaches the neighbour, and the outputs are low from the
next cycle. Every flit that the router has taken into a slot is lost without a
count, including the spikes in its ejection queue, and so is every flit that
arrives while ``rst_n`` is low. From the first cycle after the reset its ports
are disabled, so an arriving flit is dropped and counted there
(``DEAD_CHANNEL``) and a credit pulse is ignored.

A neighbour goes on sending while its output toward the router has credits.
The credits of the lost flits never return, so that output stops, and spikes
with a branch to it wait in their slots while their other branches leave as
usual. The flush tokens of that output wait as well, so no tile that depends
on it can release the step in which the reset happened.

That step, step t, ends as follows. The cores stop after their token of step
t, and the routers of the rings disable their ports as in step 2. Each router
counts every branch that waits for a port it disables (``DISABLED_BRANCH``),
also when the branch belongs to a flit held in the input of another port
disabled by the same write. A flit held in the input of a disabled port is
discarded with all its branches, and its branches toward ports that stay
enabled are not counted. The channels of the disabled ports are no longer
live, so every tile except the reset one then releases step t with every spike
of step t that these rules do not remove. That release is the common release
of the first step of the procedure above, and the reset router rejoins at
step t+1.

Correction of tile registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Registers that break the rule of Management flits are corrected while the
rings of the affected tiles are down, in the same way as the reset of one
router. Management flits may then be circling or waiting behind circling
flits, so VC2 cannot be drained first. Disabling a ring at every router removes
them, and it also clears every mark of the ring, so that each ring gets
exactly one mark back when it is enabled. A mark may have moved away from the
dateline output by then, so disabling the ports of the corrected tile alone
could leave a ring without any mark. The procedure is:

#. Every core stops after one common release of step t. Software waits until
   no tile's remote access is ``busy``, and writes ``abort`` at a tile where it
   stays ``busy`` (a read with a ``REMOTE_TIMEOUT`` of 0, or a command whose
   flit cannot enter a full ring).
#. Every router of the row and column rings of every tile to be corrected
   disables its ports in those rings. Flits held in the inputs of those ports
   are discarded, flits arriving at them are dropped (``DEAD_CHANNEL``), and
   flits in other inputs that wait for those outputs are removed
   (``DISABLED_BRANCH``, or ``UNDELIVERABLE`` for a management flit routed
   after the disable). The ports stay disabled longer than the delay of their
   links.
#. Software writes the corrected ``POSITION`` and ``SIZE``. Every torus port of
   a tile being corrected is disabled, so lock A allows the writes.
#. The ports are enabled again on both sides of every link. The dateline
   outputs give each ring exactly one critical bubble again.
#. The cores resume with step t+1.

A ring in which every tile meets the rule never circles a flit, so every ring
that can hold a circling flit contains a tile that is corrected. Remote reads
that were dropped or removed end with ``timeout`` or were aborted in step 1,
and software repeats the writes that it cannot confirm with a fencing read.

The procedure frees no tag. Reads whose flits were removed keep their tags
held, and so do reads whose late responses are still on their way, a read of a
tile by itself included, because its flits use no torus port and are never
removed. Software frees these tags afterwards as described in Remote access. A
fence serves for a read whose paths contain no corrected tile. For a read whose
path passes a corrected tile only a quiesce serves, so software that needs
those tags back disables every torus port in step 2, not only those of the
rings, and makes the reads of the quiesce and the frees between steps 3 and 4.

Conflicts
---------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A flush token and a granted flit for one output in one cycle
     - The token leaves, the flit waits
   * - Tokens ready on VC0 and VC1 of one output
     - VC0 leaves first
   * - The release marker and a spike for the local output in one cycle
     - The marker enters the queue, the spike waits
   * - Several slots of one VC freed in one cycle (route-stage drop or token,
       a departure from each bank, or the disable of an output that was the
       last branch of several slots)
     - Every credit is returned, one per cycle
   * - A credit pulse and a send on one VC in one cycle
     - Both take effect
   * - Two inputs requesting one output
     - One is granted, the one least recently granted in the group
   * - A multicast slot and other slots of its input
     - Up to two slots per input per cycle, one per bank, on disjoint outputs.
       The others wait
   * - A table write and the lookup of the same entry
     - The lookup sees the old or the new entry whole
   * - APB and a remote request on the register block in one cycle
     - APB first, then the remote request
   * - A management flit and a core beat for the local input in one cycle
     - The management flit is written, ``inj_tready`` is low

Build options
-------------

The router is one design with three build options, which are parameters of
``fa_router``. The shipped build uses the values below, and everything else in
this document describes that build. Other values give a smaller router of the
same design. ``make formal`` runs its proofs on a build with the east, west and
local ports, 2 slots per VC and a 4-word table, and all five of its proofs
close (see "Formal proofs" in the design review).

.. list-table::
   :header-rows: 1
   :widths: 18 14 68

   * - Parameter
     - Shipped
     - Meaning
   * - ``PortsPresent``
     - ``4'b1111``
     - Torus ports that exist (bit 0 east, bit 1 west, bit 2 north, bit 3
       south). The ``PORT_ENABLE`` bit of an absent port reads as 0 and
       ignores writes, so the port stays disabled and its logic is removed in
       synthesis. Its pins remain and its outputs stay low. Its inputs are
       ignored, except that a flit on its input link is dropped and counted
       as at any disabled port (``DEAD_CHANNEL``).
   * - ``SlotsPerVc``
     - 8
     - Slots per VC in every input (2, 4 or 8). The neighbours' ``CREDITS``
       toward this router must not exceed it.
   * - ``TableDepth``
     - 2048
     - Words of the RAM behind each route table copy, of which the table
       uses 1,024. At 2,048 a copy is one ``fakeram7_2048x39`` macro, at any
       other depth a register array. A depth below 1,024 keeps only the low
       bits of the word index, so trees whose word numbers differ only above
       those bits share an entry.
