// Route unit and its table macro with flat ports, for layout on its own

module fa_route_unit_flat
  import fa_pkg::*;
#(
    parameter int unsigned PortId = PortEast
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  cfg_t                          cfg,
    input  logic                          route_rq_valid,
    input  logic     [     SlotWidth-1:0] route_rq_slot,
    input  logic     [     FlitWidth-1:0] route_rq_flit,
    output logic                          route_rq_take,
    output logic                          route_res_valid,
    output logic     [     SlotWidth-1:0] route_res_slot,
    output logic                          route_res_free,
    output logic     [      NumPorts-1:0] route_res_branch,
    output logic     [      NumTorus-1:0] route_res_vc1,
    input  logic                          table_req_valid,
    input  logic                          table_req_write,
    input  logic     [TableWordWidth-1:0] table_req_word,
    input  logic     [     DataWidth-1:0] table_req_data,
    input  logic     [EntriesPerWord-1:0] table_req_be,
    output logic                          table_req_ready,
    output logic                          table_rsp_valid,
    output logic     [     DataWidth-1:0] table_rsp_data,
    output logic                          flush_tok_valid,
    output logic                          flush_tok_vc1,
    output logic                          flush_tok_parity,
    output err_inc_t                      err
);

  fa_route_if route ();
  fa_table_if table_port ();
  fa_flush_src_if flush_src ();

  assign route.rq_valid       = route_rq_valid;
  assign route.rq_slot        = route_rq_slot;
  assign route.rq_flit        = route_rq_flit;
  assign route_rq_take        = route.rq_take;
  assign route_res_valid      = route.res_valid;
  assign route_res_slot       = route.res_slot;
  assign route_res_free       = route.res_free;
  assign route_res_branch     = route.res_branch;
  assign route_res_vc1        = route.res_vc1;

  assign table_port.req_valid = table_req_valid;
  assign table_port.req_write = table_req_write;
  assign table_port.req_word  = table_req_word;
  assign table_port.req_data  = table_req_data;
  assign table_port.req_be    = table_req_be;
  assign table_req_ready      = table_port.req_ready;
  assign table_rsp_valid      = table_port.rsp_valid;
  assign table_rsp_data       = table_port.rsp_data;

  assign flush_tok_valid      = flush_src.tok_valid;
  assign flush_tok_vc1        = flush_src.tok_vc1;
  assign flush_tok_parity     = flush_src.tok_parity;

  fa_route_unit #(
      .PortId(PortId)
  ) u_route_unit (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .route     (route),
      .table_port(table_port),
      .flush_src (flush_src),
      .err       (err)
  );

endmodule
