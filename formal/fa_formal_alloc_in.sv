// Progress harness of one input stage of the reduced router, with free room and grants

module fa_formal_alloc_in
  import fa_pkg::*;
#(
    parameter int unsigned PortId = PortLocal,
    parameter int unsigned SlotsPerVc = 2,
    localparam int unsigned NumSlots = fa_pkg::NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned BankSlots = NumSlots / fa_pkg::NumBanks,
    localparam int unsigned NumPairs = fa_pkg::NumPorts * fa_pkg::NumVcs,
    localparam int unsigned NumEntries = fa_pkg::NumBanks * fa_pkg::NumVcs
) (
    input logic clk,

    // Route results, room and grants, all free within the rules below
    input logic [NumSlots-1:0][NumPorts-1:0] route_in,
    input logic [NumSlots-1:0][NumTorus-1:0] vc1_in,
    input logic                              vc2_resp_in,
    input logic [NumTorus-1:0][  NumVcs-1:0] cred_avail_in,
    input logic [NumTorus-1:0]               cred_nonmark_in,
    input logic                              ej_room_in,
    input logic                              mq_room_in,
    input logic [NumPorts-1:0]               grant_in,
    input logic [NumPorts-1:0]               mark_in,
    input logic [NumPorts-1:0][NumBanks-1:0][Vc1:Vc0] keep_in,

    // Tracked bank and pair, held after the first cycle
    input logic                        sym_bank,
    input logic [$clog2(NumPairs)-1:0] sym_pair
);

  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;

  // Outputs of the reduced build
  localparam logic [NumPorts-1:0] Present = NumPorts'(1 << PortEast | 1 << PortWest | 1 << PortLocal);

  // A torus input never routes back to its own output, while local to local is legal
  localparam logic [NumPorts-1:0] UTurn = (PortId < NumTorus) ? NumPorts'(1 << PortId) : '0;

  // Pairs at the outputs of the reduced build
  function automatic logic live_pair(input int unsigned pair);
    return Present[pair/NumVcs];
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Pending branches. A slot without branches may take a route result, and a
  // slot with branches loses exactly those that depart. Only one VC2 slot
  // shows its branch, a management flit has one branch, and a branch VC stays
  // as long as the slot has branches.
  logic [NumSlots-1:0][NumPorts-1:0] pend_q;
  logic [NumSlots-1:0][NumTorus-1:0] vc1_q;
  logic [NumSlots-1:0][NumPorts-1:0] pend;
  logic [NumSlots-1:0][NumTorus-1:0] vc1;
  logic [NumSlots-1:0][NumPorts-1:0] departed;

  fa_slot_if #(.SlotsPerVc(SlotsPerVc)) slot ();
  fa_nom_if #(.SlotsPerVc(SlotsPerVc)) nom ();
  fa_grant_if grant[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_mq_if mq ();

  always_comb begin
    departed = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (slot.sel_valid[b]) departed[slot.sel_slot[b]] |= slot.depart[b];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= '0;
      vc1_q  <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (pend[s] != '0) begin
          pend_q[s] <= pend[s] & ~departed[s];
          vc1_q[s]  <= vc1[s];
        end else begin
          pend_q[s] <= route_in[s] & Present & ~UTurn;
          vc1_q[s]  <= (s < Vc2Base) ? vc1_in[s] : '0;
        end
      end
    end
  end

  assign pend = pend_q;
  assign vc1  = vc1_q;

  logic [SlotsPerVc-1:0] vc2_shown;

  always_comb begin
    for (int k = 0; k < SlotsPerVc; k++) begin
      vc2_shown[k] = (pend[Vc2Base+k] != '0);
      assume ((pend[Vc2Base+k] & (pend[Vc2Base+k] - 1'b1)) == '0);
    end
    assume ((vc2_shown & (vc2_shown - 1'b1)) == '0);
  end

  assign slot.pend     = pend;
  assign slot.vc1      = vc1;
  assign slot.vc2_resp = vc2_resp_in;
  assign slot.port_on  = 1'b1;
  assign nom.flit      = '0;
  assign nom.vc2_wait  = '0;

  // Room is free. A grant comes only for a live nomination's branch.
  logic [NumPorts-1:0] asked;

  assign asked = (nom.valid[0] ? nom.branch[0] : '0) | (nom.valid[1] ? nom.branch[1] : '0);

  always_comb begin
    assume ((grant_in & ~asked) == '0);
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_grant
    always_comb begin
      grant[o].grant         = '0;
      grant[o].grant[PortId] = grant_in[o];
    end
    always_comb begin
      grant[o].keep         = '0;
      grant[o].keep[PortId] = keep_in[o];
    end
    assign grant[o].mark = mark_in[o];
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    assign out[o].cred_avail   = Present[o] ? cred_avail_in[o] : '0;
    assign out[o].cred_nonmark = Present[o] && cred_nonmark_in[o];
    assign out[o].mark_last    = 1'b0;
  end

  assign ej.room = ej_room_in;
  assign mq.room = mq_room_in;

  fa_alloc_in #(
      .PortId    (PortId),
      .SlotsPerVc(SlotsPerVc)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .nom  (nom),
      .grant(grant),
      .out  (out),
      .ej   (ej),
      .mq   (mq)
  );

  // Arbiter orders. Every order is total, and the pairs of outputs that are
  // not present never have a candidate.
  logic [  NumPairs-1:0][  NumPairs-1:0] pair_above [NumBanks];
  logic [NumEntries-1:0][NumEntries-1:0] entry_above[NumPorts];

  for (genvar b = 0; b < NumBanks; b++) begin : g_pair_view
    assign pair_above[b] = u_in.pair_above[b];
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_entry_view
    assign entry_above[o] = u_in.entry_above[o];
  end

  // Pair orders among the live pairs, entry orders at the present outputs
  logic [NumBanks-1:0][NumPairs-1:0][NumPairs-1:0][NumPairs-1:0] pair_broken;
  logic [NumPorts-1:0][NumEntries-1:0][NumEntries-1:0][NumEntries-1:0] entry_broken;
  logic orders_total;

  for (genvar b = 0; b < NumBanks; b++) begin : g_pair_order
    for (genvar i = 0; i < NumPairs; i++) begin : g_i
      for (genvar j = 0; j < NumPairs; j++) begin : g_j
        for (genvar k = 0; k < NumPairs; k++) begin : g_k
          if (live_pair(
                  i
              ) && live_pair(
                  j
              ) && live_pair(
                  k
              ) && i != j && j != k && i != k) begin : g_live
            assign pair_broken[b][i][j][k] =
                (pair_above[b][i][j] == pair_above[b][j][i]) ||
                (pair_above[b][i][j] && pair_above[b][j][k] && !pair_above[b][i][k]);
          end else begin : g_dead
            assign pair_broken[b][i][j][k] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_entry_order
    for (genvar i = 0; i < NumEntries; i++) begin : g_i
      for (genvar j = 0; j < NumEntries; j++) begin : g_j
        for (genvar k = 0; k < NumEntries; k++) begin : g_k
          if (Present[o] && i != j && j != k && i != k) begin : g_live
            assign entry_broken[o][i][j][k] =
                (entry_above[o][i][j] == entry_above[o][j][i]) ||
                (entry_above[o][i][j] && entry_above[o][j][k] && !entry_above[o][i][k]);
          end else begin : g_dead
            assign entry_broken[o][i][j][k] = 1'b0;
          end
        end
      end
    end
  end

  assign orders_total = (pair_broken == '0) && (entry_broken == '0);

  // Passed pairs are a top part of each bank's pair order
  logic passed_top;

  always_comb begin
    passed_top = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      for (int q = 0; q < NumPairs; q++) begin
        for (int p = 0; p < NumPairs; p++) begin
          if (live_pair(p) && live_pair(q) && u_in.passed_q[b][q] && pair_above[b][p][q] &&
              !u_in.passed_q[b][p]) begin
            passed_top = 1'b0;
          end
        end
      end
    end
  end

  // Nomination registers agree with each other
  logic regs_agree;

  always_comb begin
    regs_agree = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      if (u_in.valid_q[b]) begin
        if (u_in.slot_q[b][0] != 1'(b)) regs_agree = 1'b0;
        if (u_in.pick_q[b] != (BankSlots'(1) << u_in.slot_q[b][SlotWidth-1:1])) regs_agree = 1'b0;
        if ((u_in.pair_q[b] & (u_in.pair_q[b] - 1'b1)) != '0 || u_in.pair_q[b] == '0)
          regs_agree = 1'b0;
        for (int p = 0; p < NumPairs; p++) begin
          if (u_in.pair_q[b][p] && !u_in.in_group[u_in.slot_q[b]][p/NumVcs][p%NumVcs]) begin
            regs_agree = 1'b0;
          end
          if (u_in.pair_q[b][p] && !Present[p/NumVcs]) regs_agree = 1'b0;
        end
      end
    end
  end

  // Holds. A held slot is pending at its output, in the held group, and the
  // only slot of the bank that offers a branch in that group.
  logic holds_sound;
  logic held_alone;

  always_comb begin
    holds_sound = 1'b1;
    held_alone  = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (u_in.hold_q[b][o][v]) begin
            logic [BankSlots-1:0] held;
            held = u_in.held_pick_q[b][o][v];
            if ((held & (held - 1'b1)) != '0 || held == '0) holds_sound = 1'b0;
            for (int k = 0; k < BankSlots; k++) begin
              if (held[k] && !(pend[2*k+b][o] && u_in.in_group[2*k+b][o][v])) holds_sound = 1'b0;
              if (!held[k] && u_in.offer[2*k+b][o] && u_in.in_group[2*k+b][o][v]) held_alone = 1'b0;
            end
          end
        end
      end
    end
  end

  // A hold lasts until its branch departs
  logic [ NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] hold_q;
  logic [BankSlots-1:0]                           held_pick_q    [NumBanks][NumPorts][NumVcs];
  logic [ NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] held_departs_q;
  logic                                           holds_kept;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          hold_q[b][o][v] <= rst_n && u_in.hold_q[b][o][v];
          held_pick_q[b][o][v] <= u_in.held_pick_q[b][o][v];
          held_departs_q[b][o][v] <= slot.sel_valid[b] && slot.depart[b][o] &&
              (u_in.held_pick_q[b][o][v] == (BankSlots'(1) << slot.sel_slot[b][SlotWidth-1:1]));
        end
      end
    end
  end

  always_comb begin
    holds_kept = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (hold_q[b][o][v] && !held_departs_q[b][o][v] &&
              !(u_in.hold_q[b][o][v] && u_in.held_pick_q[b][o][v] == held_pick_q[b][o][v])) begin
            holds_kept = 1'b0;
          end
        end
      end
    end
  end

  // Tracked bank and pair, one of the pairs at a present output
  logic                        sym_bank_q;
  logic [$clog2(NumPairs)-1:0] sym_pair_q;

  always_ff @(posedge clk) begin
    sym_bank_q <= sym_bank;
    sym_pair_q <= sym_pair;
  end

  always_comb begin
    assume (sym_pair < NumPairs && live_pair(sym_pair));
    if (rst_n) assume (sym_bank == sym_bank_q && sym_pair == sym_pair_q);
  end

  // The tracked pair has a candidate in this cycle, unless its group is left
  // out for the other bank
  logic has;

  always_comb begin
    has = 1'b0;
    for (int k = 0; k < BankSlots; k++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (32'(sym_pair) == o * NumVcs + v && u_in.cand[2*k+sym_bank][o] &&
              u_in.in_group[2*k+sym_bank][o][v] && !u_in.left_out[sym_bank][o][v]) begin
            has = 1'b1;
          end
        end
      end
    end
  end

  // What stands between the tracked pair and its nomination: the live pairs
  // above it, for each of those and itself the other bank's entries above its
  // own entry at that output, and its own passed mark while it is clear.
  // Nothing is added until the pair is nominated, and a cycle with a
  // candidate that does not nominate it removes a member or sets the mark.
  // The sets hold at most 8 and 27 members, so the pair is nominated within
  // 37 of its cycles with a candidate (M of the reduced build).
  logic [NumPairs-1:0]             above_sym;
  logic [NumPairs-1:0][NumVcs-1:0] entries_over;

  for (genvar q = 0; q < NumPairs; q++) begin : g_measure
    localparam int unsigned O = q / NumVcs;
    localparam int unsigned G = q % NumVcs;

    if (live_pair(q)) begin : g_live
      assign above_sym[q] = 32'(sym_pair) != q && pair_above[sym_bank][q][sym_pair];

      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign entries_over[q][v] = (above_sym[q] || 32'(sym_pair) == q) &&
            (sym_bank ? entry_above[O][v][NumVcs+G] : entry_above[O][NumVcs+v][G]);
      end
    end else begin : g_dead
      assign above_sym[q]    = 1'b0;
      assign entries_over[q] = '0;
    end
  end

  logic passed_sym;

  assign passed_sym = u_in.passed_q[sym_bank][sym_pair];

  logic                            started_q;
  logic                            has_q;
  logic                            nominated_q;
  logic [NumPairs-1:0]             above_sym_q;
  logic [NumPairs-1:0][NumVcs-1:0] entries_over_q;
  logic                            passed_sym_q;

  always_ff @(posedge clk) begin
    started_q      <= rst_n;
    has_q          <= has;
    nominated_q    <= u_in.chosen_valid[sym_bank] && u_in.chosen_pair[sym_bank][sym_pair];
    above_sym_q    <= above_sym;
    entries_over_q <= entries_over;
    passed_sym_q   <= passed_sym;
  end

  logic sets_kept;
  logic step_taken;

  assign sets_kept = !started_q || nominated_q ||
      ((above_sym & ~above_sym_q) == '0 && (entries_over & ~entries_over_q) == '0 &&
       (passed_sym || !passed_sym_q));
  assign step_taken = !started_q || nominated_q || !has_q ||
      (above_sym_q & ~above_sym) != '0 || (entries_over_q & ~entries_over) != '0 ||
      (passed_sym && !passed_sym_q);

  always_comb begin
    if (rst_n) begin
      a_orders_total : assert (orders_total);
      a_passed_top : assert (passed_top);
      a_regs_agree : assert (regs_agree);
      a_holds_sound : assert (holds_sound);
      a_held_alone : assert (held_alone);
      a_holds_kept : assert (holds_kept);
      a_sets_kept : assert (sets_kept);
      a_step_taken : assert (step_taken);
    end
  end

endmodule
