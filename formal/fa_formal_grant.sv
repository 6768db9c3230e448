// Output-stage progress harness: east, west and local output stages of the reduced router with free nominations

module fa_formal_grant
  import fa_pkg::*;
#(
    parameter  int unsigned SlotsPerVc = 2,
    localparam int unsigned SlotWidth  = $clog2(fa_pkg::NumVcs * SlotsPerVc)
) (
    input logic clk,

    // Nominations of the east, west and local inputs, per bank
    input logic [2:0][NumBanks-1:0]                             valid_in,
    input logic [2:0][NumBanks-1:0][          2:0]              branch_in,
    input logic [2:0][NumBanks-1:0][          1:0][VcWidth-1:0] vc_in,
    input logic [2:0][NumBanks-1:0][  VcWidth-1:0]              pool_in,
    input logic [2:0][NumBanks-1:0]                             resp_in,
    input logic [2:0][NumBanks-1:0][SlotWidth-1:0]              slot_in,
    input logic [2:0][NumBanks-1:0][          2:0]              held_in,

    // Symbolic held slot of each input, bank and output
    input logic [2:0][NumBanks-1:0][2:0][SlotWidth-1:0] held_slot,

    // Room, tokens and enables
    input logic [1:0][NumVcs-1:0] cred_avail_in,
    input logic [1:0]             cred_nonmark_in,
    input logic [1:0]             mark_last_in,
    input logic                   ej_room,
    input logic                   mq_room,
    input logic [2:0]             tok_valid_in,
    input logic [1:0]             port_en_in
);

  localparam int unsigned NumIn = 3;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Held slots are kept
  logic [2:0][NumBanks-1:0][2:0][SlotWidth-1:0] held_slot_q;

  always_ff @(posedge clk) held_slot_q <= held_slot;

  // Nomination rules: outputs that exist, no U-turn at a torus input (local to
  // local is legal), banks on disjoint outputs, held only for a named output,
  // and a held nomination names the held slot
  always_comb begin
    if (!init_q) assume (held_slot == held_slot_q);
    for (int k = 0; k < NumIn; k++) begin
      assume (!(valid_in[k][0] && valid_in[k][1]) || (branch_in[k][0] & branch_in[k][1]) == '0);
      for (int b = 0; b < NumBanks; b++) begin
        if (k < 2) assume (!branch_in[k][b][k]);
        assume ((held_in[k][b] & ~branch_in[k][b]) == '0);
        assume (pool_in[k][b] < VcWidth'(NumVcs));
        for (int m = 0; m < NumIn; m++) begin
          if (m < 2) assume (vc_in[k][b][m] < VcWidth'(NumVcs));
          if (valid_in[k][b] && held_in[k][b][m]) assume (slot_in[k][b] == held_slot[k][b][m]);
        end
      end
    end
    for (int o = 0; o < 2; o++) begin
      // The mark, when it is the last VC2 credit, is still a VC2 credit
      if (mark_last_in[o]) assume (cred_avail_in[o][Vc2]);
    end
  end

  cfg_t cfg;

  always_comb begin
    cfg         = '0;
    cfg.enable  = 1'b1;
    cfg.port_en = {2'b00, port_en_in};
  end

  // Stages under proof
  fa_nom_if #(.SlotsPerVc(SlotsPerVc)) nom[NumPorts] ();
  fa_grant_if grant[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_mq_if mq ();
  fa_tok_if tok ();

  for (genvar p = 0; p < NumPorts; p++) begin : g_input
    localparam int unsigned K = (p < 2) ? p : 2;
    localparam bit Present = (p < 2 || p == PortLocal);

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      if (Present) begin : g_present
        assign nom[p].valid[b] = valid_in[K][b];
        assign nom[p].slot[b]  = slot_in[K][b];
        assign nom[p].branch[b] = {branch_in[K][b][2], 2'b00, branch_in[K][b][1:0]};
        assign nom[p].vc[b]    = {2'b00, 2'b00, vc_in[K][b][1], vc_in[K][b][0]};
        assign nom[p].pool[b]  = pool_in[K][b];
        assign nom[p].resp[b]  = resp_in[K][b];
        assign nom[p].held[b]  = {held_in[K][b][2], 2'b00, held_in[K][b][1:0]};
      end else begin : g_absent
        assign nom[p].valid[b]  = 1'b0;
        assign nom[p].slot[b]   = '0;
        assign nom[p].branch[b] = '0;
        assign nom[p].vc[b]     = '0;
        assign nom[p].pool[b]   = '0;
        assign nom[p].resp[b]   = 1'b0;
        assign nom[p].held[b]   = '0;
      end
      assign nom[p].flit[b] = '0;
    end

    assign nom[p].vc2_wait = '0;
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
      assign grant[o].keep       = '0;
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
  assign tok.valid  = {tok_valid_in[2], 2'b00, tok_valid_in[1:0]};
  assign tok.vc1    = '0;
  assign tok.parity = 1'b0;

  // Properties of each stage. At the torus outputs the two banks of the other
  // torus input and of the local input can ask, and the local output takes
  // all three inputs. K = (R + 1) (V + 1) with R of the reduced build.
  localparam logic [NumRequesters-1:0] AskEast = NumRequesters'(10'b1100001100);
  localparam logic [NumRequesters-1:0] AskWest = NumRequesters'(10'b1100000011);
  localparam logic [NumRequesters-1:0] AskLocal = NumRequesters'(10'b1100001111);

  `define FA_OBS(path) \
      .clk        (clk), \
      .rst_n      (rst_n), \
      .named      (path.named), \
      .held       (path.held), \
      .fresh      (path.fresh), \
      .room       (path.room), \
      .live       (path.live), \
      .tok_free   (path.tok_free), \
      .group_grant(path.group_grant), \
      .granted    (path.granted), \
      .owed_q     (path.owed_q), \
      .armed_q    (path.armed_q), \
      .above      (path.above), \
      .group_above(path.group_above)

  for (genvar o = 0; o < 2; o++) begin : g_obs
    fa_formal_grant_obs #(
        .NumGroups (NumVcs),
        .Asking    ((o == PortEast) ? AskEast : AskWest),
        .SharedRoom(3'b011),
        .Bound     (20)
    ) u_obs (
        `FA_OBS(g_output[o].g_stage.u_alloc_out.u_grant)
    );
  end

  fa_formal_grant_obs #(
      .NumGroups (2),
      .Asking    (AskLocal),
      .SharedRoom(2'b01),
      .Bound     (21)
  ) u_obs_local (
      `FA_OBS(u_alloc_local.u_grant)
  );

  `undef FA_OBS

endmodule
