Design review
=============

The router plan was reviewed before design work by reviewers who had no part
in it and worked from the requirements and the plan alone. They worked
concrete cases through it and reported faults they could show. A second
review of the plan added five more cases, and our own review of the
specification while writing the flush rules found one more. Rows S8 to S14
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
       timed-out tag stays held until its late response frees it (see S14).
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
     - Uniform random destinations among the legal outputs leave east and west
       short of the 70% target, because only the opposite input and the local
       input reach them.
     - Missed target as written
     - None in the design. The miss is a known issue for the customer to
       settle. The allocator was sized under a weighted load that offers every
       output one flit per cycle.
     - ``router.saturation_uniform`` (the target's load, fails on east and
       west and is listed as known), ``router.saturation`` (weighted load)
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
     - ``mc_alloc.starvation_case``, ``make formal`` (``formal-progress-out``),
       ``router.vc2_same_cycle`` (VC2 heads of two and three inputs for one
       output in one cycle)
   * - S6
     - With the plan's emission rule a channel may send the token of step t+1
       before its router has retired step t. A router stuck on one output can
       then receive step t+2 tokens and spikes of the same parity while still
       holding step t flags, which loses a token or mixes the steps.
     - Data corruption, deadlock
     - A router emits tokens of its current parity only, and the parity flips
       at retire.
     - ``make model`` (the message model's older-rule variant must fail
       with a stale flag, and the pipeline model checks the rule with the
       two-stage allocation), ``torus.stuck_output``
   * - S7
     - With ports enabled so that some tile cannot reach another (a 2x2
       torus without one tile), a tile can reach step t+2 while a router on a
       route still holds step t, and a spike of step t+2 is taken for step t.
     - Data corruption
     - The specification requires every tile to reach every other over the
       enabled ports. No hardware change.
     - ``make model`` (the message model's variant without one tile must
       fail the two-step invariant)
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
       once at least once in the steps after the rejoin, so a credit lost in
       the reset or the rejoin fails the test, and a gained one fails the
       credit check of every send. To fill every VC, the ejection of half the
       tiles, as on a checkerboard, is held for 600 cycles at the start of
       step t+1, which runs with step t+2, and that of the other half at the
       start of step t+3. One step per diagonal follows (four in the 4x4
       torus, two in the rings of two), each holding for 600 cycles the tiles
       whose x - y is equal modulo the longer side. That is one tile of every
       row and column, so the tiles upstream of it keep sending, which the
       checkerboard does not allow for links that get their VC1 spikes
       through a one-credit output of the reset router. These two tests carry
       no VC2 traffic. ``torus.reset_in_flight_vc2``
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
   * - S13
     - Found by reading the route unit, and not run by any test. A management
       flit's next hop was not checked against the turn rules. In an 8 by 2
       torus where tile (7,0) holds a width of 16 in ``SIZE``, a read from
       (5,0) or (6,0) to (1,0) goes east and reaches the west input of (7,0),
       which works out dx = 10 of 16 and gives it the west output as its next
       hop. An output stage never grants its own input, so the read stays at
       the head of that input's VC2 for ever. Every later management flit that
       arrives there waits behind it, the east VC2 credits of (6,0) run out,
       and eastbound management flits back up along row 0. A tile with a
       wrong x in ``POSITION`` turns a flit from its column ring into its row
       ring, which breaks the X-then-Y order between rings.
     - Deadlock
     - The route unit drops a management flit whose next hop is a U-turn or
       a turn from y into x, counts it as ``TURN`` and frees its slot, and the
       requester sees its read time out. ``TURN`` was chosen because the hop
       breaks the turn rules, while ``UNDELIVERABLE`` stays for a destination
       or port that the tile's own registers rule out. A flit that circles a
       ring straight on, which inconsistent registers can also cause, passes
       every hop check, and a tile with a wrong coordinate can take a flit
       meant for its neighbour, execute it and answer a read with the read's
       tag. No hardware detects either. The specification therefore makes
       consistent ``SIZE`` and ``POSITION`` a rule for software and gives a
       procedure that corrects them and removes such flits.

       An independent review of the first text of this change found five
       faults, fixed in the specification before the RTL was built. The
       correction procedure disabled only the ports of the corrected tile. In
       a 4 by 4 torus with ``CREDITS`` of 1, three writes (1,3) to (1,0), (1,2)
       to (1,3) and (1,1) to (1,2) hand the mark of column 1's north ring to
       (1,0), so disabling (1,0) cleared it and enabling gave none back, and
       four writes (1,y) to (1,y+2) then stopped VC2. The correction now
       stops the cores after a common release and disables the rings of the
       tile at every router, as for the reset of one router, so each ring gets
       one mark back from its dateline output. The register rule did not
       forbid a skewed numbering (a 4 by 2 torus with row 1 numbered 1, 2, 3,
       0 drops a write from (0,0) to (1,1) as a turn), and now states the same
       y along a row, the same x along a column and the step of one. The text
       claimed the turn rules catch every inconsistent tile, but a wrong x can
       deliver a flit to the wrong tile unseen, which is now stated. It also
       left out that a full circling y ring stops the x rings that turn into
       it, so remote access stops between tiles whose registers are correct.
       Finally, a destination outside the torus still gets a port from the
       next-hop function, which at x = 7 of a row of 8 for x = 9 is a U-turn
       east, so a literal build could count it as ``TURN``. The architecture
       now qualifies the turn drop with the destination being inside the
       torus and counts a turn toward a disabled port as ``TURN`` only.
     - ``route_unit.mgmt_turns`` offers management flits from every input
       toward every next hop, with that hop's port enabled and disabled, in
       random torus sizes and positions, and checks each flit's branch and
       its ``TURN`` and ``UNDELIVERABLE`` counts. It also runs the order
       cases: destinations outside the torus whose hop would be a U-turn or
       a turn from y into x, and a turn from y into a disabled x port.
       ``route_unit.rules`` applies the same rules in its reference model.
       Both fail against the route unit without the check. The route unit
       checker asserts the drop, the count and that no VC2 branch turns, and
       the formal loss proof accepts the turn drop as a counted free.
       ``router.mgmt_turn_drop`` sends a flit for each turn case into every
       torus input of one router and checks the count, the freed slot's
       credit and that the input's next VC2 flit leaves.
       ``torus.mgmt_bad_turn`` gives one tile of a 3 by 4 torus a wrong x,
       routes remote reads and writes through it from every other tile, and
       checks every drop, count and read timeout the specification predicts,
       the drained VC2 pools, and every pair after the correction procedure.
       No test runs a circling or misdelivered flit.
   * - S14
     - ``abort`` freed every held tag, the tag of the read it ended included,
       and a response is matched on tag and address alone. At tile (1,1) of a
       4 by 4 torus, read A of word 0x0AB of (2,1) is aborted while it waits,
       three reads of (0,1) take the other tags, and software posts a write of
       0x22222222 to that word and starts read E of it, which gets A's tag
       again. (2,1) answers A with 0x11111111 and then E, and A's response,
       held up on VC2, arrives while E waits. It matches E, which completes
       with 0x11111111, the value from before the write that it fences, and
       E's own response is dropped as stray. A timed-out read whose tag an
       abort freed leaves the same hole. An independent review of the first
       fix, a single ``free`` bit written in step 3 of the correction of tile
       registers, found five more faults. The ports had to stay disabled for a
       wait with no bound and no visible end, and a read of a tile by itself
       uses no torus port, so its response could arrive after that free. The
       reset of one router cleared held tags while their responses could still
       be on VC2. ``free`` ended the outstanding count of a read whose request
       could still be on its way, so a fifth request could reach a tile. Tags
       of reads whose flits were removed had no recovery, and one bit freed
       every held tag, including those whose responses were still on their way.
     - Data corruption
     - ``abort`` frees no tag. A read aborted after the injection stage took
       its flit keeps its tag held, like a timed-out read, until its late
       response frees it, and a read started in the same write as the abort
       treats that tag as held. ``REMOTE_CMD[7:4]`` frees held tags by mask.
       Remote access states once when software may free a tag: after a fence,
       a later completed read to the same destination with the registers on
       both paths unchanged, or in a quiesce, with every torus port disabled
       and a completed read of itself at every tile. A tile whose four tags
       are held is reset within a quiesce. Only the response or the fence ends
       the outstanding count. The correction of tile registers frees no tag,
       and the reset of one router first waits until that router holds no
       tag. The tag width and the flit format are unchanged.
     - ``mgmt.late_response_reuse`` runs the case above at one router, with
       the bench answering for (2,1) and (0,1) on the router's links. It then
       lets a read time out and writes ``abort``, which must leave the tag
       held, and runs the same write and fencing read. Finally read G to
       (1,0) is dropped at the disabled south port and read H to (2,1) is
       never answered. After a fencing read of (2,1) a mask frees H's tag
       alone, and after the south port is enabled and a read of (1,0) returns,
       a mask frees G's tag, and later reads must take each freed tag and
       never a held one. ``mgmt.apb_registers`` checks the tags an abort
       holds and the mask, and ``mgmt.late_response`` that late responses,
       not the abort, free four held tags. ``torus.reset_in_flight_vc2`` and
       ``torus.reset_in_flight_vc2_ring2`` keep the tags of reads lost in the
       reset held through the rejoin and free each one after a fencing read
       to its destination. ``torus.mgmt_bad_turn`` frees the tags of reads
       dropped at the bad tile in quiesces, one after each batch of at most
       three such reads per source and the last one with the position
       corrected. The management checker asserts that no read completes whose
       tag was held when it started. On the tree before the fix,
       ``mgmt.late_response_reuse`` failed in its first part, with E
       completing on A's response with 0x11111111.
   * - S15
     - The management checker required ``pwdata`` to stay stable in every APB
       access with wait states, reads included. A read of table word 0x403
       whose requester changes ``pwdata`` in its wait states, which APB4
       allows because ``pwdata`` carries no meaning in a read, stopped the
       simulation on ``a_requester_holds`` in the first wait state.
     - Checker fault
     - ``a_requester_holds`` holds ``pwdata`` stable in writes only. The
       testbench's APB requester now changes ``pwdata`` in every cycle of a
       read. The formal harness states no APB requester rule.
     - ``router.apb_read_pwdata``, which stopped on the assertion before the
       fix, and every test that reads registers through the APB requester
   * - S16
     - ``make pnr`` ran each block's flow with its failure reduced to a
       printed line and then checked the reports found in the block's build
       folder, which was never cleaned. A flow that stopped early after a
       rerun left the sign-off report of an older layout in place, the check
       passed that block, and the target exited 0.
     - Sign-off escape
     - Each block's build folder is deleted before its flow, so the check
       reads only reports of this run, and a failed flow fails the target
       after the check has run.
     - ``make pnr`` of every block (README, "Measured results"). A dry run
       with a flow that could not start printed ``FAIL flow`` and made the
       target fail.
   * - S17
     - The router pins had a minimum input delay of 50 ps and a minimum output
       delay of 50 ps. Both ends of a torus link are this router, so the
       receiver assumed that a link input changes no earlier than 50 ps after
       its clock edge, while the sender was only checked to change its output
       no earlier than 40 ps before its own edge. A hold failure on any link
       wire would have passed sign-off. The same gap was inside the router,
       where a block input assumed 15 ps and the driving block was checked
       against 0 ps less 10 ps of hold uncertainty. The maximum delays had the
       same fault on the link pins, where the receiver assumed arrival by
       500 ps and the sender was checked against 2,000 ps.
     - Hold failure in silicon
     - Every driver is checked for what its receiver assumes. Block outputs
       get a minimum output delay of -15 ps. The interface specification
       states a skew of at most 25 ps between the clock pins of neighbouring
       tiles, and the link outputs get a minimum output delay of -75 ps and a
       maximum of 2,025 ps (stable 475 ps after the edge). The core and APB
       pins keep 500 ps maximum and get the same minimum.
     - ``make pnr`` of every block under the new constraints (README,
       "Measured results")

Review of the two-stage allocation
----------------------------------

The first implementation did the whole allocation, the slot read and the
crossbar in cycle 2. It met 2.5 ns only when synthesized flat, and with the
unit boundaries kept it was 0.47 ns short. The allocation is now split into an
input stage in cycle 1 and an output stage in cycle 2, the flits are kept in
register-file macros, and the router is built from slices. The changed plan was
reviewed twice by reviewers who had no part in it, the second time against the
architecture as written here, before the RTL. Rows P1 to P5 come from the
first review, P6 to P9 from the second, P10 and P11 from the tests of the
RTL, P12 and P13 from the progress proof and a reading of the allocator
checker, P14 from the known issues of the fix of P11, and P15 from an
independent review of the progress argument.

.. list-table::
   :header-rows: 1
   :widths: 4 38 10 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - A table write holds the macros in a flit's arrival cycle, so the flit
       is queued. Later the route unit needs its type, parity and tree ID, but
       they are only in the slot memory, whose read port serves departures.
       The same holds for the flush unit's parity check and the local output's
       request or response choice.
     - Stall, wrong routing
     - A header sideband per slot in flops (the top 19 bits of the flit),
       written with the flit.
     - ``router.table_write_traffic_full``, ``router.table_write_traffic``
   * - P2
     - With one nomination per input and its outcome a cycle late, north and
       south stay near 72% busy with independent nominations, close to the
       target.
     - Missed target
     - A cycle model decides the nomination width before the RTL (one
       nomination only if every output reaches 75% on three seeds). It chose
       two banks.
     - ``make alloc-model`` (figures in "Throughput" of the specification),
       ``router.saturation`` on seeds 1, 2 and 3
   * - P3
     - A port is disabled at the edge after one of its slots was nominated.
       The output stage grants the registered nomination, the flit leaves
       although it is counted as discarded, and its free raises a return
       counter that the disable has just cleared. After the rejoin the
       neighbour's credits exceed the free slots.
     - Data loss
     - The output stage grants only live nominations (input and output
       enabled, exact room), a disable clears the nomination registers, and a
       departure from a disabled input never reaches the return counter.
     - ``router.disable_after_nomination``, assertions in
       ``fa_alloc_in_chk``, ``fa_alloc_out_chk`` and ``fa_input_port_chk``
   * - P4
     - With one credit, a VC2 head whose only room is the ring's mark has no
       room by the hint and is never nominated, so a handoff request derived
       from nominations never asks for the mark, and a read hangs on a ring of
       2.
     - Deadlock
     - The handoff request comes from the VC2 head's pending branches before
       any room check (``vc2_wait``).
     - ``mgmt.bubble_idle_ring``, ``mgmt.vc2_one_credit``, ``make model``
   * - P5
     - Without the flit flops the router still has about 71,000 cells, above
       what a flat layout on our machines takes, and the old unit boundaries
       put cycle 1 through three units and back.
     - Missed target
     - Layout blocks by pipeline stage: input slices (table, route, input
       stage, slot memory) and output slices (output stage, column, output
       port). Cycle 1 stays in an input slice, and cycle 2 enters an output
       slice from registers and macro outputs.
     - Synthesis with the slice hierarchy kept (``make synth-slices``)
   * - P6
     - A slot nominated in cycle t was kept out of cycle t+1's candidates. An
       input whose only candidate for an output is one slot then asks every
       other cycle, and two inputs asking every cycle lock the output's round
       robin into a period of two that never reaches it (west holds one spike
       for north while east and south keep north busy). The same holds for a
       VC2 head against two spike VCs.
     - Starvation
     - A nominated slot stays a candidate, and each output ignores a
       nomination of the slot it granted in the previous cycle.
     - ``mc_alloc.starvation_case``, the progress assertion of
       ``fa_alloc_in_chk``, ``make alloc-model``
   * - P7
     - Bank 0 always chose first. When both banks of an input have
       candidates only for one busy output, bank 0 takes it in every cycle,
       new flits go to bank 0 because bank 1 holds more slots, and the bank 1
       slots wait for ever, holding half the input's credits.
     - Starvation
     - A bank order register. When the first bank is granted an output it
       took from a candidate of the second bank, the second bank goes first.
       Replaced with P12 by an arbiter per output over the entries of both
       banks, which settles a clash of the banks on one output.
     - ``mc_alloc.bank_order``, the progress assertion of
       ``fa_alloc_in_chk``
   * - P8
     - The input stages read room from registered counters, so a credit
       returned to an output with none left is granted one cycle later than
       before. The credit loop of a die link is six cycles, not five.
     - Documents wrong
     - The figures of "Torus links" in the specification and of the
       architecture are corrected. Eight credits still keep a link busy.
     - ``router.credit_exhaustion``, ``torus.long_links``
   * - P9
     - Disabling an output frees every slot whose last branch went there in
       one cycle, up to eight of one VC, while the plan spoke of at most three.
       A return counter sized for three loses credits.
     - Data loss
     - The return counter holds a whole pool, and the documents say so.
     - ``router.disable_after_nomination``, ``torus.reset_in_flight``, the
       credit conservation assertion of ``fa_input_port_chk``
   * - P10
     - Found after the RTL, by the allocator testbench, the earlier formal
       progress search and ``router.disable_after_nomination``. The round
       robins of the input and output stages fall into schedules of two or
       three cycles that always serve another request in the cycles in which
       one slot asks: a shared slot pointer that skipped the slots of a VC
       whenever that VC had no room, a missed slot that came round only every
       other cycle, and an output that served its other inputs in the cycles
       the slot asked. One input did not drain in 30,000 cycles under full
       traffic from the other inputs, while the input itself was served.
     - Starvation
     - VC and slot pointers per output and VC, a missed slot held by its
       pointers until it is granted, and a bank whose nominations miss eight
       times in a row turns urgent: it goes first, keeps to the missed output,
       and the output stages serve urgent nominations first. Replaced by the
       rules of P12.
     - ``mc_alloc.eligibility`` (seeds 1 and 2, and 3 to 8 by hand),
       ``mc_alloc.starvation_case``, ``mc_alloc.bank_order``,
       ``router.disable_after_nomination``, the progress assertions of the
       allocator checkers. The earlier progress proof of both stages did not
       close (see "Formal proofs")
   * - P11
     - Found by ``mgmt.vc2_one_credit`` (8 by 2 torus, one credit). In a ring
       of 2 both outputs hold a flit waiting to enter. Each serves the other's
       request and asks again at once, so a released mark is credit for one
       cycle only, the cycle in which the next request arrives. The input
       stage nominates from the room of the cycle before, which still shows
       the mark, so the flit is never nominated in that cycle, and the mark
       passes back and forth every four cycles for ever.
     - Livelock
     - The entering room hint of a torus output (``nonmark_hint``) also counts
       a mark whose fresh acknowledgement arrives in this cycle, and the
       specification says that a waiting flit must be able to leave on the
       freed credit in the next cycle.
     - ``router.vc2_mark_handback``, ``mgmt.vc2_one_credit``, the handback
       bound and hint assertions of ``fa_output_port_chk``. On a copy of the
       tree with the hint reduced to ``cred_nonmark`` (a deliberate test bug),
       ``router.vc2_mark_handback`` seed 1 stopped at cycle 323 on the
       handback bound of the north output. P14 replaces the hint.
   * - P12
     - The fix of P10 is not shown to close the case. The round robins of
       both stages can still fall into schedules of a few cycles that serve
       another request of an output in every cycle in which one slot asks,
       and the urgent rule does not stop a bank with two waiting slots from
       asking for each only in the cycle after another input took the credit.
       A round-robin pointer that moves past the winner passes over a
       requester that asks only now and then, so no bound on the cycles with
       room follows from the rules, and the earlier progress proof of both
       stages timed out.
     - Starvation
     - Least-recently-used matrix arbiters in both stages (one arbiter for
       all three), a requester per bank at the outputs, a hold of a missed
       slot per bank and group, and owed requesters: a held slot that misses
       for want of room or at the group level keeps its group from the
       requesters below it until it is granted. The urgent rule and the miss
       counters go. The bound is N = G (K + 2) M cycles with room
       (architecture, "Allocation"). An independent review of this fix found
       three faults, fixed as follows. First, a bank's output arbiter moved
       whenever the bank nominated an output for any group, so a group whose
       room comes and goes could be passed over for ever (router (1,1), west
       bank 1 with north, south and east VC1 candidates in every cycle and an
       east VC0 spike that has room in two cycles of three). Each bank now
       has one arbiter over its (output, group) pairs. Second, with the
       entering room hint of P11 an owed entering flit could keep the freed
       VC2 credit from others in the one cycle in which the hint opened it,
       and the mark went back. The owed rule now relies on the credit that a
       handoff reserves for the entering flits, which only an entering send
       can take (P14). Third, the text did not say what a second miss does to a
       hold. A miss starts a hold only when the group has none, the pointer
       goes on from just past the held slot when the hold ends, and held-ness
       is decided from the ``held`` field of the nomination. While fixing the
       first fault we found by reasoning that the bank order swap has the same
       flaw (a bank kept off in its cycles with room takes the first place
       back in the cycles without), and replaced it with an arbiter per output
       over the (bank, group) entries of both banks, so M = P V (V + 1). In
       the cycle model the lowest output is 83.2% over 2,500 cycles and 84.9%
       over 200,000 (``make alloc-model``, west, seed 2), against 85.9% and
       88.1% with the rules of P10. The owed flags are set there by losses at
       the group level and for want of room.
     - ``formal-progress-in`` of ``make formal`` (the M count of every bank
       and pair, the held slot as the only candidate of its group, and holds
       kept until the branch leaves), the counts of ``fa_alloc_in_chk``, and
       ``mc_alloc.starvation_case``, ``mc_alloc.bank_order`` and
       ``router.saturation`` on seeds 1 to 3. ``formal-progress-out``
       covers the output stages.
   * - P13
     - The progress bound of ``fa_alloc_in_chk`` counts the cycles in which a
       branch has room without a break and restarts when room is lost for a
       cycle. A branch starved while its room comes and goes is never
       reported.
     - Missed check
     - The checkers count what room coming and going cannot reset: per
       branch its cycles with room while it waits (bound N), per bank and
       group its cycles with a candidate since the last nomination (bound M),
       and per output the grants of a group to requesters below an armed
       owed requester (none allowed) and the nominations of a held slot
       (bound K). The first fault of the independent review under P12 is a
       case of this kind, and the input stage count is kept per bank and
       (output, group) pair since its fix.
     - Two deliberate test bugs were run on a copy of the tree, with the
       router bench. With no hold ever started in the input stages,
       ``router.disable_after_nomination`` (seed 1) stopped at time 233, the
       117th rising clock edge, on ``a_hold_start`` of ``fa_alloc_in_chk`` at
       the local input, and ``router.saturation`` (seed 1) at time 161 on the
       same assertion at the south input. With the owed flags of
       ``fa_alloc_grant`` held at zero, no assertion fired and
       ``router.disable_after_nomination``, ``router.saturation`` (seeds 1 to
       3), ``router.random_traffic`` (seeds 1 and 2),
       ``router.consecutive_nominations``, ``router.vc2_same_cycle``,
       ``router.vc2_mark_contention``, ``router.blocked_branch`` and
       ``router.credit_exhaustion`` passed. The router tests therefore do not
       reach a starvation that the owed rule prevents. In the allocator
       testbench the same bug stopped ``mc_alloc.starvation_case`` at time
       815 on ``a_miss_bound`` of ``fa_alloc_grant_chk`` (north output, VC1,
       bank 1 of the south input), and ``eligibility`` (seeds 1 and 2),
       ``blocked_sibling`` and ``vc2_order`` on the same assertion.

       ``router.owed_starvation`` was then written for this case. It runs the
       schedule of ``mc_alloc.starvation_case`` at tile (1,1): north takes
       VC0 spikes turning in from east and west and VC1 spikes straight from
       south, with every north credit back after 3 cycles. With the blocking
       of the owed flags replaced by a constant (mutation row M44) it stopped
       at time 161 on ``a_not_below_owed`` of ``fa_alloc_grant_chk`` (north
       output, VC1). Run past its assertion failures, it also tripped
       ``a_miss_bound`` at time 297 (north output, VC1, bank 0 of the south
       input) and at time 299 (north output, VC0, bank 1 of the east input),
       and with assertions off it failed on its own bound, with a south spike
       still waiting after 1,497 south departures on north. On the design it
       passes with a longest wait of 9 south departures against its bound of
       32. North VC1 has room in every cycle of that test, so the misses are
       all lost group contests, and no router test has a held branch whose
       own room comes and goes.
   * - P14
     - The hint of P11 lets a flit waiting to enter leave on the freed credit
       only in the one cycle after the acknowledgement. Take the ring of 2 of
       P11 with one credit, a response waiting at the east input of (2,1) and
       one at (2,0) to turn north, and the mark at the north output of (2,1).
       Its request is served, and the acknowledgement arrives in cycle c. The
       hint lets the east input stage nominate the response in c. In c+1 the
       request of (2,0) arrives, and a spike of another input wins the VC
       round robin of the north output, so no VC2 flit leaves, the freed
       credit is left after the cycle and the request is served on it. The
       mark is back in c+2, (2,1) asks again, and the next window is c+5. A
       spike load that wins the output in every window keeps the response out
       for good, and the handback bound assertion (16 in a row) can trip on a
       legal schedule. The hint also put the ``*_in_mark_ack`` pins on the
       worst path of the slice synthesis.
     - Livelock
     - The credit freed by the acknowledgement is reserved for the entering
       flits of that output. Straight flits and requests cannot take it. The
       output keeps the reservation after a cycle if its mark was released in
       that cycle, or it held the reservation and no entering flit left, and
       if an entering flit other than the one granted in that cycle still
       waits. A request that arrives with the acknowledgement waits only if
       the freed credit was reserved. The hint is removed. While entering
       flits wait at an output, its mark is released at most once before one
       of them leaves there (a handback bound of 1 per output).

       An independent review of the first text of this change found three
       faults, fixed in the specification, the architecture and the model
       before the RTL was built. The two documents disagreed on a release in
       the cycle in which an entering flit leaves on another credit. In a
       ring of 2 with two credits, where the local and east inputs of (2,1)
       both have a VC2 head for north, the acknowledgement reached the north
       output in the cycle in which the local head was granted on the
       unmarked credit. The architecture and the model did not reserve the
       freed credit, a spike could win the output in the next cycle, the
       request of (2,0) took the credit, and the mark of (2,1) was released a
       second time while the east head waited. The reservation now counts
       every entering flit other than the one granted in the cycle, which the
       output stage supplies, and the model has two entering inputs per
       output. Its ``send_clears`` variant, with the old rule, exceeds the
       bound. Second, the specification said that a request arriving with the
       acknowledgement always waits. With nothing waiting to enter (the
       entering input disabled meanwhile) that request would wait for a
       credit the output does not have, and the downstream flit would hang in
       an idle ring. Such a request is now served on the freed credit in the
       same cycle, and the serving rule leaves a reserved credit alone. Third,
       the model sent both messages from one neighbour, which cannot serve and
       ask in the same cycle, so an acknowledgement and a request never
       reached an output together. The ``slow_ack`` variant delays the
       acknowledgement by one cycle and must pass.
     - ``make model`` (``vc2_handoff`` with one and two credits and with the
       slow acknowledgement, and its variants without the reservation, with and
       without the hint, and with the reservation ended by any entering send,
       must exceed the handback bound), ``router.vc2_entry_saturated`` and
       ``torus.vc2_entry_saturated`` (rings of 2 and 3 with one VC2 credit, VC2
       flits entering at every tile while every spike VC of those outputs is
       saturated, long enough for many handoffs, every remote access
       completing), ``router.vc2_reserve_cases`` (an acknowledgement with a
       request, the mark beside a reserved credit, a reservation ended by an
       input disable, and a straight flit kept off a reserved credit, each
       checked at the ports), and the reservation and handback bound
       assertions of ``fa_output_port_chk``. Both saturation tests pass. Their spike VCs
       have one credit, so their links are made longer than an idle
       neighbour's return of 3 cycles, at which a busy VC has its credit out
       in exactly 50% of the cycles. The model leaves
       out rings of 3, links longer than one cycle apart from the slow
       acknowledgement, and any wait of a flit leaving the ring, which it lets
       leave at once.
   * - P15
     - The input stage kept a pair per spike pool at the local output, while
       the output stage there has one spike group with one requester per
       bank. A grant of the bank's VC1-pool slot cleared its owed flag and
       dropped it below the others, and its held VC0-pool slot got no credit
       for it. West bank 0 holds slot 0 (VC0 pool, local branch only) and
       sends a steady stream of VC1-pool spikes to local, east bank 0 sends a
       spike to local in every cycle, and the ejection queue always has room.
       The output settles into a period of two cycles. East wins the cycles in
       which slot 0 is nominated, a loss to a requester above that makes
       nobody owed, west wins the others with a VC1-pool slot, and slot 0
       never leaves. The review also found five faults in the argument of
       "Progress bound". A nomination kept out by an armed owed requester
       above was not counted, so N = 18,240 did not follow as written. A
       nomination that meets a token or marker was not counted either, which
       costs a spike branch at most three tokens but gives no bound for VC2.
       A reservation takes a straight VC2 flit's room without a send, and
       nothing bounded that flit's wait. The specification said that a
       response never waits behind requests, but an owed request with queue
       room keeps it waiting. The VC2 count starts only when the flit is the
       head of its pool, which the text did not say.
     - Starvation and wording
     - At the local output the input stage uses the groups of the output
       stage, both spike pools in one and VC2 in the other, so M counts two
       pairs there (54 in the shipped build, 30 in the reduced one). The
       argument now counts the kept-out nominations as J windows per hold,
       N = G (K + J + 2) M (31,536 at a torus output and 30,672 at the local
       output in the shipped build), and adds the cost of the tokens and the
       marker that a spike branch can meet. No bound follows for a VC2
       branch at any output, and the argument gives the schedules in which
       one waits without limit (architecture, "Progress bound"). A figure
       first given for VC2 at the local output left out the markers that
       meet a nomination of the head, which nothing limits, so it is now
       one of those open cases. The response rule of the specification is
       corrected.
     - An allocator-only probe with the schedule above never released slot 0
       on the tree before the fix, and ``a_progress_bound`` of
       ``fa_alloc_in_chk`` fired at about cycle 18,244. ``a_miss_bound``
       stayed silent, because its count restarts on any grant to the bank in
       the group. With the fix slot 0 left at cycle 17. The schedule is the
       test ``mc_alloc.local_pool_starvation`` of the allocator testbench.
   * - P16
     - With one initial credit a flit that waits for a credit must be on the
       link three cycles after the pulse when the condition of "Torus links"
       in the specification holds. The local input of (1,1) sends
       spikes of a tree to east only, and the neighbour returns each credit
       three cycles after the flit. In the cycle of a grant the input stage
       still sees the old count, so the other bank nominates its slot for
       east, misses and holds it, and its held nomination in the cycle of the
       next grant makes it owed. When the credit comes back the entry order
       gives east to the first bank, whose nomination the owed bank keeps out,
       and from the third spike on each leaves four cycles after its pulse.
     - Lost throughput on one-credit links
     - Each output stage sends every input, per bank and spike group, whether
       the input's other bank is owed there and above it (``keep``), and the
       input stage leaves that group out of the bank's candidates unless the
       other bank's nomination at the output names it (architecture, "Input
       stage"). The rule removes the kept branch from every nomination. A
       bank takes the pairs of its held spike groups first, because with
       multicast slots that cross between two one-credit outputs an owed bank
       could otherwise take its pair at the other output in the cycle in
       which its group's room came back, and a clash of a held slot with one
       that is not held could leave the held slot's other output without a
       nomination. Outside that condition the rules can still delay a
       waiting flit, for instance by a clash that first pairs do not settle
       (architecture, "Input stage", and README, "Known issues"). A pair that
       a first pair passes over
       goes ahead of the first pairs until its next nomination, so fact 1 of
       the progress bound grows by one cycle and fact 5 by one grant between
       two nominations of the pair. The bound gains a fifth fact for the
       cycles left out, and N grows to 1,301,468 at a torus output. A rule
       that gave the clash to the bank the output stage serves first was
       dropped, because it left the lost cycle where the banks' top pairs
       cross and broke the step fact of ``formal-progress-in``.
     - ``router.one_credit_loop`` (four cases), ``router.one_credit_cross``
       (multicast trees to east and north, three cases), ``a_keep_sound``,
       ``a_keep_obeyed`` and ``a_sibling_foreseen`` of
       ``fa_alloc_grant_chk`` and ``a_first_taken`` and ``a_passed_top`` of
       ``fa_alloc_in_chk`` in every simulation, ``formal-progress-in`` with
       ``keep`` free and the passed mark in its measure

Formal proofs
-------------

``make formal`` runs five proofs with SymbiYosys on the
router built with the east, west and local ports, 2 slots per VC and a 4-word
route table (see "Build options" in the interface specification). At this size
the slot memory banks are behavioural arrays with the timing of the macro. Each
property is also written as concurrent assertions in the bound checkers, so
every test checks it at full size. The harness holds the configuration at
symbolic legal values from reset on: position, ring width (1 to 256, height 1),
port enables and output credits (1 to 8). The outputs of the management unit
are cut, so route table commands, management flits toward the local input and
the responder's room are free in every cycle. The management unit itself is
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

The router proofs follow one symbolic slot of one symbolic input, so they hold
for every slot without enumerating the pool.
Further assertions in the harness are proved together with each property and
make it inductive: the slot state, the arrival-order queue, the age matrix and
the route stage agree, a management flit has one branch and a spike never
turns back, the header sideband of every occupied slot holds the
top bits of its word in the slot memory, and a registered nomination names a
slot of its own bank, carries that slot's word and names only branches that
are still pending or that were granted to the slot in the previous cycle.

With the two-stage allocation the properties follow the flit through the
pipeline. The tracked flit is compared with its word in the slot memory (bank
``slot % 2``, word ``slot / 2``) and with its header in the sideband. A branch
departs in the cycle an output stage grants the slot's nomination of the cycle
before, and the input stage's departures must be exactly the outputs that grant
a nomination of the tracked slot. A repeated nomination of a slot whose last
branches have just left is thus a duplicate if any output grants it. The flit
an output sends is the word read from the slot memory at the nomination. A
nominated branch stays pending until it is granted, so for the flush property
it waits like any other branch.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Proof
     - Property
     - Method and result
   * - ``formal-loss``
     - A flit written into a slot leaves once on every output its route result
       names, with the branch's VC, and is on the link in the next cycle. It
       leaves exactly on the outputs that grant a nomination of its slot, and
       the flit sent, or pushed into the ejection queue or the management
       unit, is the written one. The slot is freed exactly when no branch is
       left. A result frees a slot only for an absorbed token or a counted
       drop, and a branch removed by a port disable is counted.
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
       while a routed spike of parity p has a branch there, nominated or not.
       The parity is taken from the spike's word in the slot memory. Route
       results come in arrival order, so a token sets its flag only after
       every flit that arrived before it on its input is routed.
     - k-induction, depth 6, full proof
   * - ``formal-progress-in``
     - One input stage of the reduced build (the local input, 2 slots per VC)
       with free room and free grants of its nominated branches, and route
       results held by the input port's rules. For a symbolic bank and
       (output, group) pair, the live pairs above it and the other bank's
       entries above the entries of those pairs never gain a member until the
       pair is nominated, and each cycle with a candidate that does not
       nominate it removes a member or marks the pair passed, which happens
       once. With at most 8 pairs and 27 entries the pair is nominated within
       M = 37 of those cycles. The harness treats all nine pairs as live, the
       local output's unused third pair included, so its 37 is looser than
       the M = 31 of the reduced build
       (architecture, "Progress bound"). A held slot is
       pending at its output and in its group, it is the only slot of its
       bank that offers a branch in that group, and its hold lasts until the
       branch departs. The arbiter orders stay total.
     - k-induction (smtbmc yices), depth 2, full proof in 26 s with two
       proofs run side by side. The count of cycles itself is left to the
       counting step above, because a summed measure did not close in 15
       minutes. The checker's ``a_pair_bound`` asserts the count in
       simulation.
   * - ``formal-progress-out``
     - The east, west and local output stages of the reduced build with free
       nominations. No group is granted to a requester below an armed owed
       requester with room, only an owed requester is armed, and only a
       requester that can ask at the output is owed. In the groups whose
       requesters all have room in the same cycles (VC0 and VC1 of a torus
       output, spikes at the local output) a held nomination misses fewer
       than K times before it is granted, K = 20 at a torus output and 21 at
       the local output. The arbiter orders stay total.
     - k-induction (smtbmc yices), depth 4, full proof in 22 s with two
       proofs run side by side. The VC2 group has no miss count, because its
       straight and entering requesters have room in different cycles.

The two progress harnesses drive one stage each and hold its free inputs to
the rules below. ``formal-progress-in`` runs the input stage of the local input
with its port enabled, and keeps the pending branches of the slots itself:

* A slot without branches may take any route result to east, west and local,
  and a spike slot any VC1 choice. A slot with branches keeps them, with their
  VCs, until each departs, and a departed branch is gone in the next cycle.
* A VC2 slot holds at most one branch, as a management flit has one, and only
  one VC2 slot (the head) shows its branch at a time.
* The room of east, west and local (credits, entering room, ejection and
  responder queue room), the type of the VC2 head and the grant marks are
  free in every cycle.
* An output grants only a branch that a registered nomination of the stage
  names in that cycle, and whether it grants is free.

``formal-progress-out`` runs the east, west and local output stages on free
nominations of the east, west and local inputs:

* The two banks of an input nominate disjoint outputs, and a torus input never
  nominates its own output. The local input may nominate the local output.
* A nomination is held only for an output it names. A held nomination names
  the held slot of its input, bank and output, which is symbolic and constant
  from reset on.
* Credits, entering room, queue room, the tokens of every output and the
  enables of east and west are free in every cycle. An output whose last VC2
  credit is the mark (``mark_last``) shows a VC2 credit.

Both harnesses assert reset in the first cycle only. An earlier harness of
both stages, with round-robin arbiters, found a schedule of three cycles in
which a waiting slot could be passed over for ever. That case led to the
arbiters of P12, and the harness was removed.

``make formal`` also runs ``formal-cover``, which must reach a spike on east
VC0, a management flit on west, a token on a torus output, a release marker, a
slot leaving on a torus output and the local output together, a credit return,
an east VC0 counter at zero and two departures of one input in one cycle. All
are reached within 6 cycles of reset, so the assumptions of the router harness
leave the proved traffic possible. The progress harnesses have no cover task.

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
     - ``fa_alloc_grant``: the output stages no longer ignore a nomination of
       the slot they granted in the previous cycle (the condition
       ``!(last_valid_q && last_req_q[r] && slot[r] == last_slot_q)`` of
       ``fresh`` replaced by ``1'b1``). The repeated nomination of a slot whose
       last branches have just left is granted again, and the freed slot
       departs a second time. Failed in step 6.
   * - ``formal-credit``
     - ``fa_output_port``: VC0 and VC1 always report a credit
       (``assign out.cred_avail[v] = 1'b1;`` for the spike VCs), and a flit
       was sent on a VC without one. Failed in step 6.
   * - ``formal-flush``
     - ``fa_input_port``: the flush view reads the parity of the header
       sideband inverted (``if (head_q[s][HeadParity] != par[0])``), so the
       flush unit counts each waiting spike under the other parity, and a
       release marker left while a spike of its parity waited for the local
       output. Failed in step 7.
   * - ``formal-progress-in``
     - ``fa_alloc_in``: bank 0 wins every clash of the banks on one output
       (``lead_bank = 1'b1`` replaced by ``lead_bank = 1'b0``). A tracked
       pair of bank 1 at west lost a clash while its entry was above bank 0's,
       so no pair or entry above it dropped, and ``a_step_taken`` failed in
       step 4 of a run of depth 10.
   * - ``formal-progress-out``
     - ``fa_alloc_grant``: an armed owed requester no longer blocks the
       requesters below it (``assign blocked[g][r] = 1'b0;``). The local
       output granted a requester below an armed owed requester with room,
       and the assertion on kept-out requesters failed in step 4 of a run of
       depth 20.
