// Assertions for fa_input_port, bound into every instance

// verilator coverage_off

module fa_input_port_chk
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned NumSlots = NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned SlotIdxWidth = $clog2(SlotsPerVc)
    // verilator lint_on VARHIDDEN
) (
    input logic                                                               clk,
    input logic                                                               rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The checker reads only part of each interface
          fa_link_if.rx                                                       link,
          fa_route_if.port                                                    route,
          fa_slot_if.port                                                     slot,
          fa_nom_if.mem                                                       nom,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                                               port_on,
    input logic                                                               arr_take,
    input logic            [         SlotWidth-1:0]                           arr_slot,
    input logic            [         FlitWidth-1:0]                           arr_flit,
    input logic            [          NumSlots-1:0]                           occ_q,
    input logic            [          NumSlots-1:0]                           routed_q,
    input logic            [          NumSlots-1:0][            NumPorts-1:0] pend_q,
    input logic            [          NumPorts-1:0]                           out_off,
    input logic            [          NumSlots-1:0]                           slot_free,
    input logic            [          NumSlots-1:0]                           res_merge,
    input logic            [          NumBanks-1:0]                           sel_hit_valid,
    input logic            [          NumBanks-1:0]                           mem_wr_en,
    input logic            [         SlotWidth-2:0]                           mem_wr_addr,
    input logic            [          NumBanks-1:0]                           mem_rd_en,
    input logic            [          NumBanks-1:0][           SlotWidth-2:0] mem_rd_addr,
    input logic            [$clog2(NumSlots+1)-1:0]                           order_cnt_q,
    input logic            [            NumVcs-1:0][$clog2(SlotsPerVc+1)-1:0] return_cnt_q
);

  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;
  localparam int unsigned SeqWidth = 32;

  default clocking cb @(posedge clk);
  endclocking

  // Per VC pool occupancy
  logic [NumVcs-1:0][SlotWidth-1:0] pool_occ;

  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      pool_occ[vc] = SlotWidth'($countones(occ_q[vc*SlotsPerVc+:SlotsPerVc]));
    end
  end

  // Slot writes
  a_write_free_slot :
  assert property (disable iff (!rst_n) arr_take |-> !occ_q[arr_slot]);

  a_write_own_pool :
  assert property (disable iff (!rst_n) arr_take |-> (arr_slot[SlotWidth-1-:VcWidth] == link.vc));

  if (PortId == PortLocal) begin : g_local_vc1
    a_local_no_vc1 :
    assert property (disable iff (!rst_n) occ_q[Vc1*SlotsPerVc+:SlotsPerVc] == '0);
  end

  a_disable_discards :
  assert property (disable iff (!rst_n) !port_on |=> (occ_q == '0) && (return_cnt_q == '0));

  // Bank choice, recomputed by counting: the lowest free slot of the VC in
  // the bank with fewer occupied slots, bank 0 on a tie, or in the other bank
  // when that one has no free slot of the VC
  logic [ NumBanks-1:0][31:0] bank_used;
  logic [ NumBanks-1:0][31:0] bank_free;
  logic                       bank_expect;
  logic [SlotWidth-1:0]       slot_expect;

  always_comb begin
    bank_used   = '0;
    bank_free   = '0;
    slot_expect = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (occ_q[s]) bank_used[s%2] += 1;
      else if (32'(s / SlotsPerVc) == 32'(link.vc)) bank_free[s%2] += 1;
    end
    if (bank_free[0] == 0) bank_expect = 1'b1;
    else if (bank_free[1] == 0) bank_expect = 1'b0;
    else bank_expect = (bank_used[1] < bank_used[0]);
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!occ_q[s] && (32'(s / SlotsPerVc) == 32'(link.vc)) &&
          ((s % 2) == int'(bank_expect))) begin
        slot_expect = SlotWidth'(s);
      end
    end
  end

  a_write_bank_choice :
  assert property (disable iff (!rst_n) arr_take |-> arr_slot == slot_expect);

  a_write_one_bank :
  assert property (disable iff (!rst_n) $onehot0(
      mem_wr_en
  ) && (mem_wr_en != '0) == arr_take &&
      (!arr_take || (mem_wr_en[arr_slot[0]] && (mem_wr_addr == arr_slot[SlotWidth-1:1]))));

  // Slot memory ports, and the flits read back against a copy of every write
  logic [FlitWidth-1:0] flit_copy[NumSlots];

  always_ff @(posedge clk) begin
    if (arr_take) flit_copy[arr_slot] <= arr_flit;
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_mem
    logic [SlotWidth-1:0] rd_slot;
    logic                 read_routed;
    logic                 read_q;
    logic [FlitWidth-1:0] read_expect_q;

    assign rd_slot = slot.rd_slot[bank];
    assign read_routed = occ_q[rd_slot] && (routed_q[rd_slot] || res_merge[rd_slot]);

    always_ff @(posedge clk) begin
      read_q        <= rst_n && slot.rd_valid[bank];
      read_expect_q <= flit_copy[rd_slot];
    end

    a_mem_no_collision :
    assert property (disable iff (!rst_n)
        !(mem_wr_en[bank] && mem_rd_en[bank] && (mem_wr_addr == mem_rd_addr[bank])));

    a_read_routed :
    assert property (disable iff (!rst_n) slot.rd_valid[bank] |->
        (rd_slot[0] == bank[0]) && read_routed);

    a_read_data :
    assert property (disable iff (!rst_n) read_q |-> nom.flit[bank] == read_expect_q);
  end

  // Credit return
  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_credit
    logic [SlotWidth-1:0] taken_q;

    // Flits taken into a slot and not yet returned as a pulse
    always_ff @(posedge clk) begin
      if (!rst_n || !port_on) begin
        taken_q <= '0;
      end else begin
        taken_q <= taken_q + SlotWidth'(arr_take && (arr_slot[SlotWidth-1-:VcWidth] == vc))
                   - SlotWidth'(link.credit[vc]);
      end
    end

    a_pool_bound :
    assert property (disable iff (!rst_n) 32'(pool_occ[vc]) + 32'(return_cnt_q[vc]) <= SlotsPerVc);

    a_credit_balance :
    assert property (disable iff (!rst_n) port_on && $past(
        port_on && rst_n
    ) |-> taken_q == pool_occ[vc] + SlotWidth'(return_cnt_q[vc]) + SlotWidth'(link.credit[vc]));

    a_two_frees_returned :
    assert property (disable iff (!rst_n || !port_on) $countones(
        slot_free[vc*SlotsPerVc+:SlotsPerVc]
    ) == 2 && return_cnt_q[vc] == '0 |=> link.credit[vc] ##1 link.credit[vc]);

    a_three_frees_returned :
    assert property (disable iff (!rst_n || !port_on) $countones(
        slot_free[vc*SlotsPerVc+:SlotsPerVc]
    ) == 3 && return_cnt_q[vc] == '0 |=> link.credit[vc] ##1 link.credit[vc] ##1 link.credit[vc]);
  end

  a_bubble_with_credit :
  assert property (disable iff (!rst_n) link.bubble |-> link.credit[Vc2]);

  // Route results and the arrival-order queue
  a_result_for_waiting_slot :
  assert property (disable iff (!rst_n) route.res_valid && port_on && $past(
      port_on && rst_n
  ) |-> occ_q[route.res_slot] && !routed_q[route.res_slot]);

  a_order_bound :
  assert property (disable iff (!rst_n) 32'(order_cnt_q) <= NumSlots);

  a_order_count :
  assert property (disable iff (!rst_n) port_on && $past(
      port_on && rst_n
  ) |-> 32'(order_cnt_q) + 32'($past(
      route.rq_valid && route.rq_take
  )) == $countones(
      occ_q & ~routed_q
  ));

  a_offer_occupied :
  assert property (disable iff (!rst_n) route.rq_valid && (order_cnt_q != '0) |->
      occ_q[route.rq_slot] && !routed_q[route.rq_slot]);

  // A queued flit is offered with its header and zeros below
  a_offer_header :
  assert property (disable iff (!rst_n) route.rq_valid && (order_cnt_q != '0) |->
      route.rq_flit == {flit_copy[route.rq_slot][FlitWidth-1:HeadLsb], {HeadLsb{1'b0}}});

  // Departures: one per bank, of an occupied slot of that bank, and only of
  // its pending branches
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_depart
    logic [SlotWidth-1:0] sel_slot;

    assign sel_slot = slot.sel_slot[bank];

    a_depart_pending :
    assert property (disable iff (!rst_n) sel_hit_valid[bank] |->
        occ_q[sel_slot] && routed_q[sel_slot] && (sel_slot[0] == bank[0]) &&
        (slot.depart[bank] != '0) && ((slot.depart[bank] & ~pend_q[sel_slot]) == '0));
  end

  a_depart_two_slots :
  assert property (disable iff (!rst_n) (sel_hit_valid == '1) |->
      (slot.sel_slot[0] != slot.sel_slot[1]) && ((slot.depart[0] & slot.depart[1]) == '0));

  // Pending branches are shown only for routed slots, and for the slot whose
  // route result arrives in this cycle
  logic [NumSlots-1:0] pend_any;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) pend_any[s] = (slot.pend[s] != '0);
  end

  a_unrouted_hidden :
  assert property (disable iff (!rst_n) (pend_any & ~routed_q & ~res_merge) == '0);

  a_merge_one :
  assert property (disable iff (!rst_n) $onehot0(res_merge));

  // Every branch named by the route result leaves once, and the slot is kept
  // until no branch is left
  for (genvar s = 0; s < NumSlots; s++) begin : g_branch
    logic [NumPorts-1:0] left;

    always_comb begin
      left = '0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (sel_hit_valid[bank] && (slot.sel_slot[bank] == SlotWidth'(s))) begin
          left |= slot.depart[bank];
        end
      end
    end

    a_routed_has_branch :
    assert property (disable iff (!rst_n) routed_q[s] |-> pend_q[s] != '0);

    // The last cycle's departures and remaining branches, kept in registers
    logic [NumPorts-1:0] left_q;
    logic [NumPorts-1:0] kept_q;
    logic                kept_valid_q;

    always_ff @(posedge clk) begin
      left_q       <= left;
      kept_q       <= pend_q[s] & ~out_off & ~left;
      kept_valid_q <= rst_n && port_on && routed_q[s] && ((pend_q[s] & ~out_off & ~left) != '0);
    end

    a_branch_once :
    assert property (disable iff (!rst_n || !port_on) (pend_q[s] & left_q) == '0);

    a_kept_until_done :
    assert property (disable iff (!rst_n || !port_on) kept_valid_q |-> routed_q[s] &&
        pend_q[s] == kept_q);
  end

  // The route unit takes flits in arrival order, across all VCs
  logic [SeqWidth-1:0] arr_seq_cnt_q;
  logic [SeqWidth-1:0] arr_seq_q      [NumSlots];
  logic [NumSlots-1:0] route_waiting;
  logic                route_in_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arr_seq_cnt_q <= '0;
    end else if (arr_take) begin
      arr_seq_cnt_q <= arr_seq_cnt_q + 1'b1;
      arr_seq_q[arr_slot] <= arr_seq_cnt_q;
    end
  end

  always_comb begin
    route_in_order = 1'b1;
    for (int s = 0; s < NumSlots; s++) begin
      route_waiting[s] = occ_q[s] && !routed_q[s] &&
          !(route.res_valid && (route.res_slot == SlotWidth'(s)));
      if (route_waiting[s] && (SlotWidth'(s) != route.rq_slot)) begin
        if ((order_cnt_q == '0) || (arr_seq_q[s] < arr_seq_q[route.rq_slot])) begin
          route_in_order = 1'b0;
        end
      end
    end
  end

  a_route_in_order :
  assert property (disable iff (!rst_n) port_on && route.rq_take |-> route_in_order);

  // VC2 exposes its head only, and leaves in arrival order
  logic [SlotsPerVc-1:0] vc2_exposed;
  logic [  SeqWidth-1:0] vc2_seq_cnt_q;
  logic [  SeqWidth-1:0] vc2_seq_q     [SlotsPerVc];
  logic [  NumBanks-1:0] vc2_in_order;

  always_comb begin
    for (int idx = 0; idx < SlotsPerVc; idx++) begin
      vc2_exposed[idx] = (slot.pend[Vc2Base+idx] != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vc2_seq_cnt_q <= '0;
    end else if (arr_take && (arr_slot >= SlotWidth'(Vc2Base))) begin
      vc2_seq_cnt_q <= vc2_seq_cnt_q + 1'b1;
      vc2_seq_q[arr_slot[SlotIdxWidth-1:0]] <= vc2_seq_cnt_q;
    end
  end

  always_comb begin
    vc2_in_order = '1;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (slot.sel_slot[bank] >= SlotWidth'(Vc2Base)) begin
        for (int idx = 0; idx < SlotsPerVc; idx++) begin
          if (occ_q[Vc2Base+idx] && (SlotWidth'(Vc2Base + idx) != slot.sel_slot[bank]) &&
              (vc2_seq_q[idx] < vc2_seq_q[slot.sel_slot[bank][SlotIdxWidth-1:0]])) begin
            vc2_in_order[bank] = 1'b0;
          end
        end
      end
    end
  end

  a_vc2_one_exposed :
  assert property (disable iff (!rst_n) $onehot0(vc2_exposed));

  a_vc2_order :
  assert property (disable iff (!rst_n) ((sel_hit_valid & ~vc2_in_order) == '0));

  // The mark handoff sees the head's registered branches
  logic [NumPorts-1:0] vc2_wait_expect;

  always_comb begin
    vc2_wait_expect = '0;
    for (int idx = 0; idx < SlotsPerVc; idx++) begin
      if (vc2_exposed[idx]) vc2_wait_expect = pend_q[Vc2Base+idx];
    end
  end

  a_vc2_wait :
  assert property (disable iff (!rst_n) nom.vc2_wait == vc2_wait_expect);

endmodule

bind fa_input_port fa_input_port_chk #(
    .PortId    (PortId),
    .SlotsPerVc(SlotsPerVc)
) u_input_port_chk (.*);

// verilator coverage_on
