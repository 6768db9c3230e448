// Input stage of the allocator for one input. In cycle 1 each slot memory bank
// takes its least recently nominated (output, group) pair with a candidate,
// held spike groups first, and nominates a slot of that group with every
// branch that has room. When both banks take one output, an arbiter of that
// output over the entries of both banks decides, and the other bank takes its
// next pair. The outcome, a cycle later, starts or ends a missed slot's hold.

module fa_alloc_in
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input logic             clk,
    input logic             rst_n,
          fa_slot_if.alloc  slot,
          fa_nom_if.stage   nom,
          fa_grant_if.stage grant[NumPorts],
          fa_out_if.hint    out  [NumTorus],
          fa_ej_if.hint     ej,
          fa_mq_if.hint     mq
);

  // verilator lint_off VARHIDDEN
  localparam int unsigned NumSlots = NumVcs * SlotsPerVc;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  // verilator lint_on VARHIDDEN
  localparam int unsigned BankSlots = NumSlots / NumBanks;
  localparam int unsigned BankIdxWidth = SlotWidth - 1;
  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;

  localparam int unsigned VecWidth = BankSlots;
  localparam int unsigned NumPairs = NumPorts * NumVcs;
  localparam int unsigned NumEntries = NumBanks * NumVcs;

  typedef logic [VecWidth-1:0] vec_t;
  typedef logic [NumPairs-1:0] pair_vec_t;
  typedef logic [NumEntries-1:0] entry_vec_t;
  typedef logic [BankSlots-1:0] bank_vec_t;
  typedef logic [NumPorts-1:0] port_vec_t;
  typedef logic [NumTorus-1:0][VcWidth-1:0] torus_vc_t;

  // Bit k is the OR of bits 0 to k, built as a log-depth prefix tree
  function automatic vec_t prefix_or(input vec_t value);
    vec_t result;
    result = value;
    for (int shift = 1; shift < VecWidth; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic vec_t first_one(input vec_t value);
    return value & ~prefix_or(value << 1);
  endfunction

  // A pointer is kept as a mask of the positions at or above it
  function automatic vec_t rr_pick(input vec_t request, input vec_t mask);
    vec_t upper;
    upper = request & mask;
    return (upper != '0) ? first_one(upper) : first_one(request);
  endfunction

  function automatic vec_t mask_after(input vec_t onehot);
    return prefix_or(onehot << 1);
  endfunction

  // Winner of a least-recently-used order, read from its arbiter
  function automatic pair_vec_t top_pick(input pair_vec_t request,
                                         input logic [NumPairs-1:0][NumPairs-1:0] above);
    pair_vec_t result;
    for (int p = 0; p < NumPairs; p++) begin
      logic beaten;
      beaten = 1'b0;
      for (int q = 0; q < NumPairs; q++) begin
        beaten = beaten || (request[q] && above[q][p]);
      end
      result[p] = request[p] && !beaten;
    end
    return result;
  endfunction

  // Slot s of bank b sits at bank position s / 2
  function automatic int unsigned slot_of(input int unsigned bank, input int unsigned position);
    return 2 * position + bank;
  endfunction

  function automatic logic [VcWidth-1:0] pool_of(input int unsigned slot_num);
    if (slot_num >= Vc2Base) begin
      return VcWidth'(Vc2);
    end else if (slot_num >= SlotsPerVc) begin
      return VcWidth'(Vc1);
    end else begin
      return VcWidth'(Vc0);
    end
  endfunction

  function automatic logic [VcWidth-1:0] local_group_of(input int unsigned slot_num);
    return (slot_num >= Vc2Base) ? VcWidth'(Vc2) : VcWidth'(Vc0);
  endfunction

  // Interface copies
  logic      [NumSlots-1:0][NumPorts-1:0] pend;
  // verilator lint_off UNUSEDSIGNAL
  // The VC2 pool has no VC1 flags, the straight output needs no credit for
  // an entering flit, and the local input has no straight output, so it
  // needs no VC2 credit and sees no mark
  logic      [NumSlots-1:0][NumTorus-1:0] vc1;
  logic      [NumTorus-1:0][  NumVcs-1:0] cred_avail;
  logic      [NumTorus-1:0]               cred_nonmark;
  port_vec_t                              grant_mark;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   vc2_resp;
  logic                                   port_on;
  logic                                   ej_room;
  logic                                   mq_room;
  port_vec_t                              granted;
  logic      [NumPorts-1:0][NumBanks-1:0][Vc1:Vc0] keep;

  assign pend     = slot.pend;
  assign vc1      = slot.vc1;
  assign vc2_resp = slot.vc2_resp;
  assign port_on  = slot.port_on;
  assign ej_room  = ej.room;
  assign mq_room  = mq.room;

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    assign cred_avail[o]   = out[o].cred_avail;
    assign cred_nonmark[o] = out[o].cred_nonmark;
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_grant
    assign granted[o]    = grant[o].grant[PortId];
    assign grant_mark[o] = grant[o].mark;
    assign keep[o]       = grant[o].keep[PortId];
  end

  // Room of a VC2 branch per output
  port_vec_t vc2_room;

  for (genvar o = 0; o < NumTorus; o++) begin : g_vc2_room
    if (mgmt_continues(PortWidth'(PortId), PortWidth'(o))) begin : g_straight
      assign vc2_room[o] = cred_avail[o][Vc2];
    end else begin : g_enter
      assign vc2_room[o] = cred_nonmark[o];
    end
  end

  assign vc2_room[PortLocal] = vc2_resp || mq_room;

  // Branch VCs and candidate branches per slot
  logic      [NumSlots-1:0][NumPorts-1:0] cand;
  torus_vc_t                              branch_vc[NumSlots];

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    if (s >= Vc2Base) begin : g_vc2
      assign cand[s] = pend[s] & vc2_room;
      for (genvar o = 0; o < NumTorus; o++) begin : g_vc
        assign branch_vc[s][o] = VcWidth'(Vc2);
      end
    end else begin : g_spike
      for (genvar o = 0; o < NumTorus; o++) begin : g_torus
        assign cand[s][o] = pend[s][o] && (vc1[s][o] ? cred_avail[o][Vc1] : cred_avail[o][Vc0]);
        assign branch_vc[s][o] = {1'b0, vc1[s][o]};
      end
      assign cand[s][PortLocal] = pend[s][PortLocal] && ej_room;
    end
  end

  // Hold state and slot pointers per bank, output and group. The pointer is a
  // mask of the positions at or above it.
  typedef logic [NumVcs-1:0] vc_vec_t;

  logic      [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] hold_q;
  bank_vec_t                                          held_pick_q[NumBanks][NumPorts][NumVcs];
  bank_vec_t                                          ptr_mask_q [NumBanks][NumPorts][NumVcs];

  // Group of every branch: the branch VC at a torus output, and at the local
  // output the groups of its output stage. Both spike pools share group 0
  // there, because the local output has one spike group. With a pair per pool
  // a grant of one pool's slot ended the owed flag of the bank while its held
  // slot of the other pool still waited.
  logic      [NumSlots-1:0][NumPorts-1:0][NumVcs-1:0] in_group;

  for (genvar s = 0; s < NumSlots; s++) begin : g_group
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        if (o == PortLocal) begin : g_local
          assign in_group[s][o][v] = (local_group_of(s) == VcWidth'(v));
        end else begin : g_torus
          assign in_group[s][o][v] = (branch_vc[s][o] == VcWidth'(v));
        end
      end
    end
  end

  // A held slot is the only candidate of its group, also for nominations of
  // other pairs, so no other slot of the bank takes the group's grant. A
  // spike group that the output keeps from the bank for its owed sibling
  // offers nothing.
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] left_out;
  logic [NumSlots-1:0][NumPorts-1:0]              offer;

  for (genvar s = 0; s < NumSlots; s++) begin : g_offer
    localparam int unsigned B = s % NumBanks;
    localparam int unsigned K = s / NumBanks;

    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      logic [NumVcs-1:0] kept_off;

      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign kept_off[v] = in_group[s][o][v] &&
            ((hold_q[B][o][v] && !held_pick_q[B][o][v][K]) || left_out[B][o][v]);
      end

      assign offer[s][o] = cand[s][o] && (kept_off == '0);
    end
  end

  // Per pair and bank: the group's column, its slot and that slot's branches.
  // These do not depend on the chosen pair, so they all run in parallel.
  bank_vec_t column     [NumBanks] [NumPairs];
  bank_vec_t pick       [NumBanks] [NumPairs];
  port_vec_t pick_branch[NumBanks] [NumPairs];
  pair_vec_t pair_has   [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_pick
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        localparam int unsigned P = o * NumVcs + v;

        for (genvar k = 0; k < BankSlots; k++) begin : g_position
          assign column[b][P][k] = offer[slot_of(b, k)][o] && in_group[slot_of(b, k)][o][v];
        end

        assign pair_has[b][P] = (column[b][P] != '0);
        assign pick[b][P] = bank_vec_t'(rr_pick(vec_t'(column[b][P]), vec_t'(ptr_mask_q[b][o][v])));

        always_comb begin
          pick_branch[b][P] = '0;
          for (int k = 0; k < BankSlots; k++) begin
            pick_branch[b][P] |= offer[slot_of(b, k)] & {NumPorts{pick[b][P][k]}};
          end
        end
      end
    end
  end

  // Pair arbiters. The pairs of held spike groups go ahead of the bank's
  // other pairs, because an owed bank holds a slot and its sibling is left
  // out for it, and because a held slot may have no other way out in a clash.
  // The pairs passed over that way go ahead of them until their own
  // nomination, so that no pair is passed over twice.
  logic      [NumPairs-1:0][NumPairs-1:0] pair_above   [NumBanks];
  logic      [NumPairs-1:0][NumPairs-1:0] order_above  [NumBanks];
  pair_vec_t                              first        [NumBanks];
  pair_vec_t                              passed_q     [NumBanks];
  pair_vec_t                              pair_request [NumBanks];
  pair_vec_t                              chosen_pair  [NumBanks];
  // verilator lint_off UNUSEDSIGNAL
  // The arbiter only keeps the order, the choice is made here
  pair_vec_t                              arb_grant    [NumBanks];
  // verilator lint_on UNUSEDSIGNAL
  logic      [NumBanks-1:0]               chosen_valid;
  pair_vec_t                              top          [NumBanks];
  port_vec_t                              top_out      [NumBanks];
  port_vec_t                              top_branch   [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_top
    for (genvar o = 0; o < NumPorts; o++) begin : g_first
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        if (v == Vc2 || (o == PortLocal && v != Vc0)) begin : g_open
          assign first[b][o*NumVcs+v] = 1'b0;
        end else begin : g_spike
          assign first[b][o*NumVcs+v] = hold_q[b][o][v];
        end
      end
    end

    // Passed pairs, then first pairs, then the rest, each in arbiter order
    always_comb begin
      for (int q = 0; q < NumPairs; q++) begin
        for (int p = 0; p < NumPairs; p++) begin
          logic first_q;
          logic first_p;
          first_q = first[b][q] && !passed_q[b][q];
          first_p = first[b][p] && !passed_q[b][p];
          if (passed_q[b][q] != passed_q[b][p]) begin
            order_above[b][q][p] = passed_q[b][q];
          end else if (first_q != first_p) begin
            order_above[b][q][p] = first_q;
          end else begin
            order_above[b][q][p] = pair_above[b][q][p];
          end
        end
      end
    end

    assign top[b] = top_pick(pair_has[b], order_above[b]);

    always_comb begin
      top_out[b]    = '0;
      top_branch[b] = '0;
      for (int p = 0; p < NumPairs; p++) begin
        top_out[b][p/NumVcs] |= top[b][p];
        top_branch[b] |= pick_branch[b][p] & {NumPorts{top[b][p]}};
      end
    end

    assign chosen_pair[b] = top_pick(pair_request[b], order_above[b]);

    fa_lru_arb #(
        .N(NumPairs)
    ) u_pair_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(chosen_pair[b]),
        .move   (chosen_valid[b]),
        .grant  (arb_grant[b]),
        .above  (pair_above[b])
    );

    // A first pair on top, or chosen after a lost clash, that has a
    // candidate pair above it in the arbiter's order passes over every pair
    // above it there. The nomination's clear wins over a mark.
    pair_vec_t pass_mark;

    always_comb begin
      pass_mark = '0;
      for (int p = 0; p < NumPairs; p++) begin
        pair_vec_t above_pair;
        for (int q = 0; q < NumPairs; q++) begin
          above_pair[q] = pair_above[b][q][p];
        end
        if ((top[b][p] || chosen_pair[b][p]) && first[b][p] && !passed_q[b][p] &&
            (pair_has[b] & above_pair) != '0) begin
          pass_mark |= above_pair;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        passed_q[b] <= '0;
      end else begin
        passed_q[b] <= (passed_q[b] | pass_mark) & ~(chosen_pair[b] & {NumPairs{chosen_valid[b]}});
      end
    end
  end

  // Clash of the banks on one output. The entry of bank b and group v is
  // b * NumVcs + v in the output's arbiter.
  logic      [NumEntries-1:0][NumEntries-1:0] entry_above    [NumPorts];
  logic                                       clash;
  logic                                       lead_bank;
  port_vec_t                                  lead_branch;
  port_vec_t                                  lead_pairs_out;
  pair_vec_t                                  trail_shut;

  assign clash = (top_out[0] & top_out[1]) != '0;

  always_comb begin
    lead_bank = 1'b0;
    for (int o = 0; o < NumPorts; o++) begin
      for (int v0 = 0; v0 < NumVcs; v0++) begin
        for (int v1 = 0; v1 < NumVcs; v1++) begin
          if (top[0][o*NumVcs+v0] && top[1][o*NumVcs+v1] && entry_above[o][NumVcs+v1][v0]) begin
            lead_bank = 1'b1;
          end
        end
      end
    end
  end

  // Without a clash bank 0 leaves bank 1's output alone
  assign lead_branch = lead_bank ? top_branch[1] : (top_branch[0] & ~(top_out[1] & {NumPorts{!clash}}));
  assign lead_pairs_out = lead_branch;

  always_comb begin
    for (int p = 0; p < NumPairs; p++) begin
      trail_shut[p] = lead_pairs_out[p/NumVcs];
    end
  end

  assign pair_request[0] = lead_bank ? (pair_has[0] & ~trail_shut) : pair_has[0];
  assign pair_request[1] = lead_bank ? pair_has[1] : (pair_has[1] & ~trail_shut);

  // The chosen slot of each bank
  port_vec_t                               chosen_branch[NumBanks];
  port_vec_t                               chosen_out   [NumBanks];
  bank_vec_t                               chosen_pick  [NumBanks];
  logic      [NumBanks-1:0][SlotWidth-1:0] chosen_slot;
  torus_vc_t                               chosen_vc    [NumBanks];
  logic      [NumBanks-1:0][  VcWidth-1:0] chosen_pool;
  port_vec_t                               chosen_held  [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_chosen
    logic      [BankIdxWidth-1:0] position;
    port_vec_t                    branch_all;

    always_comb begin
      chosen_pick[b] = '0;
      chosen_out[b]  = '0;
      branch_all     = '0;
      for (int p = 0; p < NumPairs; p++) begin
        chosen_pick[b] |= pick[b][p] & {BankSlots{chosen_pair[b][p]}};
        chosen_out[b][p/NumVcs] |= chosen_pair[b][p];
        branch_all |= pick_branch[b][p] & {NumPorts{chosen_pair[b][p]}};
      end
    end

    if (b == 0) begin : g_bank0
      assign chosen_branch[b] = lead_bank ? (branch_all & ~lead_branch) : lead_branch;
    end else begin : g_bank1
      assign chosen_branch[b] = lead_bank ? lead_branch : (branch_all & ~lead_branch);
    end

    assign chosen_valid[b] = port_on && (chosen_pair[b] != '0);

    // One-hot to binary, one OR tree per index bit
    always_comb begin
      position = '0;
      for (int k = 0; k < BankSlots; k++) begin
        position |= BankIdxWidth'(k) & {BankIdxWidth{chosen_pick[b][k]}};
      end
    end

    assign chosen_slot[b] = {position, 1'(b)};

    always_comb begin
      chosen_vc[b]   = '0;
      chosen_pool[b] = '0;
      for (int k = 0; k < BankSlots; k++) begin
        chosen_vc[b] |= branch_vc[slot_of(b, k)] & {(NumTorus * VcWidth) {chosen_pick[b][k]}};
        chosen_pool[b] |= pool_of(slot_of(b, k)) & {VcWidth{chosen_pick[b][k]}};
      end
    end

    // Outputs whose group holds the chosen slot. Any other slot of a held
    // group offers no branch there, so a held group on a branch means ours.
    always_comb begin
      chosen_held[b] = '0;
      for (int o = 0; o < NumPorts; o++) begin
        for (int k = 0; k < BankSlots; k++) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (chosen_pick[b][k] && in_group[slot_of(b, k)][o][v] && hold_q[b][o][v]) begin
              chosen_held[b][o] = chosen_branch[b][o];
            end
          end
        end
      end
    end

    assign slot.rd_valid[b] = chosen_valid[b];
    assign slot.rd_slot[b]  = chosen_slot[b];
  end

  // Output arbiters over the entries of both banks. The nominations name
  // disjoint outputs, so each arbiter moves for one entry at most.
  for (genvar o = 0; o < NumPorts; o++) begin : g_entry
    entry_vec_t entry_request;
    // The request is the moving entry itself
    // verilator lint_off UNUSEDSIGNAL
    entry_vec_t entry_grant;
    // verilator lint_on UNUSEDSIGNAL

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign entry_request[b*NumVcs+v] = chosen_valid[b] && chosen_pair[b][o*NumVcs+v];
      end
    end

    fa_lru_arb #(
        .N(NumEntries)
    ) u_entry_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(entry_request),
        .move   (entry_request != '0),
        .grant  (entry_grant),
        .above  (entry_above[o])
    );
  end

  // Nomination registers
  logic      [NumBanks-1:0]                valid_q;
  logic      [NumBanks-1:0][SlotWidth-1:0] slot_q;
  bank_vec_t                               pick_q  [NumBanks];
  pair_vec_t                               pair_q  [NumBanks];
  port_vec_t                               branch_q[NumBanks];
  torus_vc_t                               vc_q    [NumBanks];
  logic      [NumBanks-1:0][  VcWidth-1:0] pool_q;
  logic      [NumBanks-1:0]                resp_q;
  port_vec_t                               held_q  [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_nom_reg
    always_ff @(posedge clk) begin
      if (!rst_n || !port_on) begin
        valid_q[b]  <= 1'b0;
        slot_q[b]   <= '0;
        pick_q[b]   <= '0;
        pair_q[b]   <= '0;
        branch_q[b] <= '0;
        vc_q[b]     <= '0;
        pool_q[b]   <= '0;
        resp_q[b]   <= 1'b0;
        held_q[b]   <= '0;
      end else begin
        valid_q[b]  <= chosen_valid[b];
        slot_q[b]   <= chosen_slot[b];
        pick_q[b]   <= chosen_pick[b];
        pair_q[b]   <= chosen_pair[b];
        branch_q[b] <= chosen_branch[b];
        vc_q[b]     <= chosen_vc[b];
        pool_q[b]   <= chosen_pool[b];
        resp_q[b]   <= vc2_resp && (chosen_pool[b] == VcWidth'(Vc2));
        held_q[b]   <= chosen_held[b];
      end
    end

    assign nom.valid[b]  = valid_q[b] && port_on;
    assign nom.slot[b]   = slot_q[b];
    assign nom.branch[b] = branch_q[b];
    assign nom.vc[b]     = vc_q[b];
    assign nom.pool[b]   = pool_q[b];
    assign nom.resp[b]   = resp_q[b];
    assign nom.held[b]   = held_q[b] & {NumPorts{port_on}};
  end

  // Departures. The two nominations name disjoint outputs, so each grant
  // belongs to exactly one bank.
  logic [NumBanks-1:0]               live;
  logic [NumBanks-1:0][NumPorts-1:0] depart;

  for (genvar b = 0; b < NumBanks; b++) begin : g_depart
    assign live[b]   = valid_q[b] && port_on;
    assign depart[b] = granted & branch_q[b] & {NumPorts{live[b]}};

    assign slot.depart[b]    = depart[b];
    assign slot.sel_valid[b] = (depart[b] != '0);
    assign slot.sel_slot[b]  = slot_q[b];
  end

  // Holds and pointers. A miss of the chosen pair's output holds the slot if
  // the branch is still pending and the group holds none. A branch granted by
  // the slot's previous nomination is no longer pending, so a repeated
  // nomination that its output ignores starts nothing. The hold ends when the
  // held branch leaves or is gone, and the pointer then goes on from just past
  // the held slot, where a hold start puts it.
  for (genvar b = 0; b < NumBanks; b++) begin : g_hold
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        localparam int unsigned P = o * NumVcs + v;

        logic missed;
        logic held_pend;
        logic held_left;
        logic nominated;

        assign missed = live[b] && pair_q[b][P] && !depart[b][o] && pend[slot_q[b]][o];

        always_comb begin
          held_pend = 1'b0;
          for (int k = 0; k < BankSlots; k++) begin
            held_pend |= held_pick_q[b][o][v][k] && pend[slot_of(b, k)][o];
          end
        end

        assign held_left = !held_pend || (depart[b][o] && pick_q[b] == held_pick_q[b][o][v]);
        assign nominated = chosen_valid[b] && chosen_pair[b][P];

        always_ff @(posedge clk) begin
          if (!rst_n || !port_on) begin
            hold_q[b][o][v]      <= 1'b0;
            held_pick_q[b][o][v] <= '0;
          end else if (hold_q[b][o][v]) begin
            if (held_left) hold_q[b][o][v] <= 1'b0;
          end else if (missed) begin
            hold_q[b][o][v]      <= 1'b1;
            held_pick_q[b][o][v] <= pick_q[b];
          end
        end

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            ptr_mask_q[b][o][v] <= '0;
          end else if (missed && !hold_q[b][o][v]) begin
            ptr_mask_q[b][o][v] <= bank_vec_t'(mask_after(vec_t'(pick_q[b])));
          end else if (nominated) begin
            ptr_mask_q[b][o][v] <= bank_vec_t'(mask_after(vec_t'(chosen_pick[b])));
          end
        end
      end
    end
  end

  // Spike groups left out for the owed sibling. The sibling's nomination at
  // the output may be granted in this cycle, which clears its flag, so a
  // group that it names stays open.
  for (genvar b = 0; b < NumBanks; b++) begin : g_left_out
    localparam int unsigned Sibling = 1 - b;

    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        if (v == Vc2 || (o == PortLocal && v != Vc0)) begin : g_open
          assign left_out[b][o][v] = 1'b0;
        end else begin : g_spike
          logic sibling_named;

          if (o == PortLocal) begin : g_local
            assign sibling_named = live[Sibling] && branch_q[Sibling][o] &&
                pool_q[Sibling] != VcWidth'(Vc2);
          end else begin : g_torus
            assign sibling_named = live[Sibling] && branch_q[Sibling][o] &&
                vc_q[Sibling][o] == VcWidth'(v);
          end

          assign left_out[b][o][v] = keep[o][b][v] && !sibling_named;
        end
      end
    end
  end

  // The straight output took the ring's mark with our VC2 flit
  if (PortId < NumTorus) begin : g_bubble
    localparam int unsigned Straight = int'(opposite_port(PortWidth'(PortId)));

    assign slot.bubble = granted[Straight] && grant_mark[Straight];
  end else begin : g_no_bubble
    assign slot.bubble = 1'b0;
  end

endmodule
