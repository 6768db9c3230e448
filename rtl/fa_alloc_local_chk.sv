// Local output stage checker, bound into fa_alloc_local

// verilator coverage_off

module fa_alloc_local_chk
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter  int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned SlotWidth  = $clog2(NumVcs * SlotsPerVc)
    // verilator lint_on VARHIDDEN
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        tok_valid,
    input logic                                        ej_room,
    input logic                                        mq_room,
    input logic [     NumTorus-1:0]                    port_en,
    input logic [              1:0][NumRequesters-1:0] named,
    input logic [NumRequesters-1:0][      VcWidth-1:0] nom_pool,
    input logic [NumRequesters-1:0]                    nom_resp,
    input logic [NumRequesters-1:0][    SlotWidth-1:0] nom_slot,
    input logic [NumRequesters-1:0][    FlitWidth-1:0] nom_flit,
    input logic [     NumPorts-1:0]                    granted,
    input logic                                        grant_mark,
    input logic                                        ej_push,
    input logic [    FlitWidth-1:0]                    ej_flit,
    input logic                                        mq_push,
    input logic [    FlitWidth-1:0]                    mq_flit,
    // Owed flags and requester order of the grant core
    input logic [NumRequesters-1:0]                    armed_q    [2],
    input logic [NumRequesters-1:0][NumRequesters-1:0] above      [2]
);

  // Our own view of the last grant
  logic                 prev_valid;
  logic [PortWidth-1:0] prev_input;
  logic [SlotWidth-1:0] prev_slot;

  // Room of a requester's group here, whatever it nominates. A response
  // needs no room, and the flag is the one of the requester's last nomination.
  function automatic logic group_room(input int unsigned requester, input int unsigned group);
    int unsigned source;
    source = requester / NumBanks;
    if (source != PortLocal && !port_en[source%NumTorus]) return 1'b0;
    return (group == 0) ? ej_room : (nom_resp[requester] || mq_room);
  endfunction

  // Requesters that an armed owed requester with room above them keeps out
  // of a group (0 spikes, 1 management)
  logic [1:0][NumRequesters-1:0] kept_out;

  always_comb begin
    for (int g = 0; g < 2; g++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        kept_out[g][r] = 1'b0;
        for (int q = 0; q < NumRequesters; q++) begin
          if (armed_q[g][q] && group_room(q, g) && above[g][q][r]) kept_out[g][r] = 1'b1;
        end
      end
    end
  end

  // Each input's nomination of the local output and whether it may be granted now
  logic [ NumBanks-1:0] named_bank  [NumPorts];
  logic [ NumPorts-1:0] nominee;
  logic [  VcWidth-1:0] pool_of     [NumPorts];
  logic                 resp_of     [NumPorts];
  logic [SlotWidth-1:0] slot_of     [NumPorts];
  logic [FlitWidth-1:0] flit_of     [NumPorts];
  logic [ NumPorts-1:0] eligible;
  logic [ NumPorts-1:0] kept;
  logic [PortWidth-1:0] grant_input;
  logic                 send_valid;
  logic [  VcWidth-1:0] send_pool;

  always_comb begin
    grant_input = '0;
    for (int i = 0; i < NumPorts; i++) begin
      logic room;

      nominee[i] = 1'b0;
      kept[i]    = 1'b0;
      pool_of[i] = '0;
      resp_of[i] = 1'b0;
      slot_of[i] = '0;
      flit_of[i] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        named_bank[i][b] = named[0][i*NumBanks+b] || named[1][i*NumBanks+b];
        if (named_bank[i][b]) begin
          nominee[i] = 1'b1;
          pool_of[i] = nom_pool[i*NumBanks+b];
          resp_of[i] = nom_resp[i*NumBanks+b];
          slot_of[i] = nom_slot[i*NumBanks+b];
          flit_of[i] = nom_flit[i*NumBanks+b];
          kept[i]    = named[0][i*NumBanks+b] ? kept_out[0][i*NumBanks+b] :
                                                kept_out[1][i*NumBanks+b];
        end
      end

      case (pool_of[i])
        VcWidth'(Vc0), VcWidth'(Vc1): room = ej_room;
        VcWidth'(Vc2): room = resp_of[i] || mq_room;
        default: room = 1'b0;
      endcase

      eligible[i] = nominee[i] && (i == PortLocal || port_en[i%NumTorus]) && !tok_valid && room &&
          !(prev_valid && prev_input == PortWidth'(i) && prev_slot == slot_of[i]);

      if (granted[i]) grant_input = PortWidth'(i);
    end
  end

  assign send_valid = (granted != '0);
  assign send_pool  = pool_of[grant_input];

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

  // Input contract. The response flag comes from the header sideband and must
  // agree with the flit read from the bank.
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    a_banks_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(named_bank[i]));

    a_resp_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        nominee[i] && pool_of[i] == VcWidth'(Vc2) |-> resp_of[i] == is_response(
        flit_of[i]
    ));
  end

  // Groups: spikes of both pools, and management flits
  for (genvar r = 0; r < NumRequesters; r++) begin : g_requester
    a_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        !named[0][r] && !named[1][r] || named[1][r] == (nom_pool[r] == VcWidth'(Vc2)));
  end

  // Grant
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted));

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (granted & ~eligible) == '0);

  a_no_regrant :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid && prev_valid |-> !(grant_input == prev_input && slot_of[grant_input] == prev_slot));

  a_token_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid |-> !send_valid);

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) (eligible & ~kept) != '0 |-> send_valid);

  a_no_mark :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_mark);

  // Pushes
  a_ej_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      ej_push == (send_valid && (send_pool == VcWidth'(Vc0) || send_pool == VcWidth'(Vc1))));

  a_mq_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_push == (send_valid && send_pool == VcWidth'(Vc2)));

  a_ej_flit :
  assert property (@(posedge clk) disable iff (!rst_n) ej_push |-> ej_flit == flit_of[grant_input]);

  a_mq_flit :
  assert property (@(posedge clk) disable iff (!rst_n) mq_push |-> mq_flit == flit_of[grant_input]);

  a_ej_room :
  assert property (@(posedge clk) disable iff (!rst_n) ej_push |-> ej_room);

  a_mq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      mq_push && !resp_of[grant_input] |-> mq_room);

endmodule

bind fa_alloc_local fa_alloc_local_chk #(
    .SlotsPerVc(SlotsPerVc)
) u_alloc_local_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tok_valid (tok.valid[PortLocal]),
    .ej_room   (ej.room),
    .mq_room   (mq.room),
    .port_en   (cfg.port_en),
    .named     (named),
    .nom_pool  (pool),
    .nom_resp  (resp),
    .nom_slot  (slot),
    .nom_flit  (flit),
    .granted   (grant.grant),
    .grant_mark(grant.mark),
    .ej_push   (ej.push_valid),
    .ej_flit   (ej.push_flit),
    .mq_push   (mq.push_valid),
    .mq_flit   (mq.push_flit),
    .armed_q   (u_grant.armed_q),
    .above     (u_grant.above)
);

// verilator coverage_on
