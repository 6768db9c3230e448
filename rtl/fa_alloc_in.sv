// Input stage of the allocator for one input. In cycle 1 each slot memory bank
// nominates one of its slots with every pending branch that has room, and the
// bank that goes first leaves its outputs out of the other bank's choice. In
// cycle 2 the registered nominations go to the output stages, and the grants
// that come back are the departures and move each bank's pointers.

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

  // The output pointers share these vectors, so they are never narrower than
  // NumPorts, also in the reduced build with three slots per bank
  localparam int unsigned VecWidth = (BankSlots > NumPorts) ? BankSlots : NumPorts;

  typedef logic [VecWidth-1:0] vec_t;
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

  function automatic vec_t mask_at(input vec_t onehot);
    return prefix_or(onehot);
  endfunction

  function automatic vec_t mask_after(input vec_t onehot);
    return prefix_or(onehot << 1);
  endfunction

  function automatic port_vec_t port_pick(input port_vec_t request, input port_vec_t mask);
    return port_vec_t'(rr_pick(vec_t'(request), vec_t'(mask)));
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

  // Pointers. Each bank has an output pointer, a VC pointer per output and a
  // slot pointer per output and VC.
  typedef logic [NumVcs-1:0] vc_vec_t;

  logic      [NumBanks-1:0][NumPorts-1:0]              out_mask_q;
  vc_vec_t                                             vc_mask_q  [NumBanks] [NumPorts];
  logic      [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0]  hold_q;
  bank_vec_t                                           slot_mask_q[NumBanks] [NumPorts] [NumVcs];

  // Per-output picks of both banks. These do not depend on the chosen output,
  // so they all run in parallel ahead of the serial part. The slots of one
  // output are grouped by the VC their branch takes there, the pool at the
  // local output, so a VC that has room only now and then keeps its own turn.
  bank_vec_t                                           column     [NumBanks] [NumPorts] [NumVcs];
  vc_vec_t                                             vc_has     [NumBanks] [NumPorts];
  vc_vec_t                                             vc_pick    [NumBanks] [NumPorts];
  bank_vec_t                                           pick       [NumBanks] [NumPorts];
  port_vec_t                                           pick_branch[NumBanks] [NumPorts];
  port_vec_t                                           cand_out   [NumBanks];

  function automatic vc_vec_t vc_rr_pick(input vc_vec_t request, input vc_vec_t mask);
    return vc_vec_t'(rr_pick(vec_t'(request), vec_t'(mask)));
  endfunction

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank_pick
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      bank_vec_t vc_slot_pick[NumVcs];

      for (genvar k = 0; k < BankSlots; k++) begin : g_position
        localparam int unsigned S = slot_of(b, k);

        for (genvar v = 0; v < NumVcs; v++) begin : g_vc
          if (o == PortLocal) begin : g_local
            assign column[b][o][v][k] = cand[S][o] && (pool_of(S) == VcWidth'(v));
          end else begin : g_torus
            assign column[b][o][v][k] = cand[S][o] && (branch_vc[S][o] == VcWidth'(v));
          end
        end
      end

      for (genvar v = 0; v < NumVcs; v++) begin : g_vc_pick
        assign vc_has[b][o][v] = (column[b][o][v] != '0);
        assign vc_slot_pick[v] = bank_vec_t'(rr_pick(vec_t'(column[b][o][v]),
                                                     vec_t'(slot_mask_q[b][o][v])));
      end

      assign vc_pick[b][o] = vc_rr_pick(vc_has[b][o], vc_mask_q[b][o]);

      always_comb begin
        pick[b][o] = '0;
        for (int v = 0; v < NumVcs; v++) begin
          pick[b][o] |= vc_slot_pick[v] & {BankSlots{vc_pick[b][o][v]}};
        end
      end

      assign cand_out[b][o] = (vc_has[b][o] != '0);

      always_comb begin
        pick_branch[b][o] = '0;
        for (int k = 0; k < BankSlots; k++) begin
          pick_branch[b][o] |= cand[slot_of(b, k)] & {NumPorts{pick[b][o][k]}};
        end
      end
    end
  end

  // A bank whose nominations have missed their chosen output for UrgentAfter
  // cycles in a row turns urgent. It goes first, keeps to the output it missed
  // and asks the output stages for priority. The round robins alone can fall
  // into a schedule that serves every other request of an output in the cycles
  // in which one slot asks, and this ends it.
  localparam int unsigned UrgentAfter = 8;
  localparam int unsigned MissWidth = $clog2(UrgentAfter + 1);

  logic      [NumBanks-1:0][MissWidth-1:0] miss_cnt_q;
  port_vec_t                               urgent_out_q[NumBanks];
  logic      [NumBanks-1:0]                urgent;
  port_vec_t                               bank_cand   [NumBanks];

  // Only the bank that goes first keeps to its missed output

  for (genvar b = 0; b < NumBanks; b++) begin : g_urgent
    assign urgent[b] = (miss_cnt_q[b] == MissWidth'(UrgentAfter)) &&
        ((cand_out[b] & urgent_out_q[b]) != '0);
    assign bank_cand[b] = urgent[b] ? (cand_out[b] & urgent_out_q[b]) : cand_out[b];
  end

  // Bank order as 2:1 selects in front of the serial part
  logic      first_q;
  logic      lead_bank;
  port_vec_t lead_cand;
  port_vec_t lead_mask;
  port_vec_t lead_pick_branch [NumPorts];
  port_vec_t trail_cand;
  port_vec_t trail_mask;
  port_vec_t trail_pick_branch[NumPorts];

  assign lead_bank  = (urgent == 2'b01) ? 1'b0 : (urgent == 2'b10) ? 1'b1 : first_q;
  assign lead_cand  = lead_bank ? bank_cand[1] : bank_cand[0];
  assign lead_mask  = lead_bank ? out_mask_q[1] : out_mask_q[0];
  assign trail_cand = lead_bank ? cand_out[0] : cand_out[1];
  assign trail_mask = lead_bank ? out_mask_q[0] : out_mask_q[1];

  for (genvar o = 0; o < NumPorts; o++) begin : g_order
    assign lead_pick_branch[o]  = lead_bank ? pick_branch[1][o] : pick_branch[0][o];
    assign trail_pick_branch[o] = lead_bank ? pick_branch[0][o] : pick_branch[1][o];
  end

  // Serial part: the first bank's output and branches, then the second bank's
  // output among what is left
  port_vec_t lead_out;
  port_vec_t lead_branch;
  port_vec_t trail_left;
  port_vec_t trail_out;
  port_vec_t trail_branch;
  port_vec_t blocked;

  assign lead_out = port_pick(lead_cand, lead_mask);

  always_comb begin
    lead_branch = '0;
    for (int o = 0; o < NumPorts; o++) begin
      lead_branch |= lead_pick_branch[o] & {NumPorts{lead_out[o]}};
    end
  end

  assign trail_left = trail_cand & ~lead_branch;
  assign trail_out  = port_pick(trail_left, trail_mask);

  always_comb begin
    trail_branch = '0;
    for (int o = 0; o < NumPorts; o++) begin
      trail_branch |= trail_pick_branch[o] & {NumPorts{trail_out[o]}};
    end
    trail_branch = trail_branch & ~lead_branch;
  end

  assign blocked = lead_branch & trail_cand;

  // Back to banks, and the chosen slot of each bank
  port_vec_t                               chosen_out   [NumBanks];
  port_vec_t                               chosen_branch[NumBanks];
  logic      [NumBanks-1:0]                chosen_valid;
  bank_vec_t                               chosen_pick  [NumBanks];
  vc_vec_t                                 chosen_class [NumBanks];
  logic      [NumBanks-1:0][SlotWidth-1:0] chosen_slot;
  torus_vc_t                               chosen_vc    [NumBanks];
  logic      [NumBanks-1:0][  VcWidth-1:0] chosen_pool;

  for (genvar b = 0; b < NumBanks; b++) begin : g_chosen
    logic [BankIdxWidth-1:0] position;

    assign chosen_out[b]    = (lead_bank == 1'(b)) ? lead_out : trail_out;
    assign chosen_branch[b] = (lead_bank == 1'(b)) ? lead_branch : trail_branch;
    assign chosen_valid[b]  = port_on && (chosen_out[b] != '0);

    always_comb begin
      chosen_pick[b]  = '0;
      chosen_class[b] = '0;
      for (int o = 0; o < NumPorts; o++) begin
        chosen_pick[b] |= pick[b][o] & {BankSlots{chosen_out[b][o]}};
        chosen_class[b] |= vc_pick[b][o] & {NumVcs{chosen_out[b][o]}};
      end
    end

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

    assign slot.rd_valid[b] = chosen_valid[b];
    assign slot.rd_slot[b]  = chosen_slot[b];
  end

  // Nomination registers. The bank that went first and the outputs it took
  // from the other bank are kept for the order update.
  logic      [NumBanks-1:0]                valid_q;
  logic      [NumBanks-1:0][SlotWidth-1:0] slot_q;
  bank_vec_t                               pick_q    [NumBanks];
  port_vec_t                               out_q     [NumBanks];
  vc_vec_t                                 class_q   [NumBanks];
  logic      [NumBanks-1:0]                repeat_q;
  logic      [NumBanks-1:0]                repeat_now;
  port_vec_t                               branch_q  [NumBanks];
  torus_vc_t                               vc_q      [NumBanks];
  logic      [NumBanks-1:0][  VcWidth-1:0] pool_q;
  logic      [NumBanks-1:0]                resp_q;
  logic      [NumBanks-1:0]                urgent_q;
  logic                                    lead_q;
  port_vec_t                               blocked_q;

  for (genvar b = 0; b < NumBanks; b++) begin : g_nom_reg
    always_ff @(posedge clk) begin
      if (!rst_n || !port_on) begin
        valid_q[b]  <= 1'b0;
        slot_q[b]   <= '0;
        pick_q[b]   <= '0;
        out_q[b]    <= '0;
        class_q[b]  <= '0;
        repeat_q[b] <= 1'b0;
        branch_q[b] <= '0;
        vc_q[b]     <= '0;
        pool_q[b]   <= '0;
        resp_q[b]   <= 1'b0;
        urgent_q[b] <= 1'b0;
      end else begin
        valid_q[b]  <= chosen_valid[b];
        slot_q[b]   <= chosen_slot[b];
        pick_q[b]   <= chosen_pick[b];
        out_q[b]    <= chosen_out[b];
        class_q[b]  <= chosen_class[b];
        repeat_q[b] <= repeat_now[b];
        branch_q[b] <= chosen_branch[b];
        vc_q[b]     <= chosen_vc[b];
        pool_q[b]   <= chosen_pool[b];
        resp_q[b]   <= vc2_resp && (chosen_pool[b] == VcWidth'(Vc2));
        urgent_q[b] <= urgent[b];
      end
    end

    assign nom.valid[b]  = valid_q[b] && port_on;
    assign nom.slot[b]   = slot_q[b];
    assign nom.branch[b] = branch_q[b];
    assign nom.vc[b]     = vc_q[b];
    assign nom.pool[b]   = pool_q[b];
    assign nom.resp[b]   = resp_q[b];
    assign nom.urgent[b] = urgent_q[b] && port_on;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !port_on) begin
      lead_q    <= 1'b0;
      blocked_q <= '0;
    end else begin
      lead_q    <= lead_bank;
      blocked_q <= blocked;
    end
  end

  // Departures. The two nominations name disjoint outputs, so each grant
  // belongs to exactly one bank.
  logic [NumBanks-1:0]               live;
  logic [NumBanks-1:0][NumPorts-1:0] depart;

  for (genvar b = 0; b < NumBanks; b++) begin : g_depart
    assign live[b]   = valid_q[b] && port_on;
    assign depart[b] = granted & branch_q[b] & {NumPorts{live[b]}};

    // A nomination of the slot that its chosen output grants in this cycle will
    // be ignored there, and its miss must not hold the slot pointer on a slot
    // that has just been served
    assign repeat_now[b] = (chosen_pick[b] == pick_q[b]) && ((depart[b] & chosen_out[b]) != '0);

    assign slot.depart[b]    = depart[b];
    assign slot.sel_valid[b] = (depart[b] != '0);
    assign slot.sel_slot[b]  = slot_q[b];
  end

  // The straight output took the ring's mark with our VC2 flit
  if (PortId < NumTorus) begin : g_bubble
    localparam int unsigned Straight = int'(opposite_port(PortWidth'(PortId)));

    assign slot.bubble = granted[Straight] && grant_mark[Straight];
  end else begin : g_no_bubble
    assign slot.bubble = 1'b0;
  end

  // Bank order: after the first bank is granted an output that it took from the
  // other bank, the other bank goes first
  logic swap;

  assign swap = ((depart[0] | depart[1]) & blocked_q) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else if (swap) begin
      first_q <= !lead_q;
    end
  end

  // Pointer updates. A grant moves the output pointer past the first granted
  // output, and a miss parks it on the first nominated output. The VC and slot
  // pointers of the chosen output move past the nominated VC and slot at the
  // nomination, because the outcome comes a cycle late and the next nomination
  // should ask for another slot. A miss of the chosen output puts both back on
  // the missed VC and slot and holds them there, so that slot is asked for in
  // every cycle until it is granted or is no longer a candidate. Moving on
  // after a miss lets a slot come round only in every other cycle, and an
  // output that serves this input every other cycle can then miss it for ever.
  for (genvar b = 0; b < NumBanks; b++) begin : g_pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_mask_q[b] <= '0;
      end else if (live[b]) begin
        if (depart[b] != '0) begin
          out_mask_q[b] <= port_vec_t'(mask_after(vec_t'(port_pick(depart[b], out_mask_q[b]))));
        end else begin
          out_mask_q[b] <= port_vec_t'(mask_at(vec_t'(port_pick(branch_q[b], out_mask_q[b]))));
        end
      end
    end

    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      vc_vec_t vc_missed;
      vc_vec_t vc_retry;

      // The VC pointer moves past the VC of each nomination of this output, and
      // a miss parks it on the missed VC while its slot is held
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          vc_mask_q[b][o] <= '0;
        end else if (vc_missed != '0) begin
          vc_mask_q[b][o] <= vc_vec_t'(mask_at(vec_t'(vc_missed)));
        end else if (chosen_valid[b] && chosen_out[b][o] && (vc_retry == '0)) begin
          vc_mask_q[b][o] <= vc_vec_t'(mask_after(vec_t'(chosen_class[b])));
        end
      end

      // Slot pointers of the spike VCs. The VC2 head needs none.
      for (genvar v = 0; v < Vc2; v++) begin : g_vc
        bank_vec_t held;
        logic      now;
        logic      then;
        logic      retry;
        logic      missed;
        logic      served;

        // The held slot is the lowest position of the pointer mask
        assign held   = slot_mask_q[b][o][v] & ~(slot_mask_q[b][o][v] << 1);
        assign now    = chosen_valid[b] && chosen_out[b][o] && chosen_class[b][v];
        assign then   = live[b] && out_q[b][o] && class_q[b][v];
        assign retry  = hold_q[b][o][v] && (chosen_pick[b] == held);
        assign missed = then && !depart[b][o] && !hold_q[b][o][v] && !repeat_q[b];
        assign served = then && depart[b][o] && hold_q[b][o][v] && (pick_q[b] == held);

        assign vc_missed[v] = missed;
        assign vc_retry[v]  = now && retry;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            slot_mask_q[b][o][v] <= '0;
            hold_q[b][o][v]      <= 1'b0;
          end else if (missed) begin
            slot_mask_q[b][o][v] <= bank_vec_t'(mask_at(vec_t'(pick_q[b])));
            hold_q[b][o][v]      <= 1'b1;
          end else if (served) begin
            slot_mask_q[b][o][v] <= bank_vec_t'(mask_after(vec_t'(pick_q[b])));
            hold_q[b][o][v]      <= 1'b0;
          end else if (now && !retry) begin
            slot_mask_q[b][o][v] <= bank_vec_t'(mask_after(vec_t'(chosen_pick[b])));
            hold_q[b][o][v]      <= 1'b0;
          end
        end
      end

      for (genvar v = Vc2; v < NumVcs; v++) begin : g_vc2
        assign slot_mask_q[b][o][v] = '0;
        assign hold_q[b][o][v]      = 1'b0;
        assign vc_missed[v]         = 1'b0;
        assign vc_retry[v]          = 1'b0;
      end
    end
  end

  // Misses of the chosen output in a row, per bank. A repeated nomination of a
  // slot that has just been granted is no miss.
  for (genvar b = 0; b < NumBanks; b++) begin : g_miss
    logic chosen_granted;

    assign chosen_granted = (depart[b] & out_q[b]) != '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !port_on) begin
        miss_cnt_q[b]   <= '0;
        urgent_out_q[b] <= '0;
      end else if (live[b]) begin
        if (chosen_granted) begin
          miss_cnt_q[b] <= '0;
        end else if (!repeat_q[b] && miss_cnt_q[b] != MissWidth'(UrgentAfter)) begin
          miss_cnt_q[b] <= miss_cnt_q[b] + 1'b1;
          if (miss_cnt_q[b] == '0) urgent_out_q[b] <= out_q[b];
        end
      end
    end
  end

endmodule
