// Router input port
//
// Every flit that finds a free slot of its VC is written at the end of its
// arrival cycle into one of two slot memory banks (even and odd slots), with
// its header in a sideband of flops, and queued for the route unit in arrival
// order, with a bypass when the queue is empty. The route result turns the slot
// into a set of pending branches, shown to the input stage in the same cycle,
// and the slot is freed when its last branch departs or is removed. Freed slots
// go back upstream as credit pulses, one per VC and cycle.

module fa_input_port
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input  logic                clk,
    input  logic                rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the port enables matter to an input port
    input  cfg_t                cfg,
    // verilator lint_on UNUSEDSIGNAL
           fa_link_if.rx        link,
           fa_route_if.port     route,
           fa_slot_if.port      slot,
           fa_nom_if.mem        nom,
           fa_flush_src_if.port flush_src,
    output err_inc_t            err
);

  // verilator lint_off VARHIDDEN
  localparam int unsigned NumSlots = NumVcs * SlotsPerVc;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned SlotIdxWidth = $clog2(SlotsPerVc);
  // verilator lint_on VARHIDDEN
  localparam bit IsLocal = (PortId == PortLocal);
  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;
  localparam int unsigned BankWords = NumSlots / NumBanks;
  localparam int unsigned BankSlots = SlotsPerVc / NumBanks;
  localparam int unsigned WordWidth = SlotWidth - 1;
  localparam int unsigned OrderCntWidth = $clog2(NumSlots + 1);
  localparam int unsigned PoolCntWidth = $clog2(SlotsPerVc + 1);
  localparam int unsigned BankCntWidth = $clog2(BankWords + 1);
  localparam int unsigned ReturnWidth = PoolCntWidth + 1;
  localparam int unsigned BranchCntWidth = $clog2(NumSlots * NumTorus + 1);
  localparam int unsigned DebtWidth = BranchCntWidth + 1;
  localparam int unsigned ErrIncMax = (1 << ErrIncWidth) - 1;
  localparam int unsigned HeadParity = FlitWidth - $bits(flit_type_e) - 1 - HeadLsb;

  typedef logic [SlotsPerVc-1:0] pool_vec_t;
  typedef logic [BankSlots-1:0] half_vec_t;
  typedef logic [HeadWidth-1:0] head_t;

  // Bit k is the OR of bits 0 to k
  function automatic half_vec_t prefix_or(input half_vec_t value);
    half_vec_t result;
    result = value;
    for (int shift = 1; shift < BankSlots; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic half_vec_t first_one(input half_vec_t value);
    return value & ~half_vec_t'({prefix_or(value), 1'b0});
  endfunction

  // A flit rebuilt from its header, with zeros below
  function automatic logic [FlitWidth-1:0] head_flit(input head_t head);
    return {head, {HeadLsb{1'b0}}};
  endfunction

  // Configuration
  logic                port_on;
  logic [NumPorts-1:0] out_off;

  if (IsLocal) begin : g_local_on
    assign port_on = 1'b1;
  end else begin : g_torus_on
    assign port_on = cfg.port_en[PortId];
  end

  assign out_off = {1'b0, ~cfg.port_en};

  // Slot state
  logic  [NumSlots-1:0]                                     occ_q;
  logic  [NumSlots-1:0]                                     routed_q;
  logic  [NumSlots-1:0][    NumPorts-1:0]                   pend_q;
  logic  [NumSlots-1:0][    NumTorus-1:0]                   vc1_q;
  head_t                                                    head_q        [NumSlots];

  logic  [NumSlots-1:0]                                     occ_d;
  logic  [NumSlots-1:0]                                     routed_d;
  logic  [NumSlots-1:0][    NumPorts-1:0]                   pend_d;
  logic  [NumSlots-1:0][    NumTorus-1:0]                   vc1_d;
  logic  [NumSlots-1:0]                                     slot_free;

  // Bank choice from the registered occupancy: the bank with fewer occupied
  // slots, bank 0 on a tie, unless that bank has no free slot of the VC
  logic  [NumBanks-1:0][BankCntWidth-1:0]                   bank_used;
  logic                                                     bank_pick;
  logic  [  NumVcs-1:0][    NumBanks-1:0]                   bank_has_free;
  logic  [  NumVcs-1:0][    NumBanks-1:0][SlotIdxWidth-1:0] bank_free_idx;
  logic  [  NumVcs-1:0]                                     vc_bank;
  logic  [  NumVcs-1:0]                                     pool_has_free;

  always_comb begin
    bank_used = '0;
    for (int s = 0; s < NumSlots; s++) begin
      bank_used[s%NumBanks] += BankCntWidth'(occ_q[s]);
    end
  end

  assign bank_pick = (bank_used[1] < bank_used[0]);

  for (genvar vc = 0; vc < NumVcs; vc++) begin : g_pool_free
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_free
      half_vec_t free_vec;
      half_vec_t free_first;

      for (genvar half = 0; half < BankSlots; half++) begin : g_free
        assign free_vec[half] = !occ_q[vc*SlotsPerVc+half*NumBanks+bank];
      end

      assign free_first = first_one(free_vec);
      assign bank_has_free[vc][bank] = |free_vec;

      always_comb begin
        bank_free_idx[vc][bank] = SlotIdxWidth'(bank);
        for (int half = 0; half < BankSlots; half++) begin
          bank_free_idx[vc][bank] |= free_first[half] ? SlotIdxWidth'(half * NumBanks) : '0;
        end
      end
    end

    assign pool_has_free[vc] = |bank_has_free[vc];
    assign vc_bank[vc] = !bank_has_free[vc][0] || (bank_has_free[vc][1] && bank_pick);
  end

  // Arrival
  logic                 arr_valid;
  logic [  VcWidth-1:0] arr_vc;
  logic [FlitWidth-1:0] arr_flit;
  logic                 arr_vc_ok;
  logic                 arr_take;
  logic                 arr_bank;
  logic [SlotWidth-1:0] arr_slot;

  assign arr_valid = link.valid;
  assign arr_vc    = link.vc;
  assign arr_flit  = link.flit;

  // The local input has no VC1 pool, so VC1 from the local port is treated as VC3
  assign arr_vc_ok = (arr_vc != VcWidth'(3)) && !(IsLocal && (arr_vc == VcWidth'(Vc1)));

  always_comb begin
    arr_take = 1'b0;
    arr_bank = 1'b0;
    arr_slot = '0;
    if (arr_vc_ok) begin
      arr_take = arr_valid && port_on && pool_has_free[arr_vc];
      arr_bank = vc_bank[arr_vc];
      arr_slot = {arr_vc, bank_free_idx[arr_vc][arr_bank]};
    end
  end

  // Header sideband
  always_ff @(posedge clk) begin
    if (arr_take) head_q[arr_slot] <= arr_flit[FlitWidth-1:HeadLsb];
  end

  // Slot memory: bank slot % 2, word slot / 2
  logic [ NumBanks-1:0]                mem_wr_en;
  logic [WordWidth-1:0]                mem_wr_addr;
  logic [ NumBanks-1:0]                mem_rd_en;
  logic [ NumBanks-1:0][WordWidth-1:0] mem_rd_addr;

  assign mem_wr_addr = arr_slot[SlotWidth-1:1];

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    assign mem_wr_en[bank]   = arr_take && (arr_bank == bank[0]);
    assign mem_rd_en[bank]   = slot.rd_valid[bank];
    assign mem_rd_addr[bank] = slot.rd_slot[bank][SlotWidth-1:1];

    fa_slot_mem #(
        .Words(BankWords)
    ) u_slot_mem (
        .clk    (clk),
        .rd_en  (mem_rd_en[bank]),
        .rd_addr(mem_rd_addr[bank]),
        .rd_data(nom.flit[bank]),
        .wr_en  (mem_wr_en[bank]),
        .wr_addr(mem_wr_addr),
        .wr_data(arr_flit)
    );
  end

  // Arrival-order queue of unrouted slots
  logic [    SlotWidth-1:0] order_q      [NumSlots];
  logic [OrderCntWidth-1:0] order_cnt_q;
  logic                     order_empty;
  logic                     order_pop;
  logic                     order_push;
  logic [OrderCntWidth-1:0] order_wr_pos;

  assign order_empty = (order_cnt_q == '0);

  // A queued flit is offered from its header alone
  assign route.rq_valid = port_on && (order_empty ? arr_take : 1'b1);
  assign route.rq_slot  = order_empty ? arr_slot : order_q[0];
  assign route.rq_flit  = order_empty ? arr_flit : head_flit(head_q[order_q[0]]);

  assign order_pop    = route.rq_take && !order_empty;
  assign order_push   = arr_take && !(order_empty && route.rq_take);
  assign order_wr_pos = order_cnt_q - OrderCntWidth'(order_pop);

  always_ff @(posedge clk) begin
    for (int pos = 0; pos < NumSlots; pos++) begin
      if (order_push && (order_wr_pos == OrderCntWidth'(pos))) begin
        order_q[pos] <= arr_slot;
      end else if (order_pop && (pos < NumSlots - 1)) begin
        order_q[pos] <= order_q[(pos+1)%NumSlots];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !port_on) begin
      order_cnt_q <= '0;
    end else begin
      order_cnt_q <= order_cnt_q + OrderCntWidth'(order_push) - OrderCntWidth'(order_pop);
    end
  end

  // VC2 age matrix: bit j of row i is set when slot j is older than slot i
  pool_vec_t                    vc2_occ;
  pool_vec_t [  SlotsPerVc-1:0] vc2_older_q;
  pool_vec_t                    vc2_head;
  logic                         vc2_arrival;
  logic      [SlotIdxWidth-1:0] vc2_arr_idx;

  assign vc2_occ     = occ_q[Vc2Base+:SlotsPerVc];
  assign vc2_arrival = arr_take && (arr_vc == VcWidth'(Vc2));
  assign vc2_arr_idx = arr_slot[SlotIdxWidth-1:0];

  for (genvar idx = 0; idx < SlotsPerVc; idx++) begin : g_vc2_head
    assign vc2_head[idx] = vc2_occ[idx] && !(|(vc2_older_q[idx] & vc2_occ));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vc2_older_q <= '0;
    end else if (vc2_arrival) begin
      for (int row = 0; row < SlotsPerVc; row++) begin
        vc2_older_q[row][vc2_arr_idx] <= 1'b0;
      end
      vc2_older_q[vc2_arr_idx] <= vc2_occ;
    end
  end

  // Departures and route results
  logic [NumBanks-1:0]               sel_hit_valid;
  logic [NumBanks-1:0][NumSlots-1:0] dep_hit;
  logic [NumSlots-1:0]               dep_any;
  logic [NumSlots-1:0][NumPorts-1:0] dep_branch;
  logic [NumSlots-1:0]               res_at;
  logic [NumSlots-1:0]               res_merge;

  assign sel_hit_valid = slot.sel_valid & {NumBanks{port_on}};

  always_comb begin
    dep_any    = '0;
    dep_branch = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int s = 0; s < NumSlots; s++) begin
        dep_hit[bank][s] = sel_hit_valid[bank] && (slot.sel_slot[bank] == SlotWidth'(s));
        dep_any[s] |= dep_hit[bank][s];
        dep_branch[s] |= dep_hit[bank][s] ? slot.depart[bank] : '0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      res_at[s] = route.res_valid && (route.res_slot == SlotWidth'(s)) && occ_q[s] && !routed_q[s];
      res_merge[s] = res_at[s] && !route.res_free;
    end
  end

  // Slot state update
  always_comb begin
    occ_d     = occ_q;
    routed_d  = routed_q;
    pend_d    = pend_q;
    vc1_d     = vc1_q;
    slot_free = '0;

    for (int s = 0; s < NumSlots; s++) begin
      if (routed_q[s]) begin
        pend_d[s]    = pend_q[s] & ~out_off & ~dep_branch[s];
        slot_free[s] = (pend_d[s] == '0);
      end else if (res_at[s]) begin
        if (route.res_free) begin
          slot_free[s] = 1'b1;
        end else begin
          routed_d[s] = 1'b1;
          pend_d[s]   = route.res_branch;
          vc1_d[s]    = route.res_vc1;
        end
      end

      if (slot_free[s]) begin
        occ_d[s]    = 1'b0;
        routed_d[s] = 1'b0;
        pend_d[s]   = '0;
      end

      if (arr_take && (arr_slot == SlotWidth'(s))) occ_d[s] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !port_on) begin
      occ_q    <= '0;
      routed_q <= '0;
      pend_q   <= '0;
      vc1_q    <= '0;
    end else begin
      occ_q    <= occ_d;
      routed_q <= routed_d;
      pend_q   <= pend_d;
      vc1_q    <= vc1_d;
    end
  end

  // Allocator view, with this cycle's route result merged in
  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      slot.pend[s] = pend_q[s] | (res_merge[s] ? route.res_branch : '0);
      slot.vc1[s]  = res_merge[s] ? route.res_vc1 : vc1_q[s];
    end
    for (int idx = 0; idx < SlotsPerVc; idx++) begin
      if (!vc2_head[idx]) slot.pend[Vc2Base+idx] = '0;
    end
  end

  always_comb begin
    slot.vc2_resp = 1'b0;
    nom.vc2_wait  = '0;
    for (int idx = 0; idx < SlotsPerVc; idx++) begin
      slot.vc2_resp |= vc2_head[idx] && is_response(head_flit(head_q[Vc2Base+idx]));
      nom.vc2_wait |= vc2_head[idx] ? pend_q[Vc2Base+idx] : '0;
    end
  end

  assign slot.port_on = port_on;

  // Credit return
  logic [NumVcs-1:0][PoolCntWidth-1:0] return_cnt_q;
  logic [NumVcs-1:0][ ReturnWidth-1:0] return_sum;
  logic [NumVcs-1:0]                   credit_d;
  logic [NumVcs-1:0]                   credit_q;
  logic                                bubble_new;
  logic                                bubble_wait;
  logic                                bubble_pend_q;
  logic                                bubble_q;

  always_comb begin
    for (int vc = 0; vc < NumVcs; vc++) begin
      return_sum[vc] = ReturnWidth'(return_cnt_q[vc]);
      for (int idx = 0; idx < SlotsPerVc; idx++) begin
        return_sum[vc] += ReturnWidth'(slot_free[vc*SlotsPerVc+idx]);
      end
      credit_d[vc] = (return_sum[vc] != '0);
    end
  end

  // At most one VC2 slot departs in a cycle, because only the head is shown
  assign bubble_new  = slot.bubble && (|(dep_any[Vc2Base+:SlotsPerVc] &
                                         slot_free[Vc2Base+:SlotsPerVc]));
  assign bubble_wait = bubble_pend_q || bubble_new;

  always_ff @(posedge clk) begin
    if (!rst_n || !port_on) begin
      return_cnt_q  <= '0;
      credit_q      <= '0;
      bubble_pend_q <= 1'b0;
      bubble_q      <= 1'b0;
    end else begin
      for (int vc = 0; vc < NumVcs; vc++) begin
        return_cnt_q[vc] <= PoolCntWidth'(return_sum[vc] - ReturnWidth'(credit_d[vc]));
      end
      credit_q      <= credit_d;
      bubble_pend_q <= bubble_wait && !credit_d[Vc2];
      bubble_q      <= bubble_wait && credit_d[Vc2];
    end
  end

  assign link.credit = credit_q;
  assign link.bubble = bubble_q;

  // Flush unit view, with the parity from the sideband
  always_comb begin
    flush_src.pend_spike = '0;
    for (int s = 0; s < Vc2Base; s++) begin
      for (int par = 0; par < 2; par++) begin
        if (head_q[s][HeadParity] == par[0]) begin
          for (int out = 0; out < NumTorus; out++) begin
            flush_src.pend_spike[par][out][vc1_q[s][out]] |= pend_q[s][out];
          end
          flush_src.pend_spike[par][PortLocal][0] |= pend_q[s][PortLocal];
        end
      end
    end
  end

  assign flush_src.empty = ~|occ_q;

  // Error counts
  logic     [BranchCntWidth-1:0] dis_branch_cnt;
  logic     [     DebtWidth-1:0] dis_branch_sum;
  logic     [     DebtWidth-1:0] dis_branch_debt_q;
  logic     [   ErrIncWidth-1:0] dis_branch_inc;
  err_inc_t                      err_d;
  err_inc_t                      err_q;

  always_comb begin
    dis_branch_cnt = '0;
    for (int s = 0; s < NumSlots; s++) begin
      for (int out = 0; out < NumTorus; out++) begin
        dis_branch_cnt += BranchCntWidth'(pend_q[s][out] && out_off[out]);
      end
    end
  end

  // A port disable can remove more branches in one cycle than one increment
  // holds, so we carry the rest over to the following cycles.
  assign dis_branch_sum = dis_branch_debt_q + DebtWidth'(dis_branch_cnt);

  always_comb begin
    dis_branch_inc = dis_branch_sum[ErrIncWidth-1:0];
    if (dis_branch_sum > DebtWidth'(ErrIncMax)) dis_branch_inc = ErrIncWidth'(ErrIncMax);
  end

  always_comb begin
    err_d                    = '0;
    err_d[ErrDeadChannel]    = ErrIncWidth'(arr_valid && !port_on);
    err_d[ErrBadVc]          = ErrIncWidth'(arr_valid && port_on && !arr_vc_ok);
    err_d[ErrSlotOverflow]   = ErrIncWidth'(arr_valid && port_on && arr_vc_ok && !arr_take);
    err_d[ErrDisabledBranch] = dis_branch_inc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q             <= '0;
      dis_branch_debt_q <= '0;
    end else begin
      err_q             <= err_d;
      dis_branch_debt_q <= dis_branch_sum - DebtWidth'(dis_branch_inc);
    end
  end

  assign err = err_q;

endmodule
