// Local slice with flat ports, for layout on its own

module fa_local_slice_flat
  import fa_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input  logic                 inj_tvalid,
    output logic                 inj_tready,
    input  logic [FlitWidth-1:0] inj_tdata,
    output logic                 ej_tvalid,
    input  logic                 ej_tready,
    output logic [FlitWidth-1:0] ej_tdata,
    output logic                 release_strobe,
    output logic                 release_parity,

    output logic                 link_valid,
    output logic [  VcWidth-1:0] link_vc,
    output logic [FlitWidth-1:0] link_flit,
    input  logic [   NumVcs-1:0] link_credit,
    input  logic                 link_bubble,
    output logic                 link_mark_ack,
    input  logic                 link_mark_req,

    input  logic                 minj_valid,
    input  logic [FlitWidth-1:0] minj_flit,
    output logic                 minj_ready,

    input logic [NumPorts-1:0][NumBanks-1:0]                             nom_valid,
    input logic [NumPorts-1:0][NumBanks-1:0][SlotWidth-1:0]              nom_slot,
    input logic [NumPorts-1:0][NumBanks-1:0][ NumPorts-1:0]              nom_branch,
    input logic [NumPorts-1:0][NumBanks-1:0][ NumTorus-1:0][VcWidth-1:0] nom_vc,
    input logic [NumPorts-1:0][NumBanks-1:0][  VcWidth-1:0]              nom_pool,
    input logic [NumPorts-1:0][NumBanks-1:0]                             nom_resp,
    input logic [NumPorts-1:0][NumBanks-1:0][ NumPorts-1:0]              nom_held,
    input logic [NumPorts-1:0][NumBanks-1:0][FlitWidth-1:0]              nom_flit,
    input logic [NumPorts-1:0][NumPorts-1:0]                             nom_vc2_wait,

    output logic [ NumPorts-1:0] grant_grant,
    output logic                 grant_mark,
    output logic [NumPorts-1:0][NumBanks-1:0][Vc1:Vc0] grant_keep,
    output logic                 ej_room,
    input  logic                 mq_room,
    output logic                 mq_push_valid,
    output logic [FlitWidth-1:0] mq_push_flit,
    input  logic [ NumPorts-1:0] tok_valid,
    input  logic                 tok_parity,
    input  logic                 csr_wr_valid,
    input  logic                 csr_wr_parity,
    output logic                 csr_inj_hold,
    output logic                 csr_inj_parity,

    output err_inc_t err
);

  fa_link_if link ();
  fa_inj_if minj ();
  fa_nom_if nom[NumPorts] ();
  fa_grant_if grant ();
  fa_ej_if ej ();
  fa_mq_if mq ();
  fa_tok_if tok ();
  fa_flush_csr_if csr ();

  assign link_valid    = link.valid;
  assign link_vc       = link.vc;
  assign link_flit     = link.flit;
  assign link_mark_ack = link.mark_ack;
  assign link.credit   = link_credit;
  assign link.bubble   = link_bubble;
  assign link.mark_req = link_mark_req;

  assign minj.valid    = minj_valid;
  assign minj.flit     = minj_flit;
  assign minj_ready    = minj.ready;

  for (genvar port = 0; port < NumPorts; port++) begin : g_nom
    assign nom[port].valid    = nom_valid[port];
    assign nom[port].slot     = nom_slot[port];
    assign nom[port].branch   = nom_branch[port];
    assign nom[port].vc       = nom_vc[port];
    assign nom[port].pool     = nom_pool[port];
    assign nom[port].resp     = nom_resp[port];
    assign nom[port].held     = nom_held[port];
    assign nom[port].flit     = nom_flit[port];
    assign nom[port].vc2_wait = nom_vc2_wait[port];
  end

  assign grant_grant    = grant.grant;
  assign grant_mark     = grant.mark;
  assign grant_keep     = grant.keep;
  assign ej_room        = ej.room;
  assign mq.room        = mq_room;
  assign mq_push_valid  = mq.push_valid;
  assign mq_push_flit   = mq.push_flit;
  assign tok.valid      = tok_valid;
  assign tok.parity     = tok_parity;
  assign csr.wr_valid   = csr_wr_valid;
  assign csr.wr_parity  = csr_wr_parity;
  assign csr_inj_hold   = csr.inj_hold;
  assign csr_inj_parity = csr.inj_parity;

  fa_local_slice u_local_slice (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .inj_tvalid    (inj_tvalid),
      .inj_tready    (inj_tready),
      .inj_tdata     (inj_tdata),
      .ej_tvalid     (ej_tvalid),
      .ej_tready     (ej_tready),
      .ej_tdata      (ej_tdata),
      .release_strobe(release_strobe),
      .release_parity(release_parity),
      .link          (link),
      .minj          (minj),
      .nom           (nom),
      .grant         (grant),
      .ej            (ej),
      .mq            (mq),
      .tok           (tok),
      .csr           (csr),
      .err           (err)
  );

endmodule
