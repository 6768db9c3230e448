// Local slice: the local port with the local output's stage of the allocator
// and its crossbar column, which feeds the ejection queue and the management
// unit.

module fa_local_slice
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  cfg_t                                 cfg,
    input  logic                                 inj_tvalid,
    output logic                                 inj_tready,
    input  logic                 [FlitWidth-1:0] inj_tdata,
    output logic                                 ej_tvalid,
    input  logic                                 ej_tready,
    output logic                 [FlitWidth-1:0] ej_tdata,
    output logic                                 release_strobe,
    output logic                                 release_parity,
           fa_link_if.tx                         link,
           fa_inj_if.eject                       minj,
           fa_nom_if.alloc                       nom           [NumPorts],
           fa_grant_if.alloc                     grant,
           fa_ej_if.slice                        ej,
           fa_mq_if.alloc                        mq,
           fa_tok_if.eject                       tok,
           fa_flush_csr_if.eject                 csr,
    output err_inc_t                             err
);

  // The local port and the local output stage share these, and a kept slice
  // boundary takes only a modport, so they are local instances
  fa_ej_if  ej_local ();
  fa_tok_if tok_local ();

  assign ej.room = ej_local.room;

  assign tok_local.valid  = tok.valid;
  assign tok_local.vc1    = '0;
  assign tok_local.parity = tok.parity;

  fa_alloc_local #(
      .SlotsPerVc(SlotsPerVc)
  ) u_alloc_local (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .nom  (nom),
      .grant(grant),
      .ej   (ej_local),
      .mq   (mq),
      .tok  (tok_local)
  );

  fa_local_port #(
      .SlotsPerVc(SlotsPerVc)
  ) u_local_port (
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
      .ej            (ej_local),
      .tok           (tok_local),
      .csr           (csr),
      .err           (err)
  );

endmodule
