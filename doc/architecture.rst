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

The router is built from slices that follow its pipeline. An input slice
holds everything one input does up to the read of its slot memory, and an
output slice everything one output does from its allocation stage to its link
register.

::

      links in x4      local port (core beats, management flits)
          |                 |
          v                 v
   +--------------------------------------------------+
   | input slice x5                                   |--> credits upstream
   |   input port: 3 pools of 8 slots, 2 slot memory  |
   |   banks, header sideband, arrival order          |
   |   route unit with its table copy                 |
   |   input stage of the allocator: 2 nominations    |
   +--------------------------------------------------+
        | nominations, slot memory read data   ^ grants
        v                                      |
   +--------------------------+   +--------------------------+
   | output slice x4          |   | local slice              |
   |   output stage, column   |   |   output stage, column   |
   |   output port            |   |   local port: ejection,  |
   +--------------------------+   |   release, injection     |
        |          ^              +--------------------------+
    links out      | tokens            |        |        |
               +------------+    ej_*, release_* |  management
               | flush unit |--------------------+  unit (APB)
               +------------+                       table commands

Units
-----

====================  =========  ===============================================
Unit                  Instances  Job
====================  =========  ===============================================
``fa_input_slice``    5          Input port, route unit and input stage of one
                                 input
``fa_input_port``     5          Slots of one input in two slot memory banks,
                                 header sideband, arrival order, pending
                                 branches, credit return
``fa_slot_mem``       10         One bank of slot memory in a
                                 ``fakeregfile_64x64`` macro
``fa_route_unit``     5          Flit checks, branch rules, table lookup,
                                 management next hop, token absorption
``fa_route_table``    5          One table copy in a ``fakeram7_2048x39`` macro
                                 (through ``fa_sram_sp``)
``fa_alloc_in``       5          Input stage of the allocator: one nomination
                                 per bank and cycle, departures
``fa_output_slice``   4          Output stage and output port of one torus
                                 output
``fa_alloc_out``      4          Output stage of a torus output: grant and
                                 crossbar column
``fa_output_port``    4          Credit counters, VC2 bubble mark and its
                                 handoff, token insertion, link register
``fa_local_slice``    1          Local output stage and local port
``fa_alloc_local``    1          Output stage of the local output: grant and
                                 crossbar column toward the ejection queue and
                                 the management unit
``fa_local_port``     1          Injection checks, parity and hold, management
                                 slot write, ejection queue, release strobe
``fa_flush_unit``     1          Token flags, token emission, release, parity
                                 flip
``fa_mgmt``           1          APB, registers, remote requester, responder,
                                 error counters
====================  =========  ===============================================

The management unit contains ``fa_mgmt_regs``, ``fa_mgmt_remote``,
``fa_mgmt_responder`` and ``fa_mgmt_errors``. All units except the slices and
the RAM wrappers have a bound assertion module (``fa_input_port_chk`` and its
siblings), and all of these except the route table also have a bound module
with the cover points of the test plan (``fa_input_port_cov`` and its
siblings).

The hop
-------

A flit spends three cycles in the router, from the cycle it is valid at an
input to the cycle it is valid at an output. The allocation is split over
cycles 1 and 2. Its input stage ends at the slot memory's read address, and
its output stage starts from the nomination registers and the slot memory's
read data.

=====  ===================================================================
Cycle  Work
=====  ===================================================================
0      The input writes the flit into a free slot of its VC at the clock
       edge, in the slot memory bank it chooses, and its header into the
       slot's sideband. If no older flit waits for routing, the flit
       bypasses the arrival-order queue, and the route unit takes it,
       starts the macro read and registers everything that does not need
       the entry.
1      The route unit selects the entry from the macro word and masks it
       with the legal outputs. The result is written into the slot state at
       the edge and is also merged into the input stage's view, so the
       input stage can nominate the slot in this cycle. Each bank nominates
       at most one slot, and the nominated slots' words are read from the
       slot memories at the edge.
2      Each output stage grants one of the nominations that name its
       output, the crossbar column moves the granted flit from its slot
       memory's read port, and the output ports load their link registers
       (the local output pushes into the ejection queue or the management
       unit). Granted branches clear, and a slot with no branch left is
       freed.
3      The flit is valid on ``*_out_flit`` or ``ej_tdata``, and the freed
       slot's credit pulse is on ``*_in_credit``.
=====  ===================================================================

No path runs from a grant back to a nomination in the same cycle. A
nomination's outcome reaches its input stage at the end of cycle 2, which is
the end of the next nomination's cycle 1, so an input stage may nominate a slot
again before it knows whether the slot's last nomination was granted. Each
output stage therefore remembers the slot it granted in the previous cycle and
ignores a nomination of that slot.

As an example, take tile (1, 1) of a 4 by 4 torus, where tree 0x2A7 has the
entry 0x15 (east, north and local) in byte 3 of table word 0x4A9. A spike of
that tree arrives on the west link on VC0 in cycle 0. It takes slot 0 of the
VC0 pool, which is in bank 0, and the route unit reads macro word 0xA9 at
once. In the same cycle the unit works out the rules for a flit from west on
VC0. East (straight on) and north (an X to Y turn) are legal on VC0, since
neither is a dateline link at (1, 1). Local is legal, and west would be a
U-turn. In cycle 1 field 3 of the word is ANDed with that set, and slot 0 gets
east, north and local as pending branches. Bank 0 of the west input nominates
slot 0 with all three branches, because each has room, and reads word 0 of its
slot memory. In cycle 2 east, north and local each see the west nomination
alone and grant it, and the three columns take the flit from the bank 0 read
port. The east and north VC0 counters drop by one and slot 0 is freed. In cycle
3 the spike is on ``east_out_flit``, ``north_out_flit`` and ``ej_tdata``, and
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

The flits are kept in two slot memory banks per input. Bank 0 holds the even
slots and bank 1 the odd slots of every pool, each bank in one
``fakeregfile_64x64`` macro (one write port and one synchronous read port) at
word ``slot / 2``. Only 12 of the 64 words are used, because the platform has
no smaller 64-bit macro. An arriving flit takes the lowest free slot of its VC
in the bank with fewer occupied slots, bank 0 on a tie, or in the other bank
when that one has no free slot of the VC. The free vector is registered, so a
slot being written is free and is never the slot being read, and the read port
serves departures alone.

Everything else about a slot stays in flops. Occupancy, the pending branches
and their VCs are as before, and a header sideband holds the top 19 bits of the
flit (type, parity and tree ID of a spike, or type and destination of a
management flit), written with the flit. The route unit takes a queued flit's
header from the sideband (P1), because a table write can hold the lookup past
the arrival cycle. The flush unit sees each waiting spike's parity there, and
the output stages tell a management request from a response by it.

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
cycle. Several slots of one VC can be freed in one cycle (a departure from each
bank and a route-stage drop, or every slot whose last branch goes to an output
being disabled), while the link carries one pulse per VC and cycle. A return
counter per VC, wide enough for the whole pool, keeps the surplus and drains it
(R2, P9). Disabling
a port clears its slots, its queue, its nominations and its return counters
without sending credits, and a departure in the cycle of the disable never
reaches the return counter (P3).

Routing and the route table
---------------------------

The route unit takes the flit its input offers when its table copy is free and
answers in the next cycle. In the take cycle it works out the type and pool
checks, the dead VC0 of a dateline input, the branch rules of "Routing" for all
five outputs with each branch's output VC, and the next hop of a management
flit (X first, the shorter way round, ties to east or north). These are
registered, and the cycle after the take only ANDs the entry with the legal
outputs and counts the removed branches.

The management next hop is decoded to one bit per output and ANDed with the
hops its input allows and with the port enables. The allowed hops are a
constant of the input (straight on, from x into y and local, or all five from
the local input), so the turn check is a constant mask folded into the enable
check of the take cycle. The checks follow the order of the specification.
A destination outside the torus is an undeliverable drop and never a turn
drop, although the next-hop function still gives it a port. At x = 7 of a row
of 8, for example, a destination x = 9 gives dx = 2 and a hop east, which
would be a U-turn on the east input. The turn drop is therefore qualified by
the destination being inside the torus. A hop outside the mask is then a turn
drop whether its port is enabled or not, and only a hop inside the mask toward
a disabled port is an undeliverable drop. Every dropped flit raises exactly
one of the two flags. The take cycle registers the single branch, or the free
with its drop flag. In the cycle after the take the registered turn drop is one
more input to the ``TURN`` count of removed spike branches, which is zero in
that cycle because a management flit makes no lookup. The route result itself
gains no logic after the macro's read data.

Such hops arise only when tiles disagree on ``SIZE`` or ``POSITION``, but they
must not reach the allocator. An output stage never grants its own input, so a
U-turn would stay at the head of its input's VC2 for ever. A turn from y into x
would be granted as an entering flit, but it breaks the X-then-Y order that
keeps VC2 free of deadlock between rings, since each ring's bubble covers only
that ring.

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

A routed slot has a pending-branch mask. A branch has room when its own output
VC has room: a credit of that VC at a torus output (and the VC2 rule below), a
free ejection queue entry for a spike to the local output, and a free
responder queue entry for a management request to the local output. A
management response needs no room, because the management unit consumes it on
arrival, although it can still wait behind a request there ("Progress
bound"). Allocation is separable, input first, and pipelined over two cycles.

We sort the branches of an input by the resource they use. The branches of an
input's slots to output o that need room of the same kind there form a group
(o, v). At a torus output v is the VC the branch takes there. At the local
output there are two groups, spikes of both pools (they share the ejection
queue, and we call the group VC0) and management flits (VC2). All branches of
a group have room in the same cycles, because room depends only on the
output, the group and the input. On VC2 only the head of the pool is shown, so
a VC2 group has one slot at most.

Both stages choose with the same arbiter, a least-recently-used matrix. It
keeps one bit for each pair of requesters that says which of the two is
above. The winner is the requester that asks and has no asking requester above
it, and when the arbiter is moved the winner goes below all others. A
requester that asks and loses is therefore beaten only by one above it, which
then drops below it, and the requesters above it become fewer until it wins.
This holds however rarely it asks. A round-robin pointer that moves past the
winner does not give it, because it can pass over a requester in every cycle
in which that one does not ask.

Input stage
~~~~~~~~~~~

The input stage of each input works in cycle 1 (``fa_alloc_in``, in the input
slice). Its candidates are the routed slots with a pending branch that has
room, including the slot routed in this cycle, except in a group that holds
another slot or that is left out for the other bank (both described below).
Room here is read from the ports' registers and queue counts, so it may be one
grant out of date.

Each bank keeps one arbiter over its (output, group) pairs. The input stage
uses the groups of the output stages, so a torus output has three pairs and the
local output two (spikes of both pools, and VC2), 14 in the shipped build and 8
in the reduced one. The bank takes the top pair among
those it has a candidate for, then a slot of that group, and nominates the
slot with every branch that has room. The pair arbiter moves at the
nomination. A pair that is passed over therefore has the chosen pair below it
until it is nominated itself, whichever output the chosen pair belongs to and
however rarely our group has room. The one exception is a first pair, which
can go ahead of pairs above it a bounded number of times (see first pairs
below).

The two nominations of an input must name disjoint outputs. When both banks
take a pair at the same output, a second arbiter of that output settles it.
It orders the (bank, group) entries of both banks at the output, six in all
and four in use at the local output, and the bank whose entry is above keeps
the output. The other bank takes its
top pair among the outputs that the first bank's nomination leaves, and at
each nomination the entry of the nominated pair moves below the others in its
output's arbiter. When the two top pairs are at different outputs, bank 0
leaves the output of bank 1's pair out of its branches and bank 1 leaves out
the branches of bank 0, so a bank with a candidate in its pair is kept off it
only by a clash on that pair's output.

We first had a bank order register that swapped whenever the first bank took
an output the second bank wanted. It does not bound the wait. A bank whose
group has room only every other cycle is kept off in the cycle with room,
goes first in the next one, takes an output the other bank wants because its
own group has no room, and so hands the first place back before its group has
room again. The entries of the output arbiter move only when their own pair
is nominated, so a cycle without room cannot undo a clash that we lost.

The slot comes from a pointer per bank and group that moves past the
nominated slot at the nomination, so the bank's next nomination of the pair
asks for another slot while the outcome of this one is still unknown. Both
nominations are registered, and their slots address the two slot memories.

The input stage learns a nomination's outcome at the end of cycle 2. When the
output of the chosen pair did not grant it, the branch is still pending and
the group holds no slot yet, the bank holds the slot for the group. While a
slot is held it is the bank's only candidate in its group, so every
nomination of the pair asks for it. The hold ends when the branch leaves or is
removed, and the group's pointer then goes on from just past the held slot.
A miss in a group that already holds a slot starts nothing. This is the case
of the slot nominated one cycle after the held one, whose outcome arrives a
cycle later, and that slot is the next one the pointer reaches after the hold.
A branch granted by the previous nomination of the slot is no longer pending
when the outcome arrives, so a repeated nomination that its output ignores
never starts a hold. Each nomination carries, per output, whether the slot is
held for its group there (``held``). The output stage decides from that field
alone, and so does the model.

A bank leaves out a spike group of an output in which the output stage would
keep its nomination out for the other bank of the same input. Each output
stage tells every input, per bank and spike group, whether the input's other
bank is owed in that group and above this bank in the group's requester
arbiter (``keep``, decoded from the output stage's registers alone). While
that is so and the other bank's nomination now at the output does not name
the group, the bank has no candidate in that group at that output, and a
multicast slot that it nominates for another pair carries no branch there.
Its hold, if it has one, stays. In a spike group both banks of an input have
room in the same cycles. An owed flag that is not yet armed is armed in the
next cycle unless its requester is granted in the group or its input or the
output is disabled, and only a grant in the group changes the order of the
two banks there. A grant of the other bank needs its nomination to name the
group. So a nomination that the rule leaves out would have been kept out on
arrival if the branch still had room then, and would have missed for want of
room otherwise. In that second case a held nomination would have made our
bank owed, which the rule avoids. That costs nothing, because every requester
below our bank is also below the armed sibling. VC2 groups are never left
out: the two banks of an input never both have a VC2 candidate, and at the
local output a response needs no room where a request does.

A bank takes its held pairs first. A spike pair whose group holds a slot of
the bank is a first pair, and the bank orders its pairs as follows: passed
pairs, then first pairs, then the rest, each part in the pair arbiter's
order. The bank takes its top pair in this order, and also the pair it falls
back on after losing a clash. The clash itself is still settled by the
output's entry arbiter, and the pair arbiter still moves at the nomination
only. A held pair has a candidate only when its held slot has room, and two
cases need it to go first. The other bank relies on an owed bank to nominate
its group, and an owed bank always holds a slot there (fact 5 of "Progress
bound"). Without first pairs the owed bank could take a pair at another
output in the cycle in which the group's room came back, and the group would
get no nomination from either bank. The other case is a bank with an unheld
spike for east and its held slot for north, while the other bank has only its
held slot for east. When both outputs have room again, a clash at east won by
the first bank would leave north without a nomination, and with first pairs
the two banks take north and east. Clashes that first pairs do not settle
still cost a cycle: when the bank that wins a clash has no held slot at
another output, or two held slots in the arbiter's order, the other bank can
be left with nothing while the winner's other output gets no nomination. A
bank also nominates one slot per cycle. When both outputs' room comes back in
one cycle while a bank is owed at one of them and holds another slot, the only
one with a branch to the other, and its sibling is kept out at the first, one
of the two outputs waits a cycle. A held slot granted in a cycle is still a
candidate in that cycle, because its branch is still pending and the
registered counter still shows the credit, so its pair goes first again, also
ahead of an unheld pair of another VC at the same output, and the output
ignores the repeated nomination. An unheld pair that is above it in the
arbiter is marked passed and goes first in the next cycle.

A first pair goes ahead of pairs that are above it in the arbiter, and that
must not happen to a pair again and again. When the bank's top pair or its
chosen pair is a first pair and some pair with a candidate is above it in the
arbiter, every pair above it in the arbiter is marked passed (``passed_q``).
A passed pair goes ahead of the first pairs until its own nomination clears
the mark, and a nomination clears the mark of its pair even in a cycle that
sets it. A pair that is both passed and first counts as passed. Candidates at
every output count for the mark, also those at an output that the other bank
takes in that cycle. No pair is passed after reset, and a port disable leaves
the marks as they are, like the arbiters. The passed pairs are always a top
part of the arbiter's order, because a pass marks a whole top part and a
nomination moves its pair to the bottom and clears its mark. A pair with a candidate is
therefore passed over by a first pair at most once between two of its
nominations, apart from the cycles in which a pair above it loses a clash.
A bank can still fail to nominate a first pair when a passed pair with a
candidate goes ahead of it, when another first pair of the bank is above it,
or when it loses a clash at its output to the other bank. Each of these costs
the group one cycle while the bank's other nominations go on.

Two outcomes that the input stage cannot know when it chooses can still keep
a bank out for its sibling in the next cycle, each costing that group at most
one cycle. The sibling's nomination at the output may name the group and not
be granted (a token or marker takes the output, the group loses, or a
requester above the sibling wins), so the group stayed open and the sibling
is still owed. Our bank's own nomination may be granted in the group, which
puts an owed sibling above it. ``a_sibling_foreseen`` of ``fa_alloc_grant_chk``
asserts that a bank is kept out by its sibling only after one of these.

Without this rule the arbiter of a clash could give an output to the bank that
its owed sibling keeps out, and when no requester above the sibling asked,
the output granted nothing in that cycle. On a link with one credit that cost
a cycle in every credit loop (design review P16). The local input of (1, 1)
sends spikes of a tree to east only, east has one VC0 credit, and the
neighbour returns it three cycles after each flit. In the cycle of a grant
the input stage still sees the old count, so the other bank nominates on it,
misses and holds its slot. Its held nomination misses again in the cycle
after the next grant, which makes it owed, and the entry order then gave east
at each returned credit to the bank that the owed one keeps out. With the
rule that bank offers nothing at east while its sibling is owed above it, so
the owed bank nominates alone, is granted two cycles after the pulse, and its
flit is on the link in the third. In the cycle of that grant its nomination
names east VC0, so the other bank may nominate on the old count, misses and
holds, and at the next grant it becomes owed in turn. The banks take turns in
this way, and every waiting flit is on the link three cycles after the pulse
that frees its credit. This case meets the condition under which "Torus
links" of the interface specification gives cycle k+3. The rule removes the
kept branch from every nomination of the bank, not only from a clash. Where
multicast slots cross between two outputs with one credit each, the owed
bank takes its held pair first, so the cycle in which its group's room comes
back is not lost to the other output, but the clashes and the states of the
paragraph on first pairs above can still delay a waiting flit.

Output stage
~~~~~~~~~~~~

The output stage of each output works in cycle 2 (``fa_alloc_out`` in the
output slice, ``fa_alloc_local`` in the local slice). A requester is one bank
of one input, ten in all, which matches the ten sources of the output's
column. A requester asks when its nomination names the output, is live and its
branch has room now: the nomination register is valid, the input and the
output are enabled, and the branch VC has a credit by the counter as it is in
this cycle (with the VC2 mark rule and the reserved credit of "Critical
bubble on VC2"), or the queue has an entry. A nomination of the slot granted
in the previous cycle does not ask.

The output keeps an arbiter over its groups and one over the ten requesters
for each group. A group takes part when a requester of it may be granted, the
group's arbiter picks one of those, and both arbiters move on the grant only. A
flush token or release marker ready for the output takes it first, and the
output grants nothing in that cycle.

A requester can become owed in a group. That happens when its nomination
carries ``held`` for the output and is not granted for a reason other than a
requester above it: the branch has no room now, or its group loses to another
group. From the second cycle after that, which is the first in which the held
slot can ask again, an owed requester whose branch has room keeps the group
from every requester below it, even in cycles in which it does not ask. The
flag clears when the requester is granted in the group or its input or the
output is disabled. A nomination that an owed requester above keeps out, or
one that arrives in a cycle taken by a token or marker, makes nobody owed and
moves no arbiter. Without the owed flag, a held slot whose bank is busy with
other outputs can ask only in the cycle after another input took the credit,
and that can repeat for ever, and grants to other inputs can keep moving its
group below the others.

The output stage also tells every input, per bank and spike group, whether
the input's other bank is owed in the group and above the bank in the group's
requester arbiter (``keep``). It is decoded from the owed flags and the
arbiter's registers only, and the input stage uses it to leave that group out
("Input stage").

On VC2 an entering flit also has room on the credit that a mark handoff
reserves for the entering flits (design review P14). The owed rule relies on
that credit, as "Progress bound" explains.

The granted flit comes from the bank's read port through the output's column.
A slot leaves on every output that granted it in the same cycle, on its branch
VC, and the granted branches clear at the edge. A blocked branch never holds
its siblings or the other slots of its input.

Progress bound
~~~~~~~~~~~~~~

We count the cycles in which a pending branch has room as its input stage sees
it, from the cycle its slot is routed until the branch leaves or is removed,
and for VC2 from the cycle its flit becomes the head of its pool. We assume
that no port is disabled and ``FLUSH.PARITY`` is not written while the branch
waits. In a token cycle the output stage grants nothing, sets and clears no
owed flag and moves no arbiter, although a requester that is already owed
still becomes armed. The token therefore only wastes the nominations that
arrive with it. The facts below leave out the cycles whose nomination would
meet a flush token or release marker at the output in the next cycle, and we
add the cost of those afterwards, so the last column of the table counts
every cycle with room. In a spike group every requester has room in the same
cycles. The bound follows from five facts.

* A bank with a candidate in a pair nominates that pair within M of the
  cycles in which it has one. In each such cycle the bank either nominates
  its top pair or loses a clash on that pair's output. A nominated pair that
  was above ours in the arbiter drops below it, and no pair ever rises above
  ours. A lost clash drops the other bank's entry below the entry of our top
  pair in that output's arbiter, and it cannot rise again before our top pair
  is nominated. Our top pair is ours or one of the pairs above it, except in
  the one cycle in which a first pair below ours passes over it. From then on
  ours is passed, and only passed pairs above it go ahead of it. A first pair
  that the bank falls back on after its top pair lost a clash can pass over
  ours as well, but that cycle is already counted by the clash. Each of our
  pair and the pairs above it can lose one clash to each entry of the other
  bank at its output. With V\ :sub:`o` groups at output o, M is one more than the sum
  over the outputs of V\ :sub:`o` (V\ :sub:`o` + 1).
* A held slot is granted by its K-th nomination that is not kept out by an
  owed requester above it, K = (R + 1) (V + 1) for R requesters. A requester
  above it can spoil two of them, one by winning and one by taking the room,
  and it then drops below, so that happens at most R - 1 times. The first
  other failure makes the requester owed, and from then on the group is
  granted only to it or to requesters above it. The group can then lose to
  another group at most V - 1 times after each of those grants, and one grant
  to a requester below can slip in before the flag takes effect. One more
  nomination can fail without making anyone owed. The outcome of the miss
  that starts the hold arrives in the cycle in which the bank chooses again,
  before the hold is set, and if the missed slot is the only candidate of its
  group the pointer wraps round to it, so it is nominated once more without
  ``held``. With that one the failures add up to at most 2 (R - 1) + 2 +
  (R + 1) (V - 1) + 1 = K - 1, so K still holds, with nothing to spare.
* Nominations that are kept out cost at most J = (R - 1) (V + 2) windows of M
  cycles per hold. While our requester is kept out, the group is granted only
  to requesters above it, and each of them then drops below it for good. We
  split the cycles of a hold into windows that each end with a nomination of
  the leader, the top armed requester above ours that has room, or ours when
  there is none. In a spike group the leader's held slot has room whenever
  ours does, so each window is at most M cycles long. Our own windows are
  the K nominations above. The others end with a grant to a requester above
  ours or a nomination that finds the room taken by that grant, 2 (R - 1) in
  all, a loss of the group to another group, V - 1 between two of those
  grants, or a requester above the leader becoming armed, which each of them
  does once.
* A branch that is not held waits for its turn at the group's slot pointer.
  All slots of a group have room in the same cycles, so the pointer cannot
  pass over a slot for want of room, and it reaches the slot after at most
  G - 1 others, G being the bank's slots that can be in the group. A start of
  a hold sets the pointer back by one slot, to just past the held slot, so
  the pointer takes at most 2 G nominations of the pair to come round, and
  each hold at most (K + J) M cycles more, G (K + J + 2) M of the cycles in
  which the bank has a candidate in the group or holds a slot there.
* A bank whose branch has room has no candidate in the branch's group, apart
  from the holds of fact 4, only while the group is left out for the other
  bank of its input, which is then owed in the group and above our bank. The
  other bank is owed there only while it holds a slot in the group, because
  the flag is set by a held nomination and the hold ends only by the grant
  that clears the flag or by a removal, which we rule out. That held branch
  has room whenever ours does, and its own group is not left out, because our
  bank is below it. Each such stretch therefore ends within (K + J) M of our
  cycles with room, the bound of that hold, and the other bank is then below
  ours. It rises above ours again only when our bank is granted in the group.
  Outside our holds such a grant comes from a nomination of our pair, at most
  2 G of them, or from a multicast slot nominated for one of the bank's P'
  pairs at other outputs with a branch in our group. During a hold only the
  held slot has a branch in the group, and its grant ends the hold, at most G
  times. A pair at another output whose nomination carries a branch in our
  group was chosen while our pair had a candidate. If it was above ours, it
  drops below our pair and cannot carry such a branch again before our pair
  is nominated or a hold ends. If it was a first pair below ours, it marked
  ours passed, and no first pair goes ahead of ours again before our pair is
  nominated. Between two of those 3 G events the P' pairs therefore give at
  most P' + 1 grants, and there are at most 3 G + (3 G + 1) (P' + 1) grants
  and one stretch more. Every branch leaves within
  N = G (K + J + 2) M + (3 G + 1) (P' + 2) (K + J) M of its cycles with room.
  P' is the number of pairs of the local input at the other outputs, 11 at a
  torus output and 12 at the local output in the shipped build, 5 and 6 in
  the reduced one. The bound is far looser than the waits we see, because it
  charges a whole hold of the other bank to every stretch.

A spike holds back the token of its parity on its own output channel. While a
spike branch waits at a torus output, at most three tokens can take that
output: the other VC's token of its parity and both tokens of the other
parity. Each costs the cycle it meets and one more window, and the token of
the other parity on the branch's own VC also takes a credit of its group, one
window more. That adds 4 M + 3 cycles. At the local output only the release
of the other parity can come, and it takes an ejection queue entry, so 2 M + 1
cycles are added. A write of ``FLUSH.PARITY`` would clear the flush unit's
sent marks and let another release through after the core's next token, which
is why the count assumes none. The last column counts these cycles as well.

=====================  ===  ===  ===  ===  ===  ===  ===  ===  =========  ===========
Build, output          P    V    R    G    P'   M    K    J    N          With tokens
=====================  ===  ===  ===  ===  ===  ===  ===  ===  =========  ===========
Shipped, torus output  5    3    8    8    11   55   36   35   1,301,245  1,301,468
Shipped, local output  5    2    10   8    12   55   33   36   1,359,490  1,359,601
Reduced, torus output  3    3    4    2    5    31   20   15   55,459     55,586
Reduced, local output  3    2    6    2    6    31   21   20   73,842     73,905
=====================  ===  ===  ===  ===  ===  ===  ===  ===  =========  ===========

The reduced build is the one of the formal proofs (east, west and local, 2
slots per VC, so each bank has one slot per pool). R counts the requesters
that can ask at an output, two banks of each input other than the output's
own, and the local output also takes the local input. M counts every pair in
which a bank of the local input can have a candidate, three at each torus
output and two at the local output, because the input stage uses the output
stage's groups there (design review P15). The pair arbiter keeps an entry for
a third local pair, which never has a candidate. A spike group can hold slots
of both spike pools (a flit from VC1 turns onto VC0, and the local output
takes both pools), so G is a bank's share of two pools.

In simulation ``a_progress_bound`` of ``fa_alloc_in_chk`` counts every cycle
with room of every pending branch as the input stage sees it, token and marker
cycles included, and fires when a count reaches ``ProgressBound``, which is
1,359,601, the largest shipped figure of the last column. The same limit applies
at every output and in both builds, and to VC2 branches too, although no bound
follows for VC2 (see the open cases below), so a failure on a VC2 branch can
be one of those cases and not a fault of the allocator.

The figures are bounds of the argument and are loose. They assume that room
disappears only by a send, which holds for the spike groups apart from the
token that takes a credit. A VC2 group holds one head, so G = 1 there, and
its count starts only when the flit is the head of its pool.

No bound follows from this argument for a VC2 branch, at any output, and the
following waits are open:

* A VC2 head holds back no token or marker, and one that meets a nomination
  of the head costs the whole window up to its next nomination, not only its
  own cycle. If a token or marker takes the head's output in every cycle in
  which a nomination of the head arrives there, the head is never owed and
  never granted. The neighbours can time their tokens so when the head's bank
  spaces its nominations out with other pairs, and release markers can meet
  the head in the same way at the local output, so this holds at every
  output.
* At the local output the argument would give (K + J + R + 2) M cycles with
  room, 4,455 in the shipped build and 1,519 in the reduced one, if no marker
  met a nomination of the head. Nothing limits those markers, as the first
  case shows, so this is no bound. A response needs no room, but it loses to
  a request above it that asks with room, and an owed request above it keeps
  the group from it while the responder queue has room. The leader of the
  VC2 group therefore need not have room when the response does. Requests
  below the response can take and free queue entries any number of times
  before it is kept out, and that costs it nothing. The queue's room costs
  the response a window only while an armed request above keeps it out, and
  then only the requests above it take entries, at most R - 1 of them, so
  the room comes back at most R times in that state, one window each.
* A flit behind others in its pool starts its count when it becomes the head.
  Even with every flit ahead of it bound for the local output and the markers
  ruled out, a flit with j flits ahead waits for j + 1 such counts (up to 8 in
  the shipped build and 2 in the reduced one), and one behind a head for a
  torus output has no bound at all.
* A straight VC2 flit has room on the mark when the output holds it as its
  only VC2 credit, and the release of a handoff reserves that credit without
  a send. If the reservation is set in the cycle before each nomination of
  the straight flit arrives, an entering flit leaves on the reserved credit,
  and the mark comes back to the output with another entering flit waiting,
  the straight flit never leaves.
* An entering VC2 flit loses its room without a send when the output serves
  a downstream request on its last free credit. The handback bound limits
  the releases of the output's mark, not these serves. If the mark always
  leaves the output with a straight flit instead of by a release, comes back
  round the ring, and the downstream request takes the output's next free
  credit each time before the entering flit's nomination arrives, the
  entering flit never leaves.

At the east and west outputs only the local input enters, so the handback
bound of 1 holds per flit there. At north and south a waiting flit sees at
most one release more than the entering sends of other flits while it waits,
which is finite only when its own wait is, so no bound per flit follows from
the cases above.

The owed rule relies on the reserved credit of "Critical bubble on VC2"
(design review P14). The credit freed by a handoff belongs to the waiting
entering flits until one of them is sent, and neither a straight flit nor a
mark request can take it. An owed entering flit that keeps its group from the
requesters below it, while its bank is busy with other pairs, therefore only
keeps the credit for itself. With the entering room hint that came before the
reservation, the freed credit was open for one cycle, and an owed requester
that kept the group in that cycle let the next request mark the credit again.

As an example, take the shipped build and a spike in slot 5 of the west input
(bank 1) for east on VC0, while the local input keeps east's VC0 busy and
east gets a credit back only now and then. North and south cannot turn into
east, so the requesters at east are the banks of west and local. Local bank 0
and local bank 1 are above west bank 1 in east's arbiter for VC0, and west
bank 0 has no spike for east. Bank 1 of west nominates slot 5 and misses,
because east grants local bank 0, which drops below west bank 1. Bank 1 now
holds slot 5 for east VC0. Its next nomination of the pair comes three
cycles later, because its north and local pairs were above east VC0 and had
candidates, and it finds no credit, since local bank 1 took the one that came
back in between. Local bank 1 drops below west bank 1 as well, and west bank
1 is now owed at east VC0. No requester of east VC0 is above it, so the next
VC0 credit is kept for it. Bank 1 nominates slot 5 again within M = 55 of the
cycles with room, the nomination finds the credit there, and east grants it
unless VC1 or VC2 is above VC0 in the group arbiter.

A nominated branch keeps counting as waiting for its output channel until the
output stage grants it, because its pending bit clears only on the grant. The
flush unit therefore sees a nominated spike exactly like any other waiting
spike, and a token never overtakes it. A port disable in the cycle after a
nomination stops the grant, since the output stage sees the disable at once,
and the disable also clears the input's nomination registers (P3).

Now suppose a spike in slot 3 of the west VC0 pool (bank 1) has branches east,
north and local while east has no VC0 credit. East has no room, so the input
stage leaves it out of the nomination, and if bank 1 picks slot 3 it nominates
it for north and local. North and local grant it in the next cycle, and the
slot is left with its east branch and stays occupied, holding one upstream
credit, while the other slots of the west input go on competing. When a VC0
credit returns to east, the branch is nominated alone, leaves and frees slot 3,
whose credit goes upstream. While it waits, the branch counts as a spike of its
parity waiting for the east VC0 channel, and the east token of that step cannot
pass it. If east is disabled instead, the branch is removed and counted
(``DISABLED_BRANCH``), and the slot is freed.

With one nomination per input, the cycle model of "Throughput" in the interface
specification left east at 73% busy on one seed under the weighted load,
close to 70%. With two banks and the rules above, every output is
busy in at least 83.6% of the cycles in that model (``make alloc-model``), at
the cost of a second macro and a second read port per input, a ten-source
column per output and a second slot to free per input and cycle.

Output ports and credits
------------------------

An output port holds one credit counter per VC. It loads all three from the
port's ``CREDITS`` field in the cycle after the port is enabled and holds them
at zero while it is disabled. A send and a credit pulse in one cycle cancel. A
pulse that would lift a counter above its initial value is dropped together
with its bubble bit and counted. The link register takes a flush token ahead of
a crossbar flit. The port builds the token from the VC and parity given by the
flush unit, and the output stage grants no flit to that output in that cycle.

The credit loop of a die link shows why eight slots sustain full rate. Tile A
grants a flit east on VC0 in its cycle 2, call it c, and its counter drops at
that edge. The flit is on the link in c+1, which is cycle 0 at tile B. B routes
and nominates it in c+2, grants it in c+3 if nothing is in the way, and frees
the slot. The pulse is on B's ``west_in_credit[0]`` in c+4, and A counts it at
the end of c+4. A's input stages read the counter as room in c+5, so the credit
is granted again in c+6 at the earliest. A credit is out for six cycles, and six
credits would keep an idle path busy. With eight, each flit can spend two more
cycles in the round trip before the link slows down, for instance a lost grant
at B or a table write that holds B's lookups for two cycles (P8). A receiver holds at most as many flits of a VC as the
sender has credits, which is why eight credits need eight slots.

Critical bubble on VC2
----------------------

Each output port also holds the mark defined under "Critical bubble on VC2" in
the interface specification, loaded on dateline outputs when the port is
enabled. The port tells the input and output stages whether it has a VC2
credit for a straight flit (any credit that is not reserved), whether it has
one for an entering flit (the reserved credit, or one that is neither the mark
nor promised to a request it serves), and whether the mark is the last VC2
credit a straight flit can take. A VC2 flit continuing straight on, from a
torus input to the opposite output, needs a credit for a straight flit. Any
other VC2 flit toward a torus output, from the local input or turning from X
into Y, needs a credit for an entering flit. All three come from the port's
registers.

When a straight flit takes the last credit it may take from an output that
holds the mark, the output drops the mark and its output stage flags the grant
to the input. The input returns the credit of the freed VC2 slot with
``*_in_bubble`` set, and the upstream output that counts it takes the mark.
The bubble moves one hop against the flow each time a flit uses it.

In an idle ring no straight flit comes, and with one initial credit the output
that holds the mark has no other VC2 credit. Each output stage therefore also
tells its port whether a VC2 head waits to enter there (``enter_wait``),
whether the VC2 flit it grants is an entering one (``send_enter``), and
whether a VC2 head other than the one it grants waits to enter
(``enter_wait_other``). The inputs
report their VC2 head's pending branches before any room check, because a head
whose only room is the mark is never nominated (P4). An output that holds the
mark as its only VC2 credit and sees ``enter_wait`` asks its upstream
neighbour for the mark. Four registers per output run the handoff:

``asking``
   Our request is out. It is set with the request pulse, which leaves from a
   register on the opposite input's ``*_in_mark_req``, and cleared by the
   acknowledgement.
``stale``
   While asking, our mark was taken, a bubble arrived or we served a request
   ourselves. The acknowledgement then leaves the mark alone.
``serving``
   A request from downstream waits for a VC2 credit. While it waits, the last
   credit is kept from entering flits, as with the mark, unless it is reserved.
``reserved``
   The credit freed by our acknowledgement belongs to the entering flits and
   is kept from straight flits and from requests. The next value is
   (``release_mark`` or (``reserved`` and not ``send_enter``)) and
   ``enter_wait_other``. It clears when the port is disabled, enabled or
   reset.

A request is served in the cycle in which the counter, after that cycle's send
and return, still holds a credit besides a reserved one, by setting the mark
(or keeping it) and loading the acknowledgement into the link register beside
the flit. An output that holds the mark can always serve, because a reserved
credit is never the mark. A send in the cycle the request arrives still sees
the old eligibility, which the model covers as the send coming first. An
acknowledgement that arrives with a request is taken first. The request waits
if the freed credit is reserved, and otherwise it is served on that credit in
the same cycle and the mark stays. The ``stale`` rule is what the Murphi model
asked for: in a ring of 2 a mark taken while the request is out can come back
before the acknowledgement, and clearing it then would leave the ring without
one. A stale acknowledgement releases nothing and reserves nothing, and the
output asks again if the mark is still its only credit.

A nomination reaches the output stage a cycle after the room it was made from.
In a ring of 2 in which both outputs have a flit waiting to enter, each output
asks again as soon as it has served, and the other output's request arrives in
the first cycle after the release. Before the reservation that request marked
the freed credit again before the waiting flit could be granted on it, and the
mark passed back and forth every four cycles while no flit entered (P11). The
entering room hint that first fixed it (``nonmark_hint``) opened the freed
credit for one cycle only, and a spike that won the output in that cycle sent
the mark back again (P14). The reserved credit waits for as many cycles as the
output stage needs to pick the entering flit, so the hint is removed and the
input stages read the entering room from the port's registers alone. The flit
leaves one cycle later than the hint allowed, and the ``*_in_mark_ack`` pins no
longer reach the input stages.

Because ``enter_wait_other`` leaves out the head granted in the cycle, a
release in the cycle in which one entering flit leaves on another credit
still reserves the freed credit when a second entering input waits. Take a
ring of 2 with two credits, where the local and east inputs of (2,1) both
have a VC2 head for north. The north output of (2,1) holds the mark and has
asked, and its other credit returns. The acknowledgement arrives in the cycle
in which the local head is granted on the unmarked credit. Without the
exclusion the freed credit would be open for one cycle only, a spike could
win the output in that cycle, and the request of (2,0) that arrives next
would take the credit while the east head still waits.

While ``reserved`` is set the output has a credit besides any mark, so it
cannot ask. Its mark is therefore released at most once before an entering flit
leaves there, which is the handback bound of the interface specification, and
the output port checker asserts it. A straight flit kept from the reserved
credit waits only for an entering flit that has room, although a later handoff
can take its room in the same way ("Progress bound" gives no bound for it).
The reservation never holds the mark, so the ring keeps its bubble and the
deadlock argument of the interface specification is unchanged. If the waiting flit's input is disabled,
its head is discarded, ``enter_wait_other`` falls and the reservation clears in
the next cycle, so no straight flit is held by a credit that nobody will use.

For example, the north outputs of (2,0) and (2,1) on a ring of 2 with one
credit both have a response waiting to enter, and the north output of (2,1)
holds the mark. It asks, (2,0) marks its credit and acknowledges, and in cycle
c the acknowledgement reaches (2,1), which releases the mark and sets
``reserved``. In c+1 the request of (2,0) arrives and waits, and the east
input stage of (2,1) nominates the response. The output stage grants it in c+2,
or in a later cycle if spikes win the output, and the credit that comes back
serves the request, so the response of (2,0) enters next.

Handoff model
~~~~~~~~~~~~~

The Murphi model ``vc2_handoff`` of ``make model`` follows the handoff cycle
by cycle on a ring of 2 with one VC2 credit per link. Each of the two outputs
has its credit counter, mark, ``asking``, ``stale``, ``serving`` and
``reserved``, two entering inputs with a flit that may wait at each and its
nomination, and the request and acknowledgement registers. Each router's ring
input holds the straight flits and the flits leaving the ring, of which only
the head is nominated. Every register sits where the RTL has it: the input
stage nominates from this cycle's registers and the output stage grants in the
next cycle on the room it sees then, a request reaches the upstream output in
the cycle after it is made and an acknowledgement reaches the requester in the
cycle after it is served, and a freed slot's credit and bubble bit are counted
in the cycle after the grant. In every cycle each output's VC2 grant may be
lost to a spike, a straight flit and an entering flit may be granted in either
order, the output stage may pick either nominated entering flit, and each
arriving flit goes straight on or leaves the ring. Between cycles a new flit
may start to wait at an entering input, and the input of a waiting entering
flit may be disabled, which discards it.

The model checks that the ring always holds a mark or a bubble in flight, that
with one credit a second mark exists only while a request is out, that a mark
sits only on a non-zero counter, that credits are conserved and a reserved
credit is never the mark, and the handback bound of 1. The bound is counted per
output as the releases of its mark while entering flits wait there, restarted
at each entering send, where a release in the cycle of a send counts when
another entering flit still waits. From every state it reaches, each output
must be able to send an entering flit again and the ring inputs must be able
to empty, which rules out a deadlock. Because the model picks freely among
the entering inputs, it gives no bound for one flit, which waits for the
output stage's arbiters.

Two variants must pass. With two credits per link a straight flit can meet a
reserved credit, and a release can fall in the cycle of an entering send. With
an acknowledgement one cycle slower than the request, an acknowledgement and
a request can reach an output in the same cycle, also with no flit waiting.

The model leaves out the spike VCs themselves, the input and bank choice of the
allocator, links longer than the die link apart from the slow acknowledgement,
port disables and resets while VC2 is busy, rings of 3 or more, and any wait
of a flit leaving the ring, which always leaves in the cycle it is nominated.
Its adversary is stronger than the RTL's arbiters, since a VC2 grant may
be lost in every cycle, so it shows that entry waits only for the output
stage, not that the output stage picks VC2 within a bound.

Three variants must fail. They are deliberate test bugs applied to copies of
the model by the run script.

=================  ==================================================  ================
Variant            Change                                              Expected failure
=================  ==================================================  ================
``no_reserve``     No reservation and no room hint, as before P11      Handback bound
``hint_only``      The room hint of P11 without the reservation        Handback bound
``send_clears``    Two credits, and every entering send ends the       Handback bound
                   reservation, also one in the cycle of the release
=================  ==================================================  ================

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
the Murphi model ``flush_pipe`` of ``make model``. The model follows the hop and
the two-stage allocation described above, with one nomination per input where
the RTL has one per slot memory bank:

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
       an absorbed token sets its flag at the same edge. A nominated slot
       stays a candidate in the next cycle.
2      Each output grants one nomination after checking the room as it is
       now, and ignores a nomination of the slot it granted in the previous
       cycle. A ready token or release marker takes its output ahead of any
       granted flit. Granted branches are cleared, and the slot is freed
       with its last branch.
=====  ===================================================================

A nominated spike keeps its pending branch until an output grants it. The
flush unit takes its waiting spikes from the pending branches and from the
type and parity kept beside each slot, not from the slot memory, so it still
counts a nominated spike as waiting and the token of that step waits behind
it. The only bypass is the route result into the input stage.

The output stage's register of the granted slot is loaded at the same edge as
the nomination it will be compared with. The model therefore makes the
comparison at that edge and clears the matching branch of the new nomination
instead of keeping the register, which gives the same grants. As an example,
the west input nominates slot 0 for east and local in cycle t, and both grant
it in cycle t + 1, which frees the slot. The input stage has nominated slot 0
again in cycle t + 1 for both outputs, so both branches of that nomination are
cleared and nothing is granted from it in cycle t + 2.

The model checks that no token or marker of parity p leaves an output channel
while a spike of parity p has a branch pending there, nominated or not. Every
spike of a step must have left east before the east token of that step and
reached the core before its release. A granted nomination must name an
occupied slot and a pending branch, so no branch leaves twice and no freed slot
is read, and no branch may leave without room. The fabric must stay within two
steps, and from every state the model reaches, every hold of the core must be
able to end, which rules out a deadlock.

To finish within the limit, the model has only the west input, the east output
and the local port of a ring router, 2 slots per VC, an ejection queue of 2
entries and one downstream credit per VC. The upstream tile sends one spike per
step and only on VC0, so VC1 carries tokens alone. Every spike goes east and
local. The output stages have fixed priority (west before local). An input
takes the first output with a candidate, east before local, and nominates its
oldest slot with a branch there. No port is disabled, so a nomination is always
live at its grant, and the model does not exercise the live check.

With one nomination per input the model leaves out the second bank. It does not
check the second nomination and the outputs it must leave to the first, the
bank order register, two slots of one input leaving in the same cycle, or the
bank an arriving flit is written into. The output and slot pointers are not
modelled either.

The model also has both banks, selected by setting ``Banks`` to 2. Each bank
then nominates from its own slots, the second bank leaves out the outputs of
the first, and the two nominations of an input must name disjoint outputs. The
bank order is a free choice in every cycle, which covers every order the
register can take, and an arriving flit takes its bank by the rule under "Slot
pools". With spikes on VC0 alone a bank holds one candidate slot at most, so
the pointers could not change a nomination there. That form runs past the
limit of ``make model`` and is not part of it.

Three variants must fail. They are deliberate test bugs applied to copies of
the model by the run script.

==========================  ==============================================  ===========================
Variant                     Change                                          Expected failure
==========================  ==============================================  ===========================
``nominated_not_waiting``   The flush unit ignores a nominated spike        A token or marker ahead of
                                                                            a waiting spike
``no_ignore``               An output stage does not ignore a nomination    A nomination or grant of a
                            of the slot it granted in the previous cycle    freed slot, or a grant of
                                                                            a branch already sent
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
``fa_route_if``, the input stage's slot vectors and the local port's initial
credit counts, and each unit derives its slot widths from it. It must be even,
because the two banks split every pool. The package constants of the same
names keep the shipped values for the testbenches. ``fa_slot_mem`` places the
macro for the shipped pool size and is a behavioural array of the same timing
for any other.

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
flow, with the five table macros and the ten slot memory macros, and times it
at the slow corner. The constraints set a 2.5 ns clock with 50 ps of
uncertainty and 500 ps maximum input and output delays. The README gives the
figures that ``make synth`` measured.

The slices are also the blocks of the layout. Cycle 1 starts at the table
macro's clock-to-output (0.22 ns) and ends at the slot memory's read address,
all inside an input slice, through the entry select, the branch mask, the two
bank choices and the address setup. Cycle 2 starts at the nomination registers
and the slot memories' clock-to-output (0.22 ns) in the input slices and ends
inside an output slice, through the output arbiter, the ten-source column and
the link register, or, for the departures, back in the input slice's slot
state. The credit counters and queue counts that the input stages read as room
are registers of the output and local slices. Every path that crosses a slice
boundary therefore starts at a register or a macro output, which keeps the
port budgets of each block simple. The synthesis with the slice hierarchy kept
must leave at least 0.25 ns of slack at the slow corner, as well as the flat
synthesis none negative.
