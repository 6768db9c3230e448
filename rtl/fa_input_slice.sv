// Input slice: one input port with its slot memory, its route unit and table
// copy, and the allocator's input stage. Cycle 1 of the hop stays inside it,
// from the table macro to the slot memory read address.

module fa_input_slice
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    parameter int unsigned TableDepth = 2048
    // verilator lint_on VARHIDDEN
) (
    input  logic             clk,
    input  logic             rst_n,
    input  cfg_t             cfg,
           fa_link_if.rx     link,
           fa_table_if.store table_port,
           fa_flush_src_if.slice flush_src,
           fa_nom_if.slice   nom,
           fa_grant_if.stage grant     [NumPorts],
           fa_out_if.hint    out       [NumTorus],
           fa_ej_if.hint     ej,
           fa_mq_if.hint     mq,
    output err_inc_t         err_port,
    output err_inc_t         err_route
);

  fa_route_if #(.SlotsPerVc(SlotsPerVc)) route ();
  fa_slot_if #(.SlotsPerVc(SlotsPerVc)) slot ();

  // Several units drive parts of these, and a kept slice boundary takes only a
  // modport, so they are copied out of local instances
  fa_flush_src_if flush_local ();
  fa_nom_if #(.SlotsPerVc(SlotsPerVc)) nom_local ();

  assign flush_src.tok_valid  = flush_local.tok_valid;
  assign flush_src.tok_vc1    = flush_local.tok_vc1;
  assign flush_src.tok_parity = flush_local.tok_parity;
  assign flush_src.pend_spike = flush_local.pend_spike;
  assign flush_src.empty      = flush_local.empty;

  assign nom.valid    = nom_local.valid;
  assign nom.slot     = nom_local.slot;
  assign nom.branch   = nom_local.branch;
  assign nom.vc       = nom_local.vc;
  assign nom.pool     = nom_local.pool;
  assign nom.resp     = nom_local.resp;
  assign nom.held     = nom_local.held;
  assign nom.flit     = nom_local.flit;
  assign nom.vc2_wait = nom_local.vc2_wait;

  fa_input_port #(
      .PortId    (PortId),
      .SlotsPerVc(SlotsPerVc)
  ) u_input_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .link     (link),
      .route    (route),
      .slot     (slot),
      .nom      (nom_local),
      .flush_src(flush_local),
      .err      (err_port)
  );

  fa_route_unit #(
      .PortId    (PortId),
      .SlotsPerVc(SlotsPerVc),
      .TableDepth(TableDepth)
  ) u_route_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .route     (route),
      .table_port(table_port),
      .flush_src (flush_local),
      .err       (err_route)
  );

  fa_alloc_in #(
      .PortId    (PortId),
      .SlotsPerVc(SlotsPerVc)
  ) u_alloc_in (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .nom  (nom_local),
      .grant(grant),
      .out  (out),
      .ej   (ej),
      .mq   (mq)
  );

endmodule
