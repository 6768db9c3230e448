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
           fa_flush_src_if   flush_src,
           fa_nom_if         nom,
           fa_grant_if.stage grant     [NumPorts],
           fa_out_if.hint    out       [NumTorus],
           fa_ej_if.hint     ej,
           fa_mq_if.hint     mq,
    output err_inc_t         err_port,
    output err_inc_t         err_route
);

  fa_route_if #(.SlotsPerVc(SlotsPerVc)) route ();
  fa_slot_if #(.SlotsPerVc(SlotsPerVc)) slot ();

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
      .nom      (nom),
      .flush_src(flush_src),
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
      .flush_src (flush_src),
      .err       (err_route)
  );

  fa_alloc_in #(
      .PortId    (PortId),
      .SlotsPerVc(SlotsPerVc)
  ) u_alloc_in (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .nom  (nom),
      .grant(grant),
      .out  (out),
      .ej   (ej),
      .mq   (mq)
  );

endmodule
