// Progress harness: the input and output stages of the reduced router with free slot state
//
// The pending branches, credits, tokens and room of the east, west and local
// ports are free inputs, held only by rules of the input port, the route unit
// and the output ports that the loss and credit proofs establish on the
// router. We follow one branch of one slot and count the cycles in which it is
// eligible without leaving.

module fa_formal_alloc
  import fa_pkg::*;
#(
    parameter int unsigned SlotsPerVc = 2,
    parameter int unsigned ProgressBound = 16,
    localparam int unsigned NumSlots = fa_pkg::NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots)
) (
    input logic clk,

    // Slot state and room of the east, west and local ports
    input logic [2:0][NumSlots-1:0][2:0] pend_in,
    input logic [2:0][NumSlots-1:0]      occ_in,
    input logic [2:0]                    vc2_resp_in,
    input logic [1:0][  NumVcs-1:0]      cred_avail_in,
    input logic [1:0]                    cred_nonmark_in,
    input logic [1:0]                    mark_last_in,
    input logic                          ej_room,
    input logic                          mq_room,
    input logic [2:0]                    tok_valid_in,

    // Port enables, datelines and the tracked branch, held after the first cycle
    input logic [          1:0] port_en_in,
    input logic [          1:0] dateline_in,
    input logic [          1:0] sym_in,
    input logic [SlotWidth-1:0] sym_slot,
    input logic [          1:0] sym_out,

    // Start of the repeat that the lasso check looks for
    input logic snap
);

  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;
  localparam int unsigned NumIn = 3;

  function automatic int unsigned port_of(input int unsigned index);
    return (index < 2) ? index : PortLocal;
  endfunction

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Held choices
  logic [          1:0] port_en_q;
  logic [          1:0] dateline_q;
  logic [          1:0] sym_in_q;
  logic [SlotWidth-1:0] sym_slot_q;
  logic [          1:0] sym_out_q;

  always_ff @(posedge clk) begin
    port_en_q  <= port_en_in;
    dateline_q <= dateline_in;
    sym_in_q   <= sym_in;
    sym_slot_q <= sym_slot;
    sym_out_q  <= sym_out;
  end

  always_comb begin
    assume (sym_in < 2'd3 && sym_out < 2'd3 && sym_slot < SlotWidth'(NumSlots));
    if (!init_q) begin
      assume (port_en_in == port_en_q && dateline_in == dateline_q);
      assume (sym_in == sym_in_q && sym_slot == sym_slot_q && sym_out == sym_out_q);
    end
  end

  cfg_t cfg;

  always_comb begin
    cfg         = '0;
    cfg.enable  = 1'b1;
    cfg.port_en = {2'b00, port_en_in};
  end

  // Route rules: which branches a slot of each pool can hold, and their VCs.
  // A disabled input holds none, the local input has no VC1 pool, VC0 of a
  // dateline input is dead, and a management flit from a torus input goes
  // straight on or to the local output.
  logic [NumIn-1:0][NumVcs-1:0][NumIn-1:0] legal;
  logic [NumIn-1:0][NumVcs-1:0][NumIn-1:0] legal_vc1;

  always_comb begin
    for (int k = 0; k < NumIn; k++) begin
      for (int v = 0; v < NumVcs; v++) begin
        for (int m = 0; m < NumIn; m++) begin
          logic    [PortWidth-1:0] in_port;
          logic    [PortWidth-1:0] out_port;
          branch_t                 rule;
          logic                    out_on;
          in_port = PortWidth'(port_of(k));
          out_port = PortWidth'(port_of(m));
          rule = spike_branch(in_port, (k < 2) && (v == Vc1), out_port, (m < 2) && dateline_in[m]);
          out_on = ((m == 2) || port_en_in[m]) && ((k == 2) || port_en_in[k]);
          legal_vc1[k][v][m] = rule.vc1;
          if (v == Vc2) begin
            legal[k][v][m] = out_on && (k == 2 || m == 2 || mgmt_continues(in_port, out_port));
          end else if (k == 2 && v == Vc1) begin
            legal[k][v][m] = 1'b0;
          end else if (k < 2 && v == Vc0 && dateline_in[k]) begin
            legal[k][v][m] = 1'b0;
          end else begin
            legal[k][v][m] = out_on && rule.legal;
          end
        end
      end
    end
  end

  // North and south do not exist, so their signals are constant
  logic [NumPorts-1:0][NumSlots-1:0][NumPorts-1:0] pend;
  logic [NumPorts-1:0][NumSlots-1:0][NumTorus-1:0] vc1;
  logic [NumPorts-1:0]                             vc2_resp;
  logic [NumPorts-1:0]                             port_on;
  logic [NumPorts-1:0]                             tok_valid;

  always_comb begin
    pend      = '0;
    vc1       = '0;
    vc2_resp  = '0;
    port_on   = '0;
    tok_valid = '0;
    for (int k = 0; k < NumIn; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int m = 0; m < NumIn; m++) begin
          pend[port_of(k)][s][port_of(m)] = pend_in[k][s][m];
          if (m < 2 && s < Vc2Base) vc1[port_of(k)][s][m] = legal_vc1[k][s/SlotsPerVc][m];
        end
      end
      vc2_resp[port_of(k)]  = vc2_resp_in[k];
      tok_valid[port_of(k)] = tok_valid_in[k];
    end
    port_on[1:0]       = port_en_in;
    port_on[PortLocal] = 1'b1;
  end

  // Stages under proof
  fa_slot_if #(.SlotsPerVc(SlotsPerVc)) slot[NumPorts] ();
  fa_nom_if #(.SlotsPerVc(SlotsPerVc)) nom[NumPorts] ();
  fa_grant_if grant[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_mq_if mq ();
  fa_tok_if tok ();

  for (genvar p = 0; p < NumPorts; p++) begin : g_input
    assign slot[p].pend     = pend[p];
    assign slot[p].vc1      = vc1[p];
    assign slot[p].vc2_resp = vc2_resp[p];
    assign slot[p].port_on  = port_on[p];
    assign nom[p].flit      = '0;
    assign nom[p].vc2_wait  = '0;

    if (p < 2 || p == PortLocal) begin : g_stage
      fa_alloc_in #(
          .PortId    (p),
          .SlotsPerVc(SlotsPerVc)
      ) u_alloc_in (
          .clk  (clk),
          .rst_n(rst_n),
          .slot (slot[p]),
          .nom  (nom[p]),
          .grant(grant),
          .out  (out),
          .ej   (ej),
          .mq   (mq)
      );
    end else begin : g_absent
      assign nom[p].valid  = '0;
      assign nom[p].slot   = '0;
      assign nom[p].branch = '0;
      assign nom[p].vc     = '0;
      assign nom[p].pool   = '0;
      assign nom[p].resp   = '0;
    end
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_output
    if (o < 2) begin : g_stage
      assign out[o].cred_avail   = cred_avail_in[o];
      assign out[o].cred_nonmark = cred_nonmark_in[o];
      assign out[o].mark_last    = mark_last_in[o];

      fa_alloc_out #(
          .PortId    (o),
          .SlotsPerVc(SlotsPerVc)
      ) u_alloc_out (
          .clk  (clk),
          .rst_n(rst_n),
          .cfg  (cfg),
          .nom  (nom),
          .grant(grant[o]),
          .out  (out[o]),
          .tok  (tok)
      );
    end else begin : g_absent
      assign out[o].cred_avail   = '0;
      assign out[o].cred_nonmark = 1'b0;
      assign out[o].mark_last    = 1'b0;
      assign grant[o].grant      = '0;
      assign grant[o].mark       = 1'b0;
    end
  end

  fa_alloc_local #(
      .SlotsPerVc(SlotsPerVc)
  ) u_alloc_local (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .nom  (nom),
      .grant(grant[PortLocal]),
      .ej   (ej),
      .mq   (mq),
      .tok  (tok)
  );

  assign ej.room    = ej_room;
  assign mq.room    = mq_room;
  assign tok.valid  = tok_valid;
  assign tok.vc1    = '0;
  assign tok.parity = 1'b0;

  // Departures of every slot, as the input port applies them
  logic [NumPorts-1:0][NumSlots-1:0][NumPorts-1:0] departed;

  for (genvar p = 0; p < NumPorts; p++) begin : g_departed
    always_comb begin
      departed[p] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (slot[p].sel_valid[b]) departed[p][slot[p].sel_slot[b]] |= slot[p].depart[b];
      end
    end
  end

  // Input port rules. A slot holds only legal branches. While it has pending
  // branches it keeps them until each departs, and only a slot without any
  // may show a new route result. Only the VC2 head shows its branch, a
  // management flit has one branch, and the head's type does not change while
  // it is shown.
  logic [NumPorts-1:0][  NumSlots-1:0][NumPorts-1:0] pend_q;
  logic [NumPorts-1:0][  NumSlots-1:0][NumPorts-1:0] departed_q;
  logic [NumPorts-1:0][SlotsPerVc-1:0]               vc2_shown;
  logic [NumPorts-1:0][SlotsPerVc-1:0]               vc2_shown_q;
  logic [NumPorts-1:0]                               vc2_resp_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < SlotsPerVc; k++) begin
        vc2_shown[p][k] = (pend[p][Vc2Base+k] != '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q      <= '0;
      departed_q  <= '0;
      vc2_shown_q <= '0;
      vc2_resp_q  <= '0;
    end else begin
      pend_q      <= pend;
      departed_q  <= departed;
      vc2_shown_q <= vc2_shown;
      vc2_resp_q  <= vc2_resp;
    end
  end

  // Occupancy. A slot with branches is occupied, and the local input never
  // fills its VC1 pool. One flit per cycle is written, into the slot that the
  // bank choice of the input port takes from the occupancy of that cycle. A
  // slot is freed when its last branch departs or, shown_last it is routed, when
  // the route stage drops it.
  logic [NumIn-1:0][NumSlots-1:0] occ_q;
  logic [NumIn-1:0][NumSlots-1:0] arrival_slot;

  always_ff @(posedge clk) begin
    occ_q <= rst_n ? occ_in : '0;
  end

  for (genvar k = 0; k < NumIn; k++) begin : g_bank_choice
    always_comb begin
      logic [NumBanks-1:0][SlotWidth:0] used;
      logic                             pick_odd;
      used = '0;
      for (int s = 0; s < NumSlots; s++) used[s%NumBanks] += (SlotWidth + 1)'(occ_q[k][s]);
      pick_odd = (used[1] < used[0]);
      arrival_slot[k] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        logic [NumBanks-1:0] has_free;
        logic                bank;
        has_free = '0;
        for (int idx = 0; idx < SlotsPerVc; idx++) begin
          if (!occ_q[k][v*SlotsPerVc+idx]) has_free[idx%NumBanks] = 1'b1;
        end
        bank = !has_free[0] || (has_free[1] && pick_odd);
        for (int idx = SlotsPerVc - 1; idx >= 0; idx--) begin
          if (!occ_q[k][v*SlotsPerVc+idx] && (idx % NumBanks) == int'(bank)) begin
            for (int other = 0; other < SlotsPerVc; other++) begin
              arrival_slot[k][v*SlotsPerVc+other] = 1'b0;
            end
            arrival_slot[k][v*SlotsPerVc+idx] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumIn; k++) begin
      logic [NumSlots-1:0] written;
      written = occ_in[k] & ~occ_q[k];
      assume ((written & (written - 1'b1)) == '0);
      assume ((written & ~arrival_slot[k]) == '0);
      for (int s = 0; s < NumSlots; s++) begin
        logic [NumPorts-1:0] shown_last;
        logic [NumPorts-1:0] shown_now;
        shown_last = pend_q[port_of(k)][s];
        shown_now  = pend[port_of(k)][s];
        assume ((pend_in[k][s] & ~legal[k][s/SlotsPerVc]) == '0);
        if (shown_now != '0) assume (occ_in[k][s]);
        if (k == 2 && s / SlotsPerVc == Vc1) assume (!occ_in[k][s]);
        if ((shown_last != '0) && ((shown_last & ~departed_q[port_of(k)][s]) == '0)) begin
          assume (!occ_in[k][s]);
        end
        if ((shown_last != '0) && ((shown_last & ~departed_q[port_of(k)][s]) != '0)) begin
          assume (occ_in[k][s]);
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) begin
      assume ((vc2_shown[p] & (vc2_shown[p] - 1'b1)) == '0);
      for (int k = 0; k < SlotsPerVc; k++) begin
        assume ((pend[p][Vc2Base+k] & (pend[p][Vc2Base+k] - 1'b1)) == '0);
      end
      if ((vc2_shown[p] & vc2_shown_q[p]) != '0) assume (vc2_resp[p] == vc2_resp_q[p]);
      for (int s = 0; s < NumSlots; s++) begin
        if (pend_q[p][s] != '0) assume (pend[p][s] == (pend_q[p][s] & ~departed_q[p][s]));
      end
    end
  end

  // Output rules. A disabled output has no credit, and a VC2 mark is a VC2
  // credit. Room is lost only in the cycle after a send on that VC or queue,
  // a granted flit or a token or marker.
  logic [1:0][NumVcs-1:0] spent_q;
  logic [1:0][NumVcs-1:0] cred_avail_q;
  logic                   ej_push_q;
  logic                   mq_push_q;
  logic                   ej_room_q;
  logic                   mq_room_q;

  for (genvar o = 0; o < 2; o++) begin : g_spent
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      always_ff @(posedge clk) begin
        spent_q[o][v] <= rst_n && ((out[o].send_valid && out[o].send_vc == VcWidth'(v)) ||
            (tok_valid[o] && v == Vc0));
      end
    end
  end

  always_ff @(posedge clk) begin
    cred_avail_q <= rst_n ? cred_avail_in : '0;
    ej_push_q    <= rst_n && (ej.push_valid || tok_valid[PortLocal]);
    mq_push_q    <= rst_n && mq.push_valid;
    ej_room_q    <= rst_n && ej_room;
    mq_room_q    <= rst_n && mq_room;
  end

  always_comb begin
    for (int o = 0; o < 2; o++) begin
      if (!port_en_in[o]) assume (cred_avail_in[o] == '0);
      // A reserved credit is room for entering flits only
      if (mark_last_in[o]) assume (cred_avail_in[o][Vc2]);
      for (int v = 0; v < NumVcs; v++) begin
        if (cred_avail_q[o][v] && !spent_q[o][v]) assume (cred_avail_in[o][v]);
      end
    end
    if (ej_room_q && !ej_push_q) assume (ej_room);
    if (mq_room_q && !mq_push_q) assume (mq_room);
  end

  // Tracked branch
  logic [NumIn-1:0][NumIn-1:0] view_pend;
  logic [NumIn-1:0][NumIn-1:0] view_room;
  logic [NumIn-1:0][NumIn-1:0] view_left;

  for (genvar k = 0; k < NumIn; k++) begin : g_in
    localparam int unsigned P = port_of(k);

    for (genvar m = 0; m < NumIn; m++) begin : g_out
      localparam int unsigned O = port_of(m);

      assign view_pend[k][m] = pend[P][sym_slot][O];
      assign view_left[k][m] = departed[P][sym_slot][O];

      // Room of the branch by the output's state of this cycle
      if (O == PortLocal) begin : g_local
        assign view_room[k][m] = (sym_slot >= SlotWidth'(Vc2Base)) ?
            (vc2_resp[P] || mq_room) : ej_room;
      end else begin : g_torus
        logic vc2_room;

        if (mgmt_continues(PortWidth'(P), PortWidth'(O))) begin : g_straight
          assign vc2_room = cred_avail_in[O][Vc2];
        end else begin : g_enter
          assign vc2_room = cred_nonmark_in[O];
        end

        assign view_room[k][m] = (sym_slot >= SlotWidth'(Vc2Base)) ? vc2_room :
            cred_avail_in[O][vc1[P][sym_slot][O] ? Vc1 : Vc0];
      end
    end
  end

  logic t_eligible;
  logic t_left;

  assign t_left = view_left[sym_in][sym_out];
  assign t_eligible = view_pend[sym_in][sym_out] && view_room[sym_in][sym_out] &&
      !tok_valid_in[sym_out];

  // Progress bound
  logic [$clog2(ProgressBound+1)-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !(t_eligible && !t_left)) begin
      wait_q <= '0;
    end else if (32'(wait_q) < ProgressBound) begin
      wait_q <= wait_q + 1'b1;
    end
  end

`ifdef FA_PROGRESS_LASSO
  // Lasso: the whole state of the stages and of the rules comes back to the
  // value it had at snap while the tracked branch waits in every cycle. The
  // inputs between the two points can then be repeated for ever. No token or
  // marker may appear in between, because a channel sends one per step and a
  // repeat with tokens would block an output more often than a router can. At
  // this size an input stage holds 231 bits and the rest of the state about
  // 1,400, well inside the widths below.
  localparam int unsigned StageBits = 512;
  localparam int unsigned RestBits = 2048;
  localparam int unsigned StateBits = NumIn * StageBits + RestBits;

  logic [    NumIn-1:0][StageBits-1:0] stage_state;
  logic [StateBits-1:0]                state_now;
  logic [StateBits-1:0]                state_snap_q;
  logic                                snapped_q;
  logic                                kept_q;

  for (genvar k = 0; k < NumIn; k++) begin : g_stage_state
    localparam int unsigned P = port_of(k);
    localparam int unsigned BankSlots = NumSlots / NumBanks;

    logic [NumBanks-1:0][ NumPorts-1:0][ NumVcs-1:0][BankSlots-1:0] slot_masks;
    logic [NumBanks-1:0][ NumPorts-1:0][ NumVcs-1:0]                vc_masks;
    logic [NumBanks-1:0][BankSlots-1:0]                             picks;
    logic [NumBanks-1:0][ NumPorts-1:0]                             outs;
    logic [NumBanks-1:0][   NumVcs-1:0]                             classes;
    logic [NumBanks-1:0][ NumPorts-1:0]                             branches;
    logic [NumBanks-1:0][ NumTorus-1:0][VcWidth-1:0]                vcs;

    `define FA_IN g_input[P].g_stage.u_alloc_in
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign picks[b]    = `FA_IN.pick_q[b];
      assign outs[b]     = `FA_IN.out_q[b];
      assign classes[b]  = `FA_IN.class_q[b];
      assign branches[b] = `FA_IN.branch_q[b];
      assign vcs[b]      = `FA_IN.vc_q[b];
      for (genvar o = 0; o < NumPorts; o++) begin : g_out
        assign vc_masks[b][o] = `FA_IN.vc_mask_q[b][o];
        for (genvar v = 0; v < NumVcs; v++) begin : g_vc
          assign slot_masks[b][o][v] = `FA_IN.slot_mask_q[b][o][v];
        end
      end
    end

    assign stage_state[k] = StageBits'({
      `FA_IN.valid_q,
      `FA_IN.slot_q,
      picks,
      outs,
      classes,
      `FA_IN.repeat_q,
      branches,
      vcs,
      `FA_IN.pool_q,
      `FA_IN.resp_q,
      `FA_IN.lead_q,
      `FA_IN.blocked_q,
      `FA_IN.first_q,
      `FA_IN.out_mask_q,
      vc_masks,
      `FA_IN.hold_q,
      slot_masks
    });
    `undef FA_IN
  end

  assign state_now = {
    stage_state,
    RestBits'({
      g_output[0].g_stage.u_alloc_out.u_grant.u_group_arb.order_q,
      g_output[0].g_stage.u_alloc_out.u_grant.g_req_arb[0].u_req_arb.order_q,
      g_output[0].g_stage.u_alloc_out.u_grant.g_req_arb[1].u_req_arb.order_q,
      g_output[0].g_stage.u_alloc_out.u_grant.g_req_arb[2].u_req_arb.order_q,
      g_output[0].g_stage.u_alloc_out.u_grant.owed_q[0],
      g_output[0].g_stage.u_alloc_out.u_grant.armed_q[0],
      g_output[0].g_stage.u_alloc_out.u_grant.owed_q[1],
      g_output[0].g_stage.u_alloc_out.u_grant.armed_q[1],
      g_output[0].g_stage.u_alloc_out.u_grant.owed_q[2],
      g_output[0].g_stage.u_alloc_out.u_grant.armed_q[2],
      g_output[0].g_stage.u_alloc_out.u_grant.last_valid_q,
      g_output[0].g_stage.u_alloc_out.u_grant.last_req_q,
      g_output[0].g_stage.u_alloc_out.u_grant.last_slot_q,
      g_output[1].g_stage.u_alloc_out.u_grant.u_group_arb.order_q,
      g_output[1].g_stage.u_alloc_out.u_grant.g_req_arb[0].u_req_arb.order_q,
      g_output[1].g_stage.u_alloc_out.u_grant.g_req_arb[1].u_req_arb.order_q,
      g_output[1].g_stage.u_alloc_out.u_grant.g_req_arb[2].u_req_arb.order_q,
      g_output[1].g_stage.u_alloc_out.u_grant.owed_q[0],
      g_output[1].g_stage.u_alloc_out.u_grant.armed_q[0],
      g_output[1].g_stage.u_alloc_out.u_grant.owed_q[1],
      g_output[1].g_stage.u_alloc_out.u_grant.armed_q[1],
      g_output[1].g_stage.u_alloc_out.u_grant.owed_q[2],
      g_output[1].g_stage.u_alloc_out.u_grant.armed_q[2],
      g_output[1].g_stage.u_alloc_out.u_grant.last_valid_q,
      g_output[1].g_stage.u_alloc_out.u_grant.last_req_q,
      g_output[1].g_stage.u_alloc_out.u_grant.last_slot_q,
      u_alloc_local.u_grant.u_group_arb.order_q,
      u_alloc_local.u_grant.g_req_arb[0].u_req_arb.order_q,
      u_alloc_local.u_grant.g_req_arb[1].u_req_arb.order_q,
      u_alloc_local.u_grant.owed_q[0],
      u_alloc_local.u_grant.armed_q[0],
      u_alloc_local.u_grant.owed_q[1],
      u_alloc_local.u_grant.armed_q[1],
      u_alloc_local.u_grant.last_valid_q,
      u_alloc_local.u_grant.last_req_q,
      u_alloc_local.u_grant.last_slot_q,
      pend_q,
      departed_q,
      vc2_shown_q,
      vc2_resp_q,
      occ_q,
      spent_q,
      cred_avail_q,
      ej_push_q,
      mq_push_q,
      ej_room_q,
      mq_room_q
    })
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapped_q <= 1'b0;
      kept_q    <= 1'b0;
    end else if (!snapped_q && snap) begin
      snapped_q    <= 1'b1;
      kept_q       <= t_eligible && !t_left && (tok_valid_in == '0);
      state_snap_q <= state_now;
    end else if (snapped_q) begin
      kept_q <= kept_q && t_eligible && !t_left && (tok_valid_in == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert property (!(snapped_q && kept_q && t_eligible && !t_left &&
                         (state_now == state_snap_q)));
    end
  end
`elsif FA_PROGRESS_COVER
  always_ff @(posedge clk) begin
    if (rst_n) cover property (32'(wait_q) == ProgressBound - 1);
  end
`else
  always_ff @(posedge clk) begin
    if (rst_n) assert property (32'(wait_q) < ProgressBound);
  end
`endif

endmodule
