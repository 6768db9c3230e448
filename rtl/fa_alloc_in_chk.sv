// Assertions for fa_alloc_in, bound into every instance

// verilator coverage_off

module fa_alloc_in_chk
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned NumSlots = NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned BankSlots = NumSlots / NumBanks,
    localparam int unsigned NumPairs = NumPorts * NumVcs,
    // verilator lint_on VARHIDDEN
    // Upper limits of M and of N with tokens for the shipped build, which
    // also cover the reduced one. Every pair is counted as live here, so the
    // pair limit is above the M of the architecture.
    parameter int unsigned PairBound = NumPairs * (NumVcs + 1),
    parameter int unsigned ProgressBound = 1359601
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The checker reads only part of each interface
    fa_slot_if.alloc slot,
    fa_nom_if.stage nom,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumSlots-1:0][NumPorts-1:0] pend,
    // verilator lint_off UNUSEDSIGNAL
    // The VC2 pool has no VC1 flags
    input logic [NumSlots-1:0][NumTorus-1:0] vc1,
    // verilator lint_on UNUSEDSIGNAL
    input logic vc2_resp,
    input logic port_on,
    input logic [NumTorus-1:0][NumVcs-1:0] cred_avail,
    input logic [NumTorus-1:0] cred_nonmark,
    input logic ej_room,
    input logic mq_room,
    input logic [NumPorts-1:0] granted,
    input logic [NumPorts-1:0][NumBanks-1:0][Vc1:Vc0] keep,
    // verilator lint_off UNUSEDSIGNAL
    // Only the straight output's mark concerns a torus input
    input logic [NumPorts-1:0] grant_mark,
    // verilator lint_on UNUSEDSIGNAL
    input logic [NumBanks-1:0] valid_q,
    input logic [NumSlots-1:0][NumPorts-1:0] offer,
    input logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] hold_q,
    input logic [BankSlots-1:0] held_pick_q[NumBanks][NumPorts][NumVcs],
    input logic [NumPairs-1:0] chosen_pair[NumBanks],
    input logic [NumBanks-1:0] chosen_valid,
    input logic [NumPorts-1:0] chosen_branch[NumBanks],
    input logic [NumPairs-1:0] passed_q[NumBanks],
    input logic [NumPairs-1:0][NumPairs-1:0] pair_above[NumBanks]
);

  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;

  default clocking cb @(posedge clk);
  endclocking

  // Room of a slot's branch, worked out again from the hints
  function automatic logic branch_room(input int unsigned slot_num, input int unsigned out_port);
    if (slot_num >= Vc2Base) begin
      if (out_port == PortLocal) begin
        return vc2_resp || mq_room;
      end else if (mgmt_continues(PortWidth'(PortId), PortWidth'(out_port))) begin
        return cred_avail[out_port][Vc2];
      end else begin
        return cred_nonmark[out_port];
      end
    end else if (out_port == PortLocal) begin
      return ej_room;
    end else begin
      return cred_avail[out_port][vc1[slot_num][out_port]?Vc1 : Vc0];
    end
  endfunction

  function automatic logic [VcWidth-1:0] pool_of(input logic [SlotWidth-1:0] slot_num);
    if (slot_num >= SlotWidth'(Vc2Base)) begin
      return VcWidth'(Vc2);
    end else if (slot_num >= SlotWidth'(SlotsPerVc)) begin
      return VcWidth'(Vc1);
    end else begin
      return VcWidth'(Vc0);
    end
  endfunction

  // Candidates of this cycle, and as they were at the nomination
  logic [NumSlots-1:0][NumPorts-1:0] cand;
  logic [NumBanks-1:0][NumPorts-1:0] bank_offer;

  always_comb begin
    bank_offer = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumPorts; o++) begin
        cand[s][o] = pend[s][o] && branch_room(s, o);
      end
      bank_offer[s%NumBanks] |= offer[s];
    end
  end

  logic [NumSlots-1:0][ NumPorts-1:0] offer_q;
  logic [NumSlots-1:0][ NumTorus-1:0] vc1_q;
  logic                               vc2_resp_q;
  logic [NumBanks-1:0][ NumPorts-1:0] bank_offer_q;
  logic [NumBanks-1:0]                rd_valid_q;
  logic [NumBanks-1:0][SlotWidth-1:0] rd_slot_q;
  logic                               port_on_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_q      <= '0;
      vc1_q        <= '0;
      vc2_resp_q   <= 1'b0;
      bank_offer_q <= '0;
      rd_valid_q   <= '0;
      rd_slot_q    <= '0;
      port_on_q    <= 1'b0;
    end else begin
      offer_q      <= offer;
      vc1_q        <= vc1;
      vc2_resp_q   <= vc2_resp;
      bank_offer_q <= bank_offer;
      rd_valid_q   <= slot.rd_valid;
      rd_slot_q    <= slot.rd_slot;
      port_on_q    <= port_on;
    end
  end

  // Input contract: only the VC2 head is exposed
  logic [SlotsPerVc-1:0] vc2_exposed;

  for (genvar k = 0; k < SlotsPerVc; k++) begin : g_vc2
    assign vc2_exposed[k] = (pend[Vc2Base+k] != '0);
  end

  a_vc2_head_only :
  assert property (disable iff (!rst_n) $onehot0(vc2_exposed));

  // Nominations
  logic [NumBanks-1:0][NumPorts-1:0] nom_out;

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    localparam int unsigned Other = NumBanks - 1 - b;

    assign nom_out[b] = valid_q[b] ? nom.branch[b] : '0;

    a_read_bank :
    assert property (disable iff (!rst_n)
        slot.rd_valid[b] |-> slot.rd_slot[b][0] == 1'(b) && slot.rd_slot[b] < SlotWidth'(NumSlots));

    a_read_is_nomination :
    assert property (disable iff (!rst_n)
        valid_q[b] == rd_valid_q[b] && (valid_q[b] -> nom.slot[b] == rd_slot_q[b]));

    a_nom_candidate :
    assert property (disable iff (!rst_n)
        valid_q[b] |-> nom.branch[b] != '0 && (nom.branch[b] & ~offer_q[nom.slot[b]]) == '0);

    // Every branch on offer goes with the slot, unless the other bank has it
    a_nom_whole_slot :
    assert property (disable iff (!rst_n)
        valid_q[b] |-> (offer_q[nom.slot[b]] & ~nom.branch[b] & ~nom_out[Other]) == '0);

    a_nom_when_candidate :
    assert property (disable iff (!rst_n)
        port_on_q && (bank_offer_q[b] & ~nom_out[Other]) != '0 |-> valid_q[b]);

    a_nom_pool :
    assert property (disable iff (!rst_n) valid_q[b] |-> nom.pool[b] == pool_of(
        nom.slot[b]
    ) && nom.resp[b] == (vc2_resp_q && nom.pool[b] == VcWidth'(Vc2)));

    for (genvar o = 0; o < NumTorus; o++) begin : g_vc
      a_nom_vc :
      assert property (disable iff (!rst_n)
          valid_q[b] && nom.branch[b][o] |->
          nom.vc[b][o] == ((nom.pool[b] == VcWidth'(Vc2)) ? VcWidth'(Vc2) :
                                                           {1'b0, vc1_q[nom.slot[b]][o]}));
    end

    a_nom_live :
    assert property (disable iff (!rst_n) nom.valid[b] == (valid_q[b] && port_on));

    // Departures
    a_depart_nominated :
    assert property (disable iff (!rst_n)
        (slot.depart[b] & ~(nom.valid[b] ? nom.branch[b] : '0)) == '0);

    a_depart_with_sel :
    assert property (disable iff (!rst_n) slot.sel_valid[b] == (slot.depart[b] != '0));

    a_sel_slot :
    assert property (disable iff (!rst_n)
        slot.sel_valid[b] |-> slot.sel_slot[b] == nom.slot[b] &&
                              slot.sel_slot[b] < SlotWidth'(NumSlots));

    // A grant of the slot in the previous cycle cleared the branch, and the
    // output stage must have ignored the repeated nomination
    a_depart_pending :
    assert property (disable iff (!rst_n)
        slot.sel_valid[b] |-> (slot.depart[b] & ~pend[slot.sel_slot[b]]) == '0);
  end

  a_disjoint :
  assert property (disable iff (!rst_n) (nom_out[0] & nom_out[1]) == '0);

  a_different_slots :
  assert property (disable iff (!rst_n) valid_q == '1 |-> nom.slot[0] != nom.slot[1]);

  a_no_read_disabled :
  assert property (disable iff (!rst_n) !port_on |-> slot.rd_valid == '0 && nom.valid == '0);

  a_disable_clears :
  assert property (disable iff (!rst_n) !port_on |=> valid_q == '0 && hold_q == '0);

  logic [NumPorts-1:0] asked;

  assign asked = (nom.valid[0] ? nom.branch[0] : '0) | (nom.valid[1] ? nom.branch[1] : '0);

  a_grant_nominated :
  assert property (disable iff (!rst_n) (granted & ~asked) == '0);

  a_grant_departs :
  assert property (disable iff (!rst_n) (slot.depart[0] | slot.depart[1]) == granted);

  // Bubble
  if (PortId < NumTorus) begin : g_torus
    localparam int unsigned Straight = int'(opposite_port(PortWidth'(PortId)));

    logic [NumBanks-1:0] vc2_straight;

    for (genvar b = 0; b < NumBanks; b++) begin : g_straight
      assign vc2_straight[b] = slot.depart[b][Straight] && (nom.pool[b] == VcWidth'(Vc2));
    end

    a_bubble :
    assert property (disable iff (!rst_n)
        slot.bubble == (granted[Straight] && grant_mark[Straight]));

    a_bubble_vc2 :
    assert property (disable iff (!rst_n) slot.bubble |-> vc2_straight != '0);
  end else begin : g_local
    a_no_bubble :
    assert property (disable iff (!rst_n) !slot.bubble);
  end

  // Groups, offers and holds. A held slot is the only slot of its group that
  // offers a branch there, and a hold starts only on a miss of the chosen
  // pair's output while the branch is pending.
  function automatic logic [NumVcs-1:0] group_of(input logic [SlotWidth-1:0] slot_num,
                                                 input int unsigned out_port);
    if (out_port == PortLocal) begin
      return NumVcs'(1) << ((slot_num >= SlotWidth'(Vc2Base)) ? Vc2 : Vc0);
    end else if (slot_num >= SlotWidth'(Vc2Base)) begin
      return NumVcs'(1) << Vc2;
    end else begin
      return NumVcs'(1) << (vc1[slot_num][out_port] ? Vc1 : Vc0);
    end
  endfunction

  // The group as it was at the nomination. A slot can be freed and refilled
  // with other VCs while its nomination is out.
  function automatic logic [NumVcs-1:0] nominated_group_of(input logic [SlotWidth-1:0] slot_num,
                                                           input int unsigned out_port);
    if (out_port == PortLocal) begin
      return NumVcs'(1) << ((slot_num >= SlotWidth'(Vc2Base)) ? Vc2 : Vc0);
    end else if (slot_num >= SlotWidth'(Vc2Base)) begin
      return NumVcs'(1) << Vc2;
    end else begin
      return NumVcs'(1) << (vc1_q[slot_num][out_port] ? Vc1 : Vc0);
    end
  endfunction

  // Spike groups left out for the owed sibling, unless the sibling's
  // nomination at the output names the group
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] left_out;

  always_comb begin
    left_out = '0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = Vc0; v <= Vc1; v++) begin
          logic sibling_named;
          if (o == PortLocal) begin
            sibling_named = nom.valid[1-b] && nom.branch[1-b][o] && nom.pool[1-b] != VcWidth'(Vc2);
          end else begin
            sibling_named = nom.valid[1-b] && nom.branch[1-b][o] && nom.vc[1-b][o] == VcWidth'(v);
          end
          if ((o != PortLocal || v == Vc0) && keep[o][b][v] && !sibling_named) begin
            left_out[b][o][v] = 1'b1;
          end
        end
      end
    end
  end

  logic [NumSlots-1:0][NumPorts-1:0] offer_expected;
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] has_cand;

  always_comb begin
    has_cand = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumPorts; o++) begin
        logic              kept_off;
        logic [NumVcs-1:0] group;
        kept_off = 1'b0;
        group    = group_of(SlotWidth'(s), o);
        for (int v = 0; v < NumVcs; v++) begin
          if (group[v] && hold_q[s%NumBanks][o][v] && !held_pick_q[s%NumBanks][o][v][s/NumBanks]) begin
            kept_off = 1'b1;
          end
          if (group[v] && left_out[s%NumBanks][o][v]) kept_off = 1'b1;
          if (group[v] && cand[s][o] && !left_out[s%NumBanks][o][v]) begin
            has_cand[s%NumBanks][o][v] = 1'b1;
          end
        end
        offer_expected[s][o] = cand[s][o] && !kept_off;
      end
    end
  end

  a_offer :
  assert property (disable iff (!rst_n) offer == offer_expected);

  // First pairs, those of held spike groups, and the passed marks of the
  // pairs they pass over. Passed pairs stay a top part of the arbiter's order.
  for (genvar b = 0; b < NumBanks; b++) begin : g_first
    logic [NumPairs-1:0] first_pairs;
    logic [NumPairs-1:0] pair_cand;
    logic [NumPorts-1:0] first_out;
    logic                passed_top;

    always_comb begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          first_pairs[o*NumVcs+v] = hold_q[b][o][v] && v != Vc2 && (o != PortLocal || v == Vc0);
          pair_cand[o*NumVcs+v]   = has_cand[b][o][v];
        end
      end

      first_out = '0;
      for (int p = 0; p < NumPairs; p++) begin
        if (first_pairs[p] && pair_cand[p] && !passed_q[b][p]) first_out[p/NumVcs] = 1'b1;
      end

      passed_top = 1'b1;
      for (int q = 0; q < NumPairs; q++) begin
        for (int p = 0; p < NumPairs; p++) begin
          if (passed_q[b][q] && pair_above[b][p][q] && !passed_q[b][p]) passed_top = 1'b0;
        end
      end
    end

    a_passed_top :
    assert property (disable iff (!rst_n) passed_top);

    // With a first candidate and no passed one, the bank nominates a first
    // pair unless the other bank's nomination takes all their outputs
    a_first_taken :
    assert property (disable iff (!rst_n)
        port_on && (pair_cand & passed_q[b]) == '0 && (first_out & ~chosen_branch[1-b]) != '0
        |-> chosen_valid[b] && (chosen_pair[b] & first_pairs & pair_cand) != '0);
  end

  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] hold_past;
  logic [BankSlots-1:0] held_pick_past[NumBanks][NumPorts][NumVcs];
  logic [NumPairs-1:0] pair_past[NumBanks];
  logic [NumSlots-1:0][NumPorts-1:0] pend_past;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_past <= '0;
      pend_past <= '0;
      for (int b = 0; b < NumBanks; b++) begin
        pair_past[b] <= '0;
        for (int o = 0; o < NumPorts; o++) begin
          for (int v = 0; v < NumVcs; v++) held_pick_past[b][o][v] <= '0;
        end
      end
    end else begin
      hold_past <= hold_q;
      pend_past <= pend;
      for (int b = 0; b < NumBanks; b++) begin
        pair_past[b] <= chosen_pair[b];
        for (int o = 0; o < NumPorts; o++) begin
          for (int v = 0; v < NumVcs; v++) held_pick_past[b][o][v] <= held_pick_q[b][o][v];
        end
      end
    end
  end

  // Hold rules of every bank, output and group, checked in one loop each.
  // The conditions of the previous cycle are kept in registers.
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] held_left;
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] missed;
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] kept_before;
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] free_before;
  logic [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] missed_before;
  logic [NumBanks-1:0][SlotWidth-2:0]            position_before;
  logic                                          held_one_hot;
  logic                                          hold_kept;
  logic                                          hold_start;
  logic                                          hold_slot;

  always_comb begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          held_left[b][o][v] = nom.valid[b] && slot.depart[b][o] &&
              held_pick_q[b][o][v][nom.slot[b][SlotWidth-1:1]];
          missed[b][o][v] = nom.valid[b] && pair_past[b][o*NumVcs+v] && !slot.depart[b][o] &&
              pend[nom.slot[b]][o];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_before     <= '0;
      free_before     <= '0;
      missed_before   <= '0;
      position_before <= '0;
    end else begin
      kept_before   <= hold_q & ~held_left & {(NumBanks * NumPorts * NumVcs) {port_on}};
      free_before   <= ~hold_q & {(NumBanks * NumPorts * NumVcs) {port_on}};
      missed_before <= missed;
      for (int b = 0; b < NumBanks; b++) position_before[b] <= nom.slot[b][SlotWidth-1:1];
    end
  end

  always_comb begin
    held_one_hot = 1'b1;
    hold_kept    = 1'b1;
    hold_start   = 1'b1;
    hold_slot    = 1'b1;
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        for (int v = 0; v < NumVcs; v++) begin
          logic held_pend_past;
          held_pend_past = 1'b0;
          for (int k = 0; k < BankSlots; k++) begin
            held_pend_past |= held_pick_past[b][o][v][k] && pend_past[2*k+b][o];
          end

          if (hold_q[b][o][v] && !$onehot(held_pick_q[b][o][v])) held_one_hot = 1'b0;

          // A hold lasts while its branch is pending and has not left
          if (kept_before[b][o][v] && held_pend_past &&
              !(hold_q[b][o][v] && held_pick_q[b][o][v] == held_pick_past[b][o][v])) begin
            hold_kept = 1'b0;
          end

          if (free_before[b][o][v] && hold_q[b][o][v] != missed_before[b][o][v]) hold_start = 1'b0;

          if (free_before[b][o][v] && missed_before[b][o][v] &&
              held_pick_q[b][o][v] != bank_vec_of(position_before[b])) begin
            hold_slot = 1'b0;
          end
        end
      end
    end
  end

  a_held_one_hot :
  assert property (disable iff (!rst_n) held_one_hot);

  a_hold_kept :
  assert property (disable iff (!rst_n) hold_kept);

  a_hold_start :
  assert property (disable iff (!rst_n) hold_start);

  a_hold_slot :
  assert property (disable iff (!rst_n) hold_slot);

  for (genvar b = 0; b < NumBanks; b++) begin : g_hold
    // A nomination is held at an output when its slot is held for the group
    // of its branch there
    for (genvar o = 0; o < NumPorts; o++) begin : g_held
      logic held_expected;

      always_comb begin
        held_expected = 1'b0;
        for (int v = 0; v < NumVcs; v++) begin
          if (nominated_group_of(nom.slot[b], o) [v] && hold_past[b][o][v]) begin
            held_expected = nom.branch[b][o];
          end
        end
      end

      a_held_field :
      assert property (disable iff (!rst_n) nom.valid[b] |-> nom.held[b][o] == held_expected);
    end

    a_pair_one_hot :
    assert property (disable iff (!rst_n) $onehot0(chosen_pair[b]));

    a_pair_offered :
    assert property (disable iff (!rst_n) chosen_valid[b] |-> slot.rd_valid[b] && pair_offers(
        b, slot.rd_slot[b], chosen_pair[b]
    ));
  end

  function automatic logic [BankSlots-1:0] bank_vec_of(input logic [SlotWidth-2:0] position);
    return BankSlots'(1) << position;
  endfunction

  // The nominated slot offers a branch in the chosen pair
  function automatic logic pair_offers(input int unsigned bank,
                                       input logic [SlotWidth-1:0] slot_num,
                                       input logic [NumPairs-1:0] pair);
    logic result;
    result = 1'b0;
    for (int o = 0; o < NumPorts; o++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (pair[o*NumVcs+v] && offer[slot_num][o] && group_of(slot_num, o) [v]) result = 1'b1;
      end
    end
    return result && int'(slot_num[0]) == bank;
  endfunction

  // Cycles in which a bank has a candidate in a pair since the pair's last
  // nomination. Room coming and going does not reset them.
  int unsigned pair_wait_q[NumBanks][NumPairs];
  logic        pair_over;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (!rst_n || (chosen_valid[b] && chosen_pair[b][p])) begin
          pair_wait_q[b][p] <= 0;
        end else if (port_on && has_cand[b][p/NumVcs][p%NumVcs]) begin
          pair_wait_q[b][p] <= pair_wait_q[b][p] + 1;
        end
      end
    end
  end

  always_comb begin
    pair_over = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (pair_wait_q[b][p] >= PairBound) pair_over = 1'b1;
      end
    end
  end

  a_pair_bound :
  assert property (disable iff (!rst_n) !pair_over);

  // Cycles with room of every pending branch, reset only when the branch
  // departs or is gone (freed or removed) or the input is disabled
  int unsigned wait_q  [NumSlots][NumPorts];
  logic        overdue;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (!rst_n || !port_on || !pend[s][o] ||
            (slot.sel_valid[s%NumBanks] && slot.sel_slot[s%NumBanks] == SlotWidth'(s) &&
             slot.depart[s%NumBanks][o])) begin
          wait_q[s][o] <= 0;
        end else if (cand[s][o]) begin
          wait_q[s][o] <= wait_q[s][o] + 1;
        end
      end
    end
  end

  always_comb begin
    overdue = 1'b0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (wait_q[s][o] >= ProgressBound) overdue = 1'b1;
      end
    end
  end

  a_progress_bound :
  assert property (disable iff (!rst_n) !overdue);

endmodule

bind fa_alloc_in fa_alloc_in_chk #(
    .PortId    (PortId),
    .SlotsPerVc(SlotsPerVc)
) u_alloc_in_chk (.*);

// verilator coverage_on
