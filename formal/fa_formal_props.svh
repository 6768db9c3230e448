// Properties of the reduced router, included into fa_formal_top

`define FA_SLICE(P) u_router.g_input[P].u_input_slice
`define FA_PORT(P) u_router.g_input[P].u_input_slice.u_input_port
`define FA_ROUTE(P) u_router.g_input[P].u_input_slice.u_route_unit

  // Tracked input: 0 east, 1 west, 2 local
  function automatic int unsigned in_port(input int unsigned index);
    return (index < NumX) ? index : PortLocal;
  endfunction

  // Views of the tracked slots, one per present input, selected by sym_in
  logic [NumIn-1:0]                               trk_port_on;
  logic [NumIn-1:0]                               trk_occ;
  logic [NumIn-1:0]                               trk_routed;
  logic [NumIn-1:0][NumPorts-1:0]                 trk_pend;
  logic [NumIn-1:0][NumTorus-1:0]                 trk_vc1;
  logic [NumIn-1:0][FlitWidth-1:0]                trk_flit;
  logic [NumIn-1:0][HeadWidth-1:0]                trk_head;
  logic [NumIn-1:0]                               trk_arrive;
  logic [NumIn-1:0][FlitWidth-1:0]                trk_arr_flit;
  logic [NumIn-1:0]                               trk_res;
  logic [NumIn-1:0]                               trk_res_free;
  logic [NumIn-1:0][NumPorts-1:0]                 trk_res_branch;
  logic [NumIn-1:0][NumTorus-1:0]                 trk_res_vc1;
  logic [NumIn-1:0]                               trk_legal_drop;
  logic [NumIn-1:0]                               trk_dep;
  logic [NumIn-1:0][NumPorts-1:0]                 trk_depart;
  logic [NumIn-1:0][NumBanks-1:0]                 trk_nom;
  logic [NumIn-1:0][NumBanks-1:0][NumPorts-1:0]   trk_nom_branch;
  logic [NumIn-1:0][NumBanks-1:0][FlitWidth-1:0]  trk_nom_flit;
  logic [NumIn-1:0][NumPorts-1:0]                 trk_granted;
  logic [NumIn-1:0][NumPorts-1:0]                 trk_out_off;
  logic [NumIn-1:0]                               trk_dis_counted;
  logic [NumIn-1:0]                               trk2_occ;
  logic [NumIn-1:0]                               trk2_arrive;
  logic [NumIn-1:0]                               trk2_res;
  logic [NumIn-1:0]                               res_any;
  logic [NumIn-1:0][SlotWidth-1:0]                res_slot;

  for (genvar k = 0; k < NumIn; k++) begin : g_view
    localparam int unsigned P = in_port(k);
    err_inc_t                           route_err;
    logic     [NumBanks-1:0][FlitWidth-1:0] bank_word;
    logic     [NumBanks-1:0]                dep_bank;

    assign route_err          = `FA_ROUTE(P).err;
    assign trk_port_on[k]     = `FA_PORT(P).port_on;
    assign trk_occ[k]         = `FA_PORT(P).occ_q[sym_slot];
    assign trk_routed[k]      = `FA_PORT(P).routed_q[sym_slot];
    assign trk_pend[k]        = `FA_PORT(P).pend_q[sym_slot];
    assign trk_vc1[k]         = `FA_PORT(P).vc1_q[sym_slot];
    assign trk_head[k]        = `FA_PORT(P).head_q[sym_slot];

    // Even slots sit in bank 0 and odd slots in bank 1, at word slot / 2
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign bank_word[b] = `FA_PORT(P).g_bank[b].u_slot_mem.g_array.mem[sym_slot[SlotWidth-1:1]];
    end
    assign trk_flit[k]        = bank_word[sym_slot[0]];

    assign trk_arrive[k]      = `FA_PORT(P).arr_take && (`FA_PORT(P).arr_slot == sym_slot);
    assign trk_arr_flit[k]    = `FA_PORT(P).arr_flit;
    assign res_any[k]         = `FA_SLICE(P).route.res_valid;
    assign res_slot[k]        = `FA_SLICE(P).route.res_slot;
    assign trk_res[k]         = res_any[k] && (res_slot[k] == sym_slot) && trk_occ[k] &&
        !trk_routed[k];
    assign trk_res_free[k]    = `FA_SLICE(P).route.res_free;
    assign trk_res_branch[k]  = `FA_SLICE(P).route.res_branch;
    assign trk_res_vc1[k]     = `FA_SLICE(P).route.res_vc1;
    assign trk_legal_drop[k]  = u_router.flush_src[P].tok_valid ||
        (route_err[ErrNoBranch] != '0) || (route_err[ErrBadType] != '0) ||
        (route_err[ErrDeadChannel] != '0) || (route_err[ErrUndeliverable] != '0) ||
        ((res_slot[k] >= SlotWidth'(Vc2Base)) && (route_err[ErrTurn] != '0));

    // Departures of the tracked slot, from either bank's nomination of last cycle
    for (genvar b = 0; b < NumBanks; b++) begin : g_dep
      assign dep_bank[b] = `FA_SLICE(P).slot.sel_valid[b] && trk_port_on[k] &&
          (`FA_SLICE(P).slot.sel_slot[b] == sym_slot);
      assign trk_nom[k][b] = u_router.nom[P].valid[b] && (u_router.nom[P].slot[b] == sym_slot);
      assign trk_nom_branch[k][b] = u_router.nom[P].branch[b];
      assign trk_nom_flit[k][b] = u_router.nom[P].flit[b];
    end

    always_comb begin
      trk_depart[k] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (dep_bank[b]) trk_depart[k] = trk_depart[k] | `FA_SLICE(P).slot.depart[b];
      end
    end

    assign trk_dep[k]         = (dep_bank != '0);
    assign trk_out_off[k]     = `FA_PORT(P).out_off;
    assign trk_dis_counted[k] = (`FA_PORT(P).dis_branch_cnt != '0);
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      assign trk_granted[k][o]  = u_router.grants[o].grant[P];
    end
    assign trk2_occ[k]        = `FA_PORT(P).occ_q[sym_slot2];
    assign trk2_arrive[k]     = `FA_PORT(P).arr_take && (`FA_PORT(P).arr_slot == sym_slot2);
    assign trk2_res[k]        = res_any[k] && (res_slot[k] == sym_slot2);
  end

  logic                                     t_port_on;
  logic                                     t_occ;
  logic                                     t_routed;
  logic [ NumPorts-1:0]                     t_pend;
  logic [ NumTorus-1:0]                     t_vc1;
  spike_flit_t                              t_flit;
  logic [HeadWidth-1:0]                     t_head;
  logic                                     t_arrive;
  logic [FlitWidth-1:0]                     t_arr_flit;
  logic                                     t_res;
  logic                                     t_res_free;
  logic [ NumPorts-1:0]                     t_res_branch;
  logic [ NumTorus-1:0]                     t_res_vc1;
  logic                                     t_legal_drop;
  logic                                     t_dep;
  logic [ NumPorts-1:0]                     t_depart;
  logic [ NumBanks-1:0]                     t_nom;
  logic [ NumBanks-1:0][ NumPorts-1:0]      t_nom_branch;
  logic [ NumBanks-1:0][FlitWidth-1:0]      t_nom_flit;
  logic [ NumPorts-1:0]                     t_granted;
  logic [ NumPorts-1:0]                     t_out_off;
  logic                                     t_dis_counted;
  logic                                     t2_occ;
  logic                                     t2_arrive;
  logic                                     t2_res;
  logic                                     t_res_any;
  logic                                     t_vc2_slot;
  logic [PortWidth-1:0]                     t_in_port;

  assign t_port_on     = trk_port_on[sym_in];
  assign t_occ         = trk_occ[sym_in];
  assign t_routed      = trk_routed[sym_in];
  assign t_pend        = trk_pend[sym_in];
  assign t_vc1         = trk_vc1[sym_in];
  assign t_flit        = trk_flit[sym_in];
  assign t_head        = trk_head[sym_in];
  assign t_arrive      = trk_arrive[sym_in];
  assign t_arr_flit    = trk_arr_flit[sym_in];
  assign t_res         = trk_res[sym_in];
  assign t_res_free    = trk_res_free[sym_in];
  assign t_res_branch  = trk_res_branch[sym_in];
  assign t_res_vc1     = trk_res_vc1[sym_in];
  assign t_legal_drop  = trk_legal_drop[sym_in];
  assign t_dep         = trk_dep[sym_in];
  assign t_depart      = trk_depart[sym_in];
  assign t_nom         = trk_nom[sym_in];
  assign t_nom_branch  = trk_nom_branch[sym_in];
  assign t_nom_flit    = trk_nom_flit[sym_in];
  assign t_granted     = trk_granted[sym_in];
  assign t_out_off     = trk_out_off[sym_in];
  assign t_dis_counted = trk_dis_counted[sym_in];
  assign t2_occ        = trk2_occ[sym_in];
  assign t2_arrive     = trk2_arrive[sym_in];
  assign t2_res        = trk2_res[sym_in];
  assign t_res_any     = res_any[sym_in];
  assign t_vc2_slot    = (sym_slot >= SlotWidth'(Vc2Base));
  assign t_in_port     = PortWidth'(in_port(sym_in));

  // Invariants of the slot, route and nomination state that the proofs rely on
  for (genvar k = 0; k < NumIn; k++) begin : g_helper
    localparam int unsigned P = in_port(k);

    // The arrival-order queue holds every waiting slot once, except the one at
    // the route stage
    logic [NumSlots-1:0] queued;
    logic [NumSlots-1:0] waiting_route;
    logic                queue_ok;

    always_comb begin
      queued   = '0;
      queue_ok = (32'(`FA_PORT(P).order_cnt_q) <= NumSlots);
      for (int pos = 0; pos < NumSlots; pos++) begin
        if (pos < int'(`FA_PORT(P).order_cnt_q)) begin
          if (queued[`FA_PORT(P).order_q[pos]]) queue_ok = 1'b0;
          queued[`FA_PORT(P).order_q[pos]] = 1'b1;
          if (`FA_PORT(P).order_q[pos] >= SlotWidth'(NumSlots)) queue_ok = 1'b0;
        end
      end
      waiting_route = `FA_PORT(P).occ_q & ~`FA_PORT(P).routed_q;
      if (`FA_ROUTE(P).take_q) begin
        if (!waiting_route[`FA_ROUTE(P).slot_q]) queue_ok = 1'b0;
        if (queued[`FA_ROUTE(P).slot_q]) queue_ok = 1'b0;
        waiting_route[`FA_ROUTE(P).slot_q] = 1'b0;
      end
      if (queued != waiting_route) queue_ok = 1'b0;
    end

    // Any two waiting VC2 flits are ordered by the age matrix, so one head is shown
    logic age_ok;

    always_comb begin
      age_ok = 1'b1;
      for (int a = 0; a < SlotsPerVc; a++) begin
        for (int b = 0; b < SlotsPerVc; b++) begin
          if ((a != b) && `FA_PORT(P).vc2_occ[a] && `FA_PORT(P).vc2_occ[b] &&
              (`FA_PORT(P).vc2_older_q[a][b] == `FA_PORT(P).vc2_older_q[b][a])) begin
            age_ok = 1'b0;
          end
        end
      end
    end

    // The header sideband holds the top bits of every stored flit
    logic [NumSlots-1:0][FlitWidth-1:0] stored;
    logic                               head_ok;

    for (genvar s = 0; s < NumSlots; s++) begin : g_stored
      assign stored[s] = `FA_PORT(P).g_bank[s%NumBanks].u_slot_mem.g_array.mem[s/NumBanks];
    end

    always_comb begin
      head_ok = 1'b1;
      for (int s = 0; s < NumSlots; s++) begin
        if (`FA_PORT(P).occ_q[s] &&
            (`FA_PORT(P).head_q[s] != stored[s][FlitWidth-1:HeadLsb])) begin
          head_ok = 1'b0;
        end
      end
    end

    // A registered nomination names a slot of its own bank, carries that
    // slot's word, and names only branches still pending or granted to that
    // slot in the last cycle, which the output then ignores
    logic [NumPorts-1:0]                last_valid;
    logic [NumPorts-1:0][NumPorts-1:0]  last_input;
    logic [NumPorts-1:0][SlotWidth-1:0] last_slot;
    logic                               nom_ok;

    for (genvar o = 0; o < NumPorts; o++) begin : g_last
      if (o < NumX) begin : g_torus
        assign last_valid[o] = u_router.g_output[o].u_output_slice.u_alloc_out.u_grant.last_valid_q;
        assign last_slot[o]  = u_router.g_output[o].u_output_slice.u_alloc_out.u_grant.last_slot_q;
        for (genvar i = 0; i < NumPorts; i++) begin : g_input
          assign last_input[o][i] =
              (u_router.g_output[o].u_output_slice.u_alloc_out.u_grant.last_req_q[i*NumBanks+:NumBanks] != '0);
        end
      end else if (o == PortLocal) begin : g_local
        assign last_valid[o] = u_router.u_local_slice.u_alloc_local.u_grant.last_valid_q;
        assign last_slot[o]  = u_router.u_local_slice.u_alloc_local.u_grant.last_slot_q;
        for (genvar i = 0; i < NumPorts; i++) begin : g_input
          assign last_input[o][i] =
              (u_router.u_local_slice.u_alloc_local.u_grant.last_req_q[i*NumBanks+:NumBanks] != '0);
        end
      end else begin : g_absent
        assign last_valid[o] = 1'b0;
        assign last_input[o] = '0;
        assign last_slot[o]  = '0;
      end
    end

    always_comb begin
      nom_ok = 1'b1;
      for (int b = 0; b < NumBanks; b++) begin
        if (u_router.nom[P].valid[b]) begin
          if (u_router.nom[P].slot[b][0] != b[0]) nom_ok = 1'b0;
          if (u_router.nom[P].slot[b] >= SlotWidth'(NumSlots)) nom_ok = 1'b0;
          if (u_router.nom[P].flit[b] != stored[u_router.nom[P].slot[b]]) nom_ok = 1'b0;
          for (int o = 0; o < NumPorts; o++) begin
            if (u_router.nom[P].branch[b][o] &&
                !`FA_PORT(P).pend_q[u_router.nom[P].slot[b]][o] &&
                !(last_valid[o] && last_input[o][P] &&
                  (last_slot[o] == u_router.nom[P].slot[b]))) begin
              nom_ok = 1'b0;
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert property (queue_ok);
        assert property (age_ok);
        assert property ((`FA_PORT(P).vc2_head & (`FA_PORT(P).vc2_head - 1'b1)) == '0);
        assert property (head_ok);
        assert property (nom_ok);
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert property ((`FA_PORT(P).routed_q & ~`FA_PORT(P).occ_q) == '0);
        for (int s = 0; s < NumSlots; s++) begin
          assert property ((`FA_PORT(P).pend_q[s] != '0) == `FA_PORT(P).routed_q[s]);
        end

        // A management flit has one branch, and no flit turns back
        for (int s = Vc2Base; s < NumSlots; s++) begin
          assert property ((`FA_PORT(P).pend_q[s] & (`FA_PORT(P).pend_q[s] - 1'b1)) == '0);
        end
        if (P != PortLocal) begin
          for (int s = 0; s < NumSlots; s++) assert property (!`FA_PORT(P).pend_q[s][P]);
        end
        if (`FA_ROUTE(P).fixed_free_q) begin
          assert property (`FA_ROUTE(P).token_q || `FA_ROUTE(P).bad_type_q ||
                           `FA_ROUTE(P).dead_q || `FA_ROUTE(P).undeliverable_q ||
                           `FA_ROUTE(P).mgmt_turn_q);
        end
        if (`FA_ROUTE(P).lookup_q) begin
          assert property (!`FA_ROUTE(P).fixed_free_q && (`FA_ROUTE(P).fixed_branch_q == '0));
        end
        if (`FA_ROUTE(P).take_q && !`FA_ROUTE(P).lookup_q && !`FA_ROUTE(P).fixed_free_q) begin
          assert property (`FA_ROUTE(P).fixed_branch_q != '0);
        end
        if (!`FA_ROUTE(P).take_q) begin
          assert property (!`FA_ROUTE(P).lookup_q && !`FA_ROUTE(P).fixed_free_q &&
                           (`FA_ROUTE(P).fixed_branch_q == '0) && !`FA_ROUTE(P).token_q);
        end
      end
    end
  end

`ifdef FA_PROP_LOSS
  // No loss or duplication. We follow the flit in one symbolic slot of one
  // input from its write to the departure of its last branch. A branch departs
  // in the cycle an output grants the slot's nomination of the cycle before,
  // and the flit it sends is the word read from the slot memory at the
  // nomination.
  logic                             live_q;
  logic                             routed_q;
  logic [NumPorts-1:0]              owed_q;
  logic [NumTorus-1:0]              vc1_q;
  logic [FlitWidth-1:0]             flit_q;
  logic [NumPorts-1:0]              owed_next;
  logic [NumTorus-1:0]              left_q;
  logic [FlitWidth-1:0]             left_flit_q;
  logic [NumTorus-1:0][VcWidth-1:0] left_vc_q;
  logic [NumTorus-1:0][VcWidth-1:0] branch_vc;
  logic [NumPorts-1:0]              nom_granted;

  logic [NumX-1:0]                  send_valid;
  logic [NumX-1:0][FlitWidth-1:0]   send_flit;
  logic [NumX-1:0][  VcWidth-1:0]   send_vc;

  logic                 ej_push_valid;
  logic [FlitWidth-1:0] ej_push_flit;

  assign ej_push_valid = u_router.u_local_slice.ej_local.push_valid;
  assign ej_push_flit  = u_router.u_local_slice.ej_local.push_flit;

  for (genvar o = 0; o < NumX; o++) begin : g_send
    assign send_valid[o] = u_router.g_output[o].u_output_slice.out_local.send_valid;
    assign send_flit[o]  = u_router.g_output[o].u_output_slice.out_local.send_flit;
    assign send_vc[o]    = u_router.g_output[o].u_output_slice.out_local.send_vc;
  end

  // Outputs that grant a nomination of the tracked slot in this cycle
  always_comb begin
    nom_granted = '0;
    for (int b = 0; b < NumBanks; b++) begin
      if (t_nom[b]) nom_granted = nom_granted | (t_nom_branch[b] & t_granted);
    end
  end

  always_comb begin
    owed_next = owed_q & ~t_out_off;
    if (t_dep) owed_next = owed_next & ~t_depart;
    for (int o = 0; o < NumTorus; o++) begin
      branch_vc[o] = t_vc2_slot ? VcWidth'(Vc2) : {1'b0, vc1_q[o]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !t_port_on) begin
      live_q   <= 1'b0;
      routed_q <= 1'b0;
      owed_q   <= '0;
    end else begin
      if (routed_q) begin
        owed_q <= owed_next;
        if (owed_next == '0) begin
          live_q   <= 1'b0;
          routed_q <= 1'b0;
        end
      end else if (live_q && t_res) begin
        if (t_res_free) begin
          live_q <= 1'b0;
        end else begin
          routed_q <= 1'b1;
          owed_q   <= t_res_branch;
          vc1_q    <= t_res_vc1;
        end
      end
      if (t_arrive) begin
        live_q <= 1'b1;
        flit_q <= t_arr_flit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q <= '0;
    end else begin
      left_q      <= (t_dep && routed_q) ? t_depart[NumTorus-1:0] : '0;
      left_flit_q <= flit_q;
      left_vc_q   <= branch_vc;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // The slot is written only when free, and its bank word and header
      // sideband hold the flit written
      if (t_arrive) assert property (!live_q);
      assert property (live_q == t_occ);
      assert property (routed_q == t_routed);
      if (live_q) assert property ((t_flit == flit_q) && (t_head == flit_q[FlitWidth-1:HeadLsb]));

      // The slot waits for exactly the branches its route result named and
      // that have not left yet
      if (routed_q) assert property ((t_pend == owed_q) && (t_vc1 == vc1_q));

      // A route result frees the slot only for a drop or a token, which are counted
      if (t_res && t_res_free) assert property (t_legal_drop);
      if (t_res && !t_res_free) assert property (t_res_branch != '0);

      // A branch removed by a port disable is counted
      if (routed_q && ((owed_q & t_out_off) != '0)) assert property (t_dis_counted);

      // Departures only on owed outputs, each once, and exactly where an
      // output grants a nomination of the slot
      if (t_dep) assert property (routed_q && ((t_depart & ~owed_q) == '0));
      assert property (nom_granted == (t_dep ? t_depart : '0));

      // A departing branch carries the slot's flit through the output's column
      for (int b = 0; b < NumBanks; b++) begin
        if (t_nom[b] && ((t_nom_branch[b] & t_granted) != '0)) begin
          assert property (t_nom_flit[b] == flit_q);
        end
      end
      for (int o = 0; o < NumX; o++) begin
        if (t_dep && t_depart[o]) begin
          assert property (send_valid[o] && (send_flit[o] == flit_q) &&
                           (send_vc[o] == branch_vc[o]));
        end
      end
      if (t_dep && t_depart[PortLocal]) begin
        assert property ((t_vc2_slot ? u_router.mq.push_valid : ej_push_valid) &&
                         (ej_push_flit == flit_q) && (u_router.mq.push_flit == flit_q));
      end

      // A branch that left a torus output is on the link in the next cycle
      for (int o = 0; o < NumX; o++) begin
        if (left_q[o]) begin
          assert property (out_valid[o] && (out_flit[o] == left_flit_q) &&
                           (out_vc[o] == left_vc_q[o]));
        end
      end
    end
  end
`endif

`ifdef FA_PROP_CREDIT
  // Credit counters stay within 0 and their initial value, and no sender sends
  // without a credit, on both sides of every link and at the local input
  for (genvar p = 0; p < NumX; p++) begin : g_credit
    logic [NumVcs-1:0][CreditWidth-1:0] count;
    logic [NumVcs-1:0]                  spend;
    logic [CreditWidth-1:0]             init_credits;
    logic [NumSlots-1:0]                occ;
    logic [NumVcs-1:0][$clog2(SlotsPerVc+1)-1:0] returns;
    logic [NumVcs-1:0]                  credit_q;
    logic                               arr_take;

    assign count        = u_router.g_output[p].u_output_slice.u_output_port.count;
    assign spend        = u_router.g_output[p].u_output_slice.u_output_port.spend;
    assign init_credits = u_router.g_output[p].u_output_slice.u_output_port.init_credits;
    assign occ          = `FA_PORT(p).occ_q;
    assign returns      = `FA_PORT(p).return_cnt_q;
    assign credit_q     = `FA_PORT(p).credit_q;
    assign arr_take     = `FA_PORT(p).arr_take;

    logic enabled;
    logic enabled_q;
    logic mark;
    logic reserved;
    logic asking;
    logic stale;

    assign enabled   = u_router.g_output[p].u_output_slice.u_output_port.enabled;
    assign enabled_q = u_router.g_output[p].u_output_slice.u_output_port.enabled_q;
    assign mark      = u_router.g_output[p].u_output_slice.u_output_port.mark;
    assign reserved  = u_router.g_output[p].u_output_slice.u_output_port.reserved_q;
    assign asking    = u_router.g_output[p].u_output_slice.u_output_port.asking_q;
    assign stale     = u_router.g_output[p].u_output_slice.u_output_port.stale_q;

    // The mark and a reserved credit sit on VC2 credits of their own. An
    // entering flit may leave on the reserved credit, so induction needs this.
    always_ff @(posedge clk) begin
      if (rst_n) begin
        assert property (!mark || count[Vc2] != '0);
        assert property (!reserved || count[Vc2] > CreditWidth'(mark));
        assert property (!asking || stale || mark);
        assert property (!(reserved && asking));
      end
    end

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      always_ff @(posedge clk) begin
        if (rst_n) begin
          // Our output toward the neighbour
          assert property (count[v] <= init_credits);
          if (spend[v]) assert property (count[v] != '0);
          if (enabled && enabled_q) begin
            assert property (32'(count[v]) + 32'(down_held_q[p][v]) + 32'(down_arrive[p][v]) ==
                             32'(init_credits));
          end
          if (!enabled_q) assert property ((count[v] == '0) && (down_held_q[p][v] == '0));

          // The neighbour's counter toward our input
          assert property (up_count_q[p][v] <= sym_up_credits[p]);
          if (env_live_q && sym_port_en[p]) begin
            assert property (32'(up_count_q[p][v]) + 32'($countones(
                occ[v*SlotsPerVc+:SlotsPerVc])) + 32'(returns[v]) + 32'(credit_q[v]) ==
                             32'(sym_up_credits[p]));
          end
          if (!env_live_q) begin
            assert property ((occ[v*SlotsPerVc+:SlotsPerVc] == '0) && (returns[v] == '0) &&
                             !credit_q[v] && (up_count_q[p][v] == '0));
          end
          if (up_send[p][v]) assert property (arr_take);
        end
      end
    end
  end

  // The local port is the sender toward the local input
  logic [CreditWidth-1:0] local_vc0_credits;
  logic [CreditWidth-1:0] local_vc2_credits;
  logic [NumSlots-1:0]    local_occ;
  logic [NumVcs-1:0][$clog2(SlotsPerVc+1)-1:0] local_returns;
  logic [NumVcs-1:0]      local_credit_q;

  assign local_vc0_credits = u_router.u_local_slice.u_local_port.vc0_credits_q;
  assign local_vc2_credits = u_router.u_local_slice.u_local_port.vc2_credits_q;
  assign local_occ         = `FA_PORT(PortLocal).occ_q;
  assign local_returns     = `FA_PORT(PortLocal).return_cnt_q;
  assign local_credit_q    = `FA_PORT(PortLocal).credit_q;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert property (local_vc0_credits <= CreditWidth'(SlotsPerVc));
      assert property (local_vc2_credits <= CreditWidth'(SlotsPerVc));
      if (u_router.u_local_slice.u_local_port.vc0_write) assert property (local_vc0_credits != '0);
      if (u_router.u_local_slice.u_local_port.vc2_write) assert property (local_vc2_credits != '0);
      assert property (32'(local_vc0_credits) + 32'($countones(local_occ[0+:SlotsPerVc])) +
                       32'(local_returns[Vc0]) + 32'(local_credit_q[Vc0]) == SlotsPerVc);
      assert property (32'(local_vc2_credits) + 32'($countones(local_occ[Vc2Base+:SlotsPerVc])) +
                       32'(local_returns[Vc2]) + 32'(local_credit_q[Vc2]) == SlotsPerVc);
      if (u_router.u_local_slice.u_local_port.link.valid) begin
        assert property (`FA_PORT(PortLocal).arr_take);
      end
    end
  end
`endif

`ifdef FA_PROP_FLUSH
  // A token of parity p is never emitted on an output channel while a routed
  // spike of parity p still has a branch to that channel
  always_ff @(posedge clk) begin
    if (rst_n && !t_vc2_slot) begin
      for (int o = 0; o < NumX; o++) begin
        if (u_router.tok.valid[o] && (u_router.tok.parity == t_flit.parity) &&
            (u_router.tok.vc1[o] == t_vc1[o])) begin
          assert property (!t_pend[o]);
        end
      end
      if (u_router.tok.valid[PortLocal] && (u_router.tok.parity == t_flit.parity)) begin
        assert property (!t_pend[PortLocal]);
      end
    end
  end

  // Route results come in arrival order, so a token is absorbed and sets its
  // flag only after every flit that arrived before it on its input is routed
  logic first_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !t_port_on) begin
      first_q <= 1'b0;
    end else begin
      first_q <= (first_q || t2_arrive) && t_occ && !t_routed &&
          !(t_res_any && (res_slot[sym_in] == sym_slot));
    end
  end

  // While the first flit waits, it is still queued ahead of the second one or
  // is at the route stage
  logic [NumIn-1:0] ahead;

  for (genvar k = 0; k < NumIn; k++) begin : g_ahead
    localparam int unsigned P = in_port(k);

    always_comb begin
      logic seen_second;
      seen_second = 1'b0;
      ahead[k] = `FA_ROUTE(P).take_q && (`FA_ROUTE(P).slot_q == sym_slot);
      for (int pos = 0; pos < NumSlots; pos++) begin
        if (pos < int'(`FA_PORT(P).order_cnt_q)) begin
          if (`FA_PORT(P).order_q[pos] == sym_slot2) seen_second = 1'b1;
          if ((`FA_PORT(P).order_q[pos] == sym_slot) && !seen_second) begin
            ahead[k] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && first_q) begin
      assert property (!t2_res);
      assert property (ahead[sym_in]);
    end
  end
`endif

`ifdef FA_COVER
  // Reachability of the traffic the proofs are about, so that no assumption
  // makes them vacuous
  logic [NumIn-1:0] two_departures;

  for (genvar k = 0; k < NumIn; k++) begin : g_two
    localparam int unsigned P = in_port(k);

    assign two_departures[k] = trk_port_on[k] && (`FA_SLICE(P).slot.sel_valid == '1);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover property (out_valid[PortEast] && (out_vc[PortEast] == VcWidth'(Vc0)));
      cover property (out_valid[PortWest] && (out_vc[PortWest] == VcWidth'(Vc2)));
      cover property (u_router.tok.valid[PortEast] || u_router.tok.valid[PortWest]);
      cover property (u_router.tok.valid[PortLocal]);
      cover property (t_dep && (t_depart[PortEast] || t_depart[PortWest]) && t_depart[PortLocal]);
      cover property (in_credit[PortWest] != '0);
      cover property (u_router.g_output[PortEast].u_output_slice.u_output_port.count[Vc0] == '0 &&
                      u_router.g_output[PortEast].u_output_slice.u_output_port.enabled_q);
      cover property (two_departures != '0);
    end
  end
`endif

`undef FA_SLICE
`undef FA_PORT
`undef FA_ROUTE
