Design review
=============

The router plan was reviewed before design work by reviewers who had no part
in it and worked from the requirements and the plan alone. They worked
concrete cases through it and reported faults they could show. A second
review of the plan added five more cases, and our own review of the
specification while writing the flush rules found one more. Each row gives
the failing case, its severity, what was changed, and the test or run that
covers it. Test names are ``bench.test`` as listed in ``dv/tests.list``.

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
       assertions in ``fa_output_port_chk``
   * - R2
     - A spike departs in the cycle its token is absorbed, so two slots of one
       VC free in one cycle while the credit wire carries one pulse. A credit
       is lost every step and the link stops.
     - Deadlock
     - A return counter per VC sends one pulse per cycle while non-zero.
     - ``router.token_follows_spike`` with 1 and 8 initial credits, peer
       credit conservation checks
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
       ahead if it does not fit, keeping the three-cycle hop.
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
       must stop)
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
     - ``mc_alloc.starvation_case``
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
       broken rule is not run.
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
       and 2x2). After the rejoin, every enabled link VC must have all its
       credits out at once at least once in steps t+1 to t+3, so a credit lost
       in the reset or the rejoin fails the test, and a gained one fails the
       credit check of every send. To fill every VC, the ejection of half the
       tiles, as on a checkerboard, is held for 600 cycles at the start of
       steps t+1 and t+2, and that of the other half at the start of step t+3.
