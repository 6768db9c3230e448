// Assertions for fa_alloc_in, bound into every instance

module fa_alloc_in_chk
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned NumSlots = NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    // verilator lint_on VARHIDDEN
    parameter int unsigned ProgressBound = 1024,
    parameter int unsigned KeptBound = 1024
) (
    input logic                                         clk,
    input logic                                         rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The checker reads only part of each interface
          fa_slot_if.alloc                              slot,
          fa_nom_if.stage                               nom,
    // verilator lint_on UNUSEDSIGNAL
    input logic            [NumSlots-1:0][NumPorts-1:0] pend,
    // verilator lint_off UNUSEDSIGNAL
    // The VC2 pool has no VC1 flags
    input logic            [NumSlots-1:0][NumTorus-1:0] vc1,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                         vc2_resp,
    input logic                                         port_on,
    input logic            [NumTorus-1:0][  NumVcs-1:0] cred_avail,
    input logic            [NumTorus-1:0]               cred_nonmark,
    input logic                                         ej_room,
    input logic                                         mq_room,
    input logic            [NumPorts-1:0]               granted,
    // verilator lint_off UNUSEDSIGNAL
    // Only the straight output's mark concerns a torus input
    input logic            [NumPorts-1:0]               grant_mark,
    // verilator lint_on UNUSEDSIGNAL
    input logic            [NumBanks-1:0]               valid_q,
    input logic                                         lead_q,
    input logic            [NumPorts-1:0]               blocked_q,
    input logic            [NumBanks-1:0]               urgent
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
  logic [NumBanks-1:0][NumPorts-1:0] bank_has;

  always_comb begin
    bank_has = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumPorts; o++) begin
        cand[s][o] = pend[s][o] && branch_room(s, o);
      end
      bank_has[s%NumBanks] |= cand[s];
    end
  end

  logic [NumSlots-1:0][ NumPorts-1:0] cand_q;
  logic [NumSlots-1:0][ NumTorus-1:0] vc1_q;
  logic                               vc2_resp_q;
  logic [NumBanks-1:0][ NumPorts-1:0] bank_has_q;
  logic [NumBanks-1:0]                rd_valid_q;
  logic [NumBanks-1:0][SlotWidth-1:0] rd_slot_q;
  logic                               port_on_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_q     <= '0;
      vc1_q      <= '0;
      vc2_resp_q <= 1'b0;
      bank_has_q <= '0;
      rd_valid_q <= '0;
      rd_slot_q  <= '0;
      port_on_q  <= 1'b0;
    end else begin
      cand_q     <= cand;
      vc1_q      <= vc1;
      vc2_resp_q <= vc2_resp;
      bank_has_q <= bank_has;
      rd_valid_q <= slot.rd_valid;
      rd_slot_q  <= slot.rd_slot;
      port_on_q  <= port_on;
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
        valid_q[b] |-> nom.branch[b] != '0 && (nom.branch[b] & ~cand_q[nom.slot[b]]) == '0);

    // Every branch with room goes with the slot, unless the other bank has it
    a_nom_whole_slot :
    assert property (disable iff (!rst_n)
        valid_q[b] |-> (cand_q[nom.slot[b]] & ~nom.branch[b] & ~nom_out[Other]) == '0);

    a_nom_when_candidate :
    assert property (disable iff (!rst_n)
        port_on_q && (bank_has_q[b] & ~nom_out[Other]) != '0 |-> valid_q[b]);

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
  assert property (disable iff (!rst_n) !port_on |=> valid_q == '0 && blocked_q == '0);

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

  // Bank order. When the first bank is granted an output that the other bank
  // wanted, the nomination after the next one has the other bank first, unless
  // an urgent bank goes first then. The nomination in between was made before
  // the outcome was known.
  logic swap;

  assign swap = nom.valid[lead_q] && ((slot.depart[lead_q] & blocked_q) != '0);

  a_blocked_first_bank :
  assert property (disable iff (!rst_n)
      (blocked_q & ~nom_out[lead_q]) == '0 && (blocked_q & nom_out[!lead_q]) == '0);

  a_order_swap :
  assert property (disable iff (!rst_n)
      swap ##1 (port_on && urgent == '0) |=> lead_q == !$past(lead_q, 2));

  // An urgent bank goes first
  a_urgent_first :
  assert property (disable iff (!rst_n)
      port_on && urgent != '0 && urgent != '1 |=> lead_q == $past(urgent[1]));

  // A bank is kept off an output that it has a candidate for, while the other
  // bank is granted there, for at most KeptBound such grants in a row
  int unsigned kept_q    [NumBanks][NumPorts];
  logic        kept_over;

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (!rst_n || !port_on || !bank_has_q[b][o] || nom_out[b][o]) begin
          kept_q[b][o] <= 0;
        end else if (slot.depart[NumBanks-1-b][o]) begin
          kept_q[b][o] <= kept_q[b][o] + 1;
        end
      end
    end
  end

  always_comb begin
    kept_over = 1'b0;
    for (int b = 0; b < NumBanks; b++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (kept_q[b][o] >= KeptBound) kept_over = 1'b1;
      end
    end
  end

  a_kept_bound :
  assert property (disable iff (!rst_n) !kept_over);

  // A pending branch that keeps its room leaves within ProgressBound cycles
  int unsigned wait_q  [NumSlots][NumPorts];
  logic        overdue;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSlots; s++) begin
      for (int o = 0; o < NumPorts; o++) begin
        if (!rst_n || !port_on || !cand[s][o] ||
            (slot.sel_valid[s%NumBanks] && slot.sel_slot[s%NumBanks] == SlotWidth'(s) &&
             slot.depart[s%NumBanks][o])) begin
          wait_q[s][o] <= 0;
        end else begin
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
