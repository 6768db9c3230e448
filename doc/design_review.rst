Design review
=============

The router plan was reviewed before design work by reviewers who had no part
in it and worked from the requirements and the plan alone. They worked
concrete cases through it and reported faults they could show. A second
review of the plan added five more cases, and our own review of the
specification while writing the flush rules found one more. Rows S8 to S12
were added during design and verification. Each row gives the failing case,
its severity, what was changed, and the test or run that covers it. Test names
are ``bench.test`` as listed in ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 4 38 10 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A multicast slot rides along on an output that granted its input for
       another slot, on a VC without credit (west input, slot A east on VC1
       with no credit plus north, slot B east on VC0 with credit). The
       downstream pool overflows. The same holds for the local output with a
       full ejection queue.
     - Data loss
     - A branch is eligible only when its own output VC has room. A slot
       leaves only on outputs that granted its input where its own branch is
       eligible.
     - ``mc_alloc.r1_case``, ``router.mixed_vc_zero_credit``, credit counter
       assertions in ``fa_output_port_chk``, ``make formal`` (``formal-credit``)
   * - R2
     - A spike departs in the cycle its token is absorbed, so two slots of one
       VC free in one cycle while the credit wire carries one pulse. A credit
       is lost every step and the link stops.
     - Deadlock
     - A return counter per VC sends one pulse per cycle while non-zero.
     - ``router.token_follows_spike`` with 1 and 8 initial credits, peer
       credit conservation checks, ``make formal`` (``formal-credit``)
   * - R3
     - A timed-out remote read's late response completes a later read of the
       same address on another tile with the wrong data.
     - Data corruption
     - A 2-bit read tag in the read and in four response type codes. A
       timed-out tag stays held until its late response or an abort.
     - ``mgmt.late_response``
   * - R4
     - With one initial credit, a two-credit bubble rule never lets a VC2 flit
       enter a ring.
     - Deadlock
     - Critical bubble on VC2: one marked free slot per ring, seeded at the
       dateline output, taken only by flits continuing straight, moved
       upstream with the bubble bit.
     - ``mgmt.vc2_one_credit`` (see S1)
   * - R5
     - A router is reset while a neighbour holds its flits. The neighbour
       re-enables its port with full credits while slots are still occupied
       downstream, so flits are lost and returns overshoot.
     - Data loss
     - Disabling a port clears waiting branches (counted), discards held flits
       without credit return, drops arrivals and ignores credits.
     - ``mgmt.reset_mid_traffic``, ``mgmt.rejoin``,
       ``router.reset_mid_traffic``
   * - R6
     - A router reset in a running fabric comes back expecting parity 0 while
       the fabric is in a parity-1 step, and no release fires again.
     - Deadlock
     - A flush parity register, writable only while every port is disabled and
       the router is empty, and a rejoin procedure in the specification.
     - ``mgmt.rejoin``
   * - R7
     - Merging management VC2 into the local input through a valid/accept
       register adds a stage, so local to any output takes 4 cycles.
     - Missed target
     - A 2:1 choice with a registered select in front of the slot write, and
       ``inj_tready`` low in the management cycle.
     - ``router.latency`` (every input to every output, local to local
       included)
   * - R8
     - The allocation cycle is about 36 logic levels, and a one-pass separable
       allocator gave 75 to 78% busy in a cycle model, a thin margin.
     - Risky margin
     - Synthesize and time the allocator early. Register requests a cycle
       ahead if it does not fit, keeping the three-cycle hop. The allocator
       makes a second iteration in the same cycle and fits it in
       ``make synth``, so requests are not registered ahead.
     - ``make synth``, ``router.saturation``
   * - R9
     - Uniform random destinations cap east and west at about 45 to 50% busy
       because only the opposite port and the local input reach them.
     - Missed target as written
     - The saturation traffic is weighted so that every output gets the same
       offered load.
     - ``router.saturation``
   * - S1
     - With one initial credit, the tile whose output holds a ring's critical
       bubble can never send a VC2 flit into that ring while the ring is idle.
     - Deadlock
     - An output whose only VC2 credit is the mark, with a flit waiting to
       enter, asks the upstream output of the ring to mark a credit and drops
       its own mark on the acknowledgement.
     - ``mgmt.bubble_idle_ring`` (rings of 2, 3, 4, 7 and 8),
       ``mgmt.vc2_one_credit``, ``make model`` (its variant without handoff
       must stop), ``router.vc2_mark_contention`` (an entering flit waits for
       the handoff while a straight flit takes the mark on the same output)
   * - S2
     - The plan's local hold (hold a core flit of parity p while the local
       flag of p is set) does not stop a core from starting step t+2 while a
       neighbour has not released step t.
     - Data corruption
     - After the core's token is accepted, ``inj_tready`` stays low until this
       tile's own release of that parity, and core flits of the wrong parity
       are dropped.
     - ``torus.third_step_hold``
   * - S3
     - Resetting one router by the plan's procedure can leave a ring with no
       critical bubble, or with two.
     - Deadlock
     - The rejoin procedure drains VC2 and disables every port of the affected
       rings, so the dateline outputs seed exactly one bubble per ring again.
     - ``mgmt.rejoin`` (with 2 initial credits, because of S1)
   * - S4
     - A remote write to the table window rewrites all four entries of a word,
       so a concurrent update of a neighbouring entry is lost.
     - Data corruption
     - In remote writes to the table window, bit 7 of each byte enables that
       entry.
     - ``mgmt.remote_table_dateline``
   * - S5
     - One grant pointer per output shared by all VCs lets two inputs on
       one VC starve a third when that VC's credits arrive every second cycle.
     - No progress bound
     - A round-robin pointer per output and VC, and round robin between the
       requesting VCs.
     - ``mc_alloc.starvation_case``, ``make formal`` (``formal-progress``,
       not closed), ``router.vc2_same_cycle`` (VC2 heads of two and three
       inputs for one output in one cycle)
   * - S6
     - With the plan's emission rule a channel may send the token of step t+1
       before its router has retired step t. A router stuck on one output can
       then receive step t+2 tokens and spikes of the same parity while still
       holding step t flags, which loses a token or mixes the steps.
     - Data corruption, deadlock
     - A router emits tokens of its current parity only, and the parity flips
       at retire.
     - ``make model`` (its older-rule variant must fail with a stale
       flag), ``torus.stuck_output``
   * - S7
     - With ports enabled so that some tile cannot reach another (a 2x2
       torus without one tile), a tile can reach step t+2 while a router on a
       route still holds step t, and a spike of step t+2 is taken for step t.
     - Data corruption
     - The specification requires every tile to reach every other over the
       enabled ports. No hardware change.
     - ``make model`` (its variant without one tile must fail the two-step
       invariant)
   * - S8
     - With one initial credit, remote accesses hang on the 8 by 2 torus of
       ``mgmt.vc2_one_credit``. Its y rings have two tiles, and a management
       flit never goes straight on in a ring of 2 or 3, because the shorter way
       round is one hop. Every management flit from row 1 to row 0 enters a
       column ring at a tile of row 1, whose north output holds that ring's
       mark as its only credit, and the mark never moves. On a ring of 8 alone
       (8 by 1) the same rules hang at the end of the load, when the last
       response must enter the ring at the tile that holds the mark and no
       straight flit is left to move it. Both are S1, and no second fault was
       seen. With the handoff the runs of the test pass.
     - Deadlock
     - The handoff of S1, which moves the mark without straight traffic.
     - ``mgmt.vc2_one_credit`` (8x2, 3x3, 2x3, 7x2, and 1x8 for a ring of 8
       alone), ``mgmt.vc2_long_links``
   * - S9
     - A mark handoff in which the acknowledgement always clears the mark. In
       a ring of 2, a straight flit takes the requester's mark while the
       request is out, the mark goes round and comes back with a bubble, and
       the late acknowledgement clears it. The ring has no bubble left. Found
       by the Murphi model.
     - Deadlock
     - The acknowledgement clears the mark only if the mark was not taken, no
       bubble arrived and the output served no request while its request was
       out.
     - ``make model`` (its variant without this rule must lose the mark),
       ``mgmt.mark_stale_ack``
   * - S10
     - A mark handoff in which an output with its own request out waits before
       serving one. Two outputs of a ring of 2 that both hold a mark and ask
       each other wait forever. Found by the Murphi model.
     - Deadlock
     - An output serves a request at once when it holds the mark, keeps the
       mark and no longer lets its own acknowledgement clear it.
     - ``make model`` (its variant that waits must stop),
       ``mgmt.mark_crossing_requests``
   * - S11
     - Remote writes are posted and give their sender no sign of when they
       were executed, so software cannot keep the limit of 4 outstanding
       requests per tile. Tiles A and B each post more writes to the other
       than a responder queue holds while each also serves a read from a
       third tile. Both queues then hold a read whose response cannot enter
       a ring full of the other's writes, and VC2 stops.
     - Deadlock
     - The specification states the order of requests from one tile to one
       destination, so a completed read fences the same master's earlier
       writes, and gives the counting rule with a budget per master toward
       every tile. No hardware change.
     - ``mgmt.multi_master_8credit``, ``mgmt.multi_master_1credit`` and
       ``mgmt.write_read_order``, which keep the rule. The deadlock of a
       broken rule is not run. ``router.vc2_response_queue_full`` shows that
       a response is taken at the local output while the responder queue is
       full and requests wait in their input.

       Deliberate test bugs on a copy of the tree show what these three tests
       catch (patches in ``dv/mutants/probes``, seed 1, and seed 2 for a bug
       that seed 1 missed). A responder that puts an arriving read ahead of
       a write still in its queue, and holds a lone write at the head until
       the next request so that this happens in every sequence, fails all
       three tests at seed 1 with a read that misses the master's last
       write. A responder that swaps two queued reads is caught by none of
       them at either seed. A copy with a monitor and no fault saw such a
       pair 6 times in ``mgmt.multi_master_1credit`` and 12 times in
       ``mgmt.multi_master_8credit`` at seed 1, but a tile has one read in
       flight, so the two reads come from different tiles and each answer
       still carries its own tag and address. The swap changes only timing,
       which the order rule allows. The same monitor never saw a read arrive
       while a write waited behind another request, so the read that
       overtakes a write needs the held write to fire at all. A requester
       that gives a new read a tag still held by a timed-out read is caught
       by none of the three at either seed, because no read times out in
       them (none did in the monitored seed-1 runs) and no tag is held.
       ``mgmt.late_response`` catches it at seed 1 with the assertion
       ``a_tag_not_held`` of ``fa_mgmt_chk``.
   * - S12
     - A router is reset while spikes and credits are on all four of its links
       in both directions. The specification said what the router loses, but
       not what its neighbours count when they disable their ports, whether a
       branch of a flit discarded from a disabled input is counted, or how the
       step of the reset ends, so a test could not tell a lost spike from a
       legal loss.
     - Data loss
     - The rules are added to "Reset of one router". The reference model takes
       back the rest of the route of every copy lost by them.
     - ``torus.reset_in_flight`` (4x4), ``torus.reset_in_flight_ring2`` (2x1
       and 2x2). After the rejoin, VC0 and VC1 of every enabled link (except
       the dead VC0 of a dateline link) must have all their credits out at
       once at least once in steps t+1 to t+3, so a credit lost in the reset
       or the rejoin fails the test, and a gained one fails the credit check
       of every send. To fill every VC, the ejection of half the tiles, as on
       a checkerboard, is held for 600 cycles at the start of step t+1, which
       runs with step t+2, and that of the other half at the start of step
       t+3. These two tests carry no VC2 traffic. ``torus.reset_in_flight_vc2``
       (4x4) and ``torus.reset_in_flight_vc2_ring2`` (2x1 and 2x2) run the
       same steps with remote reads and writes from every tile, and reset the
       router in a cycle in which requests and responses for it and through
       it are on its wires or inside it (in the 2x2 torus without a response
       for it, which the 2x1 run has). The testbench follows every
       management flit from router to router, so a flit may be missing only
       if the reset router held it, it reached that router in or after the
       reset, or the disables of the rejoin removed it. Error counters, read
       timeouts, held tags and the table words left by the writes must be as
       predicted, and after the rejoin every remote access must complete. VC2
       credits are not checked for all being out at once.

Formal proofs
-------------

``make formal`` runs four proofs with SymbiYosys, of which three close, on the
router built with the east, west and local ports, 2 slots per VC and a 4-word
route table (see "Build options" in the interface specification). Each property
is also written as concurrent assertions in the bound checkers, so every test
checks it at full size. The harness holds the configuration at symbolic legal
values from reset on: position, ring width (1 to 256, height 1), port enables
and output credits (1 to 8). The outputs of the management unit are cut, so
route table commands, management flits toward the local input and the
responder's room are free in every cycle. The management unit itself is
therefore not covered by the proofs, and the flush parity is never written, as
lock C requires while a port is enabled. The neighbours and the core are free
within these rules:

* A neighbour sends on a VC only while it holds a credit of that VC, starting
  from 1 or 2 credits (at most our pool), and may send any type on any VC,
  including VC 3.
* A neighbour returns a credit only for a flit it has received, with any
  bubble bit.
* A neighbour sends a mark request (``*_out_mark_req``) only while it has no
  request of its own open toward us, and acknowledges (``*_in_mark_ack``) only
  a request of ours that is still open.
* The core keeps a beat and its data until ``inj_tready``. ``ej_tready`` is
  free.

The proofs follow one symbolic slot of one symbolic input (and, for progress,
one symbolic output), so they hold for every slot without enumerating the pool.
Further assertions in the harness (slot, queue, age matrix and route stage
consistency) are proved together with each property and make it inductive.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Proof
     - Property
     - Method and result
   * - ``formal-loss``
     - A flit written into a slot leaves once on every output its route result
       names, with the branch's VC, and is on the link in the next cycle. The
       slot is freed exactly when no branch is left. A result frees a slot
       only for an absorbed token or a counted drop, and a branch removed by a
       port disable is counted.
     - k-induction, depth 3, full proof
   * - ``formal-credit``
     - Every credit counter of the east and west outputs stays within 0 and
       its initial value, and no VC is sent without a credit. The neighbours'
       counters toward our inputs never exceed their initial value, and a flit
       sent with a credit always finds a slot. The local port's counters of the
       local input obey the same rules.
     - k-induction, depth 6, full proof
   * - ``formal-flush``
     - No token or release marker of parity p leaves on an output channel
       while a routed spike of parity p has a branch there. Route results come
       in arrival order, so a token sets its flag only after every flit that
       arrived before it on its input is routed.
     - k-induction, depth 6, full proof
   * - ``formal-progress``
     - A branch that is eligible in every cycle (a credit of its output VC, or
       room at the local output, and no token or marker on that output)
       leaves within N = 16 cycles. This proof runs on the allocator of the
       reduced build with its slot state, credits, tokens and room free, held
       only by two input-port rules that the loss proof establishes on the
       router (a pending branch stays until it leaves, and an input shows at
       most one VC2 slot).
     - Not closed. k-induction at depth 17 does not finish within the
       480 s limit, so ``make formal`` reports a known failure.

``make formal`` also runs ``formal-cover``, which must reach a spike on east
VC0, a management flit on west, a token on a torus output, a release marker, a
slot leaving on a torus output and the local output together, a credit return
and an east VC0 counter at zero. All are reached within 6 cycles of reset, so
the assumptions leave the proved traffic possible.

The bound N = 16 for the reduced build is the value the progress proof is
meant to confirm, not a derived figure. The slot round robin gives a factor of
4, because at most 3 other spike slots of the input compete for the same output
and VC, and the slot pointer passes each of them once before it reaches the
tracked slot. The number of cycles between two selections of that output and VC
by the input depends on the output's VC and input pointers and the input's
accept pointer together, and we have not bounded it by hand. A bounded search
from reset on the router found a spike from west that waited 10 cycles for the
local output while the output served the east input and the other slots of the
west input, so N is at least 11. The allocator checker applies a bound of
1,024 cycles at full size in every test. That figure is a simulation check and
is not proved. A first bound of 64 failed in ``mc_alloc.eligibility``, whose
random slot state makes some branches wait longer than 64 cycles at full size.

We checked that each proof can fail. For each property a one-line fault was
applied to a copy of the RTL, and a bounded search from reset with the same
harness (SymbiYosys in bmc mode) found a counterexample. These are deliberate
test bugs and are not part of the design.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Proof
     - Deliberate test bug
   * - ``formal-loss``
     - ``fa_input_port``: a slot is also freed in the cycle it sends a branch
       (``slot_free[s] = (pend_d[s] == '0) || dep_hit[s];``), which loses its
       other branches. Failed in step 7.
   * - ``formal-credit``
     - ``fa_output_port``: every VC reports a credit
       (``assign out.cred_avail[v] = 1'b1;``). Failed in step 6.
   * - ``formal-flush``
     - ``fa_flush_unit``: a torus channel ignores waiting spikes
       (``waiting[port*2+vc] = 1'b0;``). Failed in step 7.
   * - ``formal-progress``
     - ``fa_mc_alloc``: the slot pointers stay at slot 0
       (``slot_mask[i][o][v] <= '0;``), so lower slots always win. Failed in
       step 18 with a wait of 16 cycles.
