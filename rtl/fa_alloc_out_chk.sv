// Output stage checker, bound into every fa_alloc_out

// verilator coverage_off

module fa_alloc_out_chk
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc)
    // verilator lint_on VARHIDDEN
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [     NumTorus-1:0]                    port_en,
    input logic                                        tok_valid,
    input logic [       NumVcs-1:0]                    cred_avail,
    input logic                                        cred_nonmark,
    input logic                                        mark_last,
    input logic [       NumVcs-1:0][NumRequesters-1:0] named,
    input logic [NumRequesters-1:0][    SlotWidth-1:0] nom_slot,
    input logic [NumRequesters-1:0][    FlitWidth-1:0] nom_flit,
    input logic [     NumPorts-1:0]                    vc2_wait,
    input logic [     NumPorts-1:0]                    granted,
    input logic                                        grant_mark,
    input logic                                        send_valid,
    input logic [      VcWidth-1:0]                    send_vc,
    input logic [    FlitWidth-1:0]                    send_flit,
    input logic                                        enter_wait,
    input logic                                        enter_wait_other,
    input logic                                        send_enter,
    // Owed flags and requester order of the grant core
    input logic [NumRequesters-1:0]                    armed_q         [NumVcs],
    input logic [NumRequesters-1:0][NumRequesters-1:0] above           [NumVcs]
);

  localparam int unsigned Straight = int'(opposite_port(PortWidth'(PortId)));

  // Our own view of the last grant
  logic                 prev_valid;
  logic [PortWidth-1:0] prev_input;
  logic [SlotWidth-1:0] prev_slot;

  // Room of a requester's group here, whatever it nominates
  function automatic logic group_room(input int unsigned requester, input int unsigned group);
    int unsigned source;
    source = requester / NumBanks;
    if (source == PortId || !port_en[PortId]) return 1'b0;
    if (source != PortLocal && !port_en[source%NumTorus]) return 1'b0;
    if (group != Vc2) return cred_avail[group];
    return mgmt_continues(PortWidth'(source), PortWidth'(PortId)) ? cred_avail[Vc2] : cred_nonmark;
  endfunction

  // Requesters that an armed owed requester with room above them keeps out
  // of a group. An output may stay idle while these are the only ones asking.
  logic [NumVcs-1:0][NumRequesters-1:0] kept_out;

  always_comb begin
    for (int g = 0; g < NumVcs; g++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        kept_out[g][r] = 1'b0;
        for (int q = 0; q < NumRequesters; q++) begin
          if (armed_q[g][q] && group_room(q, g) && above[g][q][r]) kept_out[g][r] = 1'b1;
        end
      end
    end
  end

  // Each input's nomination of this output and whether it may be granted now
  logic [ NumBanks-1:0] named_bank    [NumPorts];
  logic [ NumPorts-1:0] nominee;
  logic [  VcWidth-1:0] vc_of         [NumPorts];
  logic [SlotWidth-1:0] slot_of       [NumPorts];
  logic [FlitWidth-1:0] flit_of       [NumPorts];
  logic [ NumPorts-1:0] eligible;
  logic [ NumPorts-1:0] kept;
  logic [PortWidth-1:0] grant_input;
  logic                 wait_expected;

  always_comb begin
    grant_input   = '0;
    wait_expected = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      logic input_on;
      logic room;

      nominee[i] = 1'b0;
      kept[i]    = 1'b0;
      vc_of[i]   = '0;
      slot_of[i] = '0;
      flit_of[i] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        named_bank[i][b] = 1'b0;
        for (int v = 0; v < NumVcs; v++) begin
          if (named[v][i*NumBanks+b]) begin
            named_bank[i][b] = 1'b1;
            nominee[i] = 1'b1;
            vc_of[i] = VcWidth'(v);
            slot_of[i] = nom_slot[i*NumBanks+b];
            flit_of[i] = nom_flit[i*NumBanks+b];
            kept[i] = kept_out[v][i*NumBanks+b];
          end
        end
      end

      input_on = (i == PortLocal) || port_en[i%NumTorus];
      case (vc_of[i])
        VcWidth'(Vc0): room = cred_avail[Vc0];
        VcWidth'(Vc1): room = cred_avail[Vc1];
        VcWidth'(Vc2):
        room = mgmt_continues(PortWidth'(i), PortWidth'(PortId)) ? cred_avail[Vc2] : cred_nonmark;
        default: room = 1'b0;
      endcase

      eligible[i] = nominee[i] && (i != PortId) && input_on && port_en[PortId] && !tok_valid &&
          room && !(prev_valid && prev_input == PortWidth'(i) && prev_slot == slot_of[i]);

      if (granted[i]) grant_input = PortWidth'(i);

      if (i != PortId && !mgmt_continues(PortWidth'(i), PortWidth'(PortId)) && vc2_wait[i]) begin
        wait_expected = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_input <= '0;
      prev_slot  <= '0;
    end else begin
      prev_valid <= send_valid;
      prev_input <= grant_input;
      prev_slot  <= slot_of[grant_input];
    end
  end

  // Input contract
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    a_banks_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(named_bank[i]));
  end

  for (genvar r = 0; r < NumRequesters; r++) begin : g_requester
    a_one_vc :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {named[Vc2][r], named[Vc1][r], named[Vc0][r]}
    ));
  end

  a_no_uturn :
  assert property (@(posedge clk) disable iff (!rst_n) named_bank[PortId] == '0);

  // Grant
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted));

  a_send_valid :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid == (granted != '0));

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (granted & ~eligible) == '0);

  a_no_regrant :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid && prev_valid |-> !(grant_input == prev_input && slot_of[grant_input] == prev_slot));

  a_token_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid |-> !send_valid);

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !port_en[PortId] |-> !send_valid);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible & ~kept) != '0 |-> send_valid);

  // Sent flit
  a_send_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid |-> send_vc == vc_of[grant_input] && send_vc < VcWidth'(NumVcs));

  a_send_flit :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid |-> send_flit == flit_of[grant_input]);

  // An entering VC2 flit may leave on the reserved credit, which is not counted
  // in cred_avail
  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid && send_vc < VcWidth'(NumVcs) && !(send_vc == VcWidth'(Vc2) && !granted[Straight])
      |-> cred_avail[send_vc]);

  a_vc2_entering :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid && send_vc == VcWidth'(Vc2) && !granted[Straight] |-> cred_nonmark);

  a_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_mark == (send_valid && send_vc == VcWidth'(Vc2) && granted[Straight] && mark_last));

  a_enter_wait :
  assert property (@(posedge clk) disable iff (!rst_n) enter_wait == wait_expected);

  // Entering VC2 grant, and the heads that still wait besides it
  logic enter_expected;
  logic other_expected;

  assign enter_expected = send_valid && send_vc == VcWidth'(Vc2) && !granted[Straight];

  always_comb begin
    other_expected = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      logic entering;
      entering = i != PortId && !mgmt_continues(PortWidth'(i), PortWidth'(PortId));
      if (entering && vc2_wait[i] && !(enter_expected && granted[i])) other_expected = 1'b1;
    end
  end

  a_send_enter :
  assert property (@(posedge clk) disable iff (!rst_n) send_enter == enter_expected);

  a_enter_wait_other :
  assert property (@(posedge clk) disable iff (!rst_n) enter_wait_other == other_expected);

endmodule

bind fa_alloc_out fa_alloc_out_chk #(
    .PortId    (PortId),
    .SlotsPerVc(SlotsPerVc)
) u_alloc_out_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_en         (cfg.port_en),
    .tok_valid       (tok.valid[PortId]),
    .cred_avail      (out.cred_avail),
    .cred_nonmark    (out.cred_nonmark),
    .mark_last       (out.mark_last),
    .named           (named),
    .nom_slot        (slot),
    .nom_flit        (flit),
    .vc2_wait        (vc2_wait),
    .granted         (grant.grant),
    .grant_mark      (grant.mark),
    .send_valid      (out.send_valid),
    .send_vc         (out.send_vc),
    .send_flit       (out.send_flit),
    .enter_wait      (out.enter_wait),
    .enter_wait_other(out.enter_wait_other),
    .send_enter      (out.send_enter),
    .armed_q         (u_grant.armed_q),
    .above           (u_grant.above)
);

// verilator coverage_on
