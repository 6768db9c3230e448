// Local port with flat ports, for layout on its own

module fa_local_port_flat
  import fa_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     cfg,
    input  logic                     inj_tvalid,
    output logic                     inj_tready,
    input  logic     [FlitWidth-1:0] inj_tdata,
    output logic                     ej_tvalid,
    input  logic                     ej_tready,
    output logic     [FlitWidth-1:0] ej_tdata,
    output logic                     release_strobe,
    output logic                     release_parity,
    output logic                     link_valid,
    output logic     [  VcWidth-1:0] link_vc,
    output logic     [FlitWidth-1:0] link_flit,
    input  logic     [   NumVcs-1:0] link_credit,
    input  logic                     link_bubble,
    input  logic                     minj_valid,
    input  logic     [FlitWidth-1:0] minj_flit,
    output logic                     minj_ready,
    output logic                     ej_room,
    input  logic                     ej_push_valid,
    input  logic     [FlitWidth-1:0] ej_push_flit,
    input  logic     [ NumPorts-1:0] tok_valid,
    input  logic                     tok_parity,
    input  logic                     csr_wr_valid,
    input  logic                     csr_wr_parity,
    output logic                     csr_inj_hold,
    output logic                     csr_inj_parity,
    output err_inc_t                 err
);

  fa_link_if link ();
  fa_inj_if minj ();
  fa_ej_if ej ();
  fa_tok_if tok ();
  fa_flush_csr_if csr ();

  assign link_valid     = link.valid;
  assign link_vc        = link.vc;
  assign link_flit      = link.flit;
  assign link.credit    = link_credit;
  assign link.bubble    = link_bubble;

  assign minj.valid     = minj_valid;
  assign minj.flit      = minj_flit;
  assign minj_ready     = minj.ready;

  assign ej_room        = ej.room;
  assign ej.push_valid  = ej_push_valid;
  assign ej.push_flit   = ej_push_flit;

  assign tok.valid      = tok_valid;
  assign tok.parity     = tok_parity;

  assign csr.wr_valid   = csr_wr_valid;
  assign csr.wr_parity  = csr_wr_parity;
  assign csr_inj_hold   = csr.inj_hold;
  assign csr_inj_parity = csr.inj_parity;

  fa_local_port u_local_port (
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
      .ej            (ej),
      .tok           (tok),
      .csr           (csr),
      .err           (err)
  );

endmodule
