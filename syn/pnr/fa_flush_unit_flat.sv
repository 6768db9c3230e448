// Flush unit with flat ports, for layout on its own

module fa_flush_unit_flat
  import fa_pkg::*;
(
    input  logic                                                               clk,
    input  logic                                                               rst_n,
    input  cfg_t                                                               cfg,
    input  logic     [     NumPorts-1:0]                                       flush_src_tok_valid,
    input  logic     [     NumPorts-1:0]                                       flush_src_tok_vc1,
    input  logic     [     NumPorts-1:0]                                       flush_src_tok_parity,
    input  logic     [     NumPorts-1:0][              1:0][NumPorts-1:0][1:0] flush_src_pend_spike,
    input  logic     [     NumPorts-1:0]                                       flush_src_empty,
    input  logic     [     NumTorus-1:0][       NumVcs-1:0]                    out_cred_avail,
    input  logic                                                               ej_room,
    output logic     [     NumPorts-1:0]                                       tok_valid,
    output logic     [     NumTorus-1:0]                                       tok_vc1,
    output logic                                                               tok_parity,
    input  logic                                                               csr_wr_valid,
    input  logic                                                               csr_wr_parity,
    output logic                                                               csr_cur_parity,
    output logic     [              1:0][NumFlushChans-1:0]                    csr_flags,
    output logic     [NumFlushChans-1:0]                                       csr_sent,
    output logic                                                               csr_router_empty,
    output err_inc_t                                                           err
);

  fa_flush_src_if flush_src[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_tok_if tok ();
  fa_flush_csr_if csr ();

  for (genvar port = 0; port < NumPorts; port++) begin : g_src
    assign flush_src[port].tok_valid  = flush_src_tok_valid[port];
    assign flush_src[port].tok_vc1    = flush_src_tok_vc1[port];
    assign flush_src[port].tok_parity = flush_src_tok_parity[port];
    assign flush_src[port].pend_spike = flush_src_pend_spike[port];
    assign flush_src[port].empty      = flush_src_empty[port];
  end

  for (genvar port = 0; port < NumTorus; port++) begin : g_out
    assign out[port].cred_avail = out_cred_avail[port];
  end

  assign ej.room          = ej_room;
  assign tok_valid        = tok.valid;
  assign tok_vc1          = tok.vc1;
  assign tok_parity       = tok.parity;
  assign csr.wr_valid     = csr_wr_valid;
  assign csr.wr_parity    = csr_wr_parity;
  assign csr_cur_parity   = csr.cur_parity;
  assign csr_flags        = csr.flags;
  assign csr_sent         = csr.sent;
  assign csr_router_empty = csr.router_empty;

  fa_flush_unit u_flush_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .flush_src(flush_src),
      .out      (out),
      .ej       (ej),
      .tok      (tok),
      .csr      (csr),
      .err      (err)
  );

endmodule
