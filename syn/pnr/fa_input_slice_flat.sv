// Input slice with flat ports, for layout on its own

module fa_input_slice_flat
  import fa_pkg::*;
#(
    parameter int unsigned PortId = PortEast
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input  logic [  VcWidth-1:0] link_vc,
    input  logic                 link_valid,
    input  logic [FlitWidth-1:0] link_flit,
    output logic [   NumVcs-1:0] link_credit,
    output logic                 link_bubble,

    input  logic                      table_port_req_valid,
    input  logic                      table_port_req_write,
    input  logic [TableWordWidth-1:0] table_port_req_word,
    input  logic [     DataWidth-1:0] table_port_req_data,
    input  logic [EntriesPerWord-1:0] table_port_req_be,
    output logic                      table_port_req_ready,
    output logic                      table_port_rsp_valid,
    output logic [     DataWidth-1:0] table_port_rsp_data,

    output logic                          flush_src_tok_valid,
    output logic                          flush_src_tok_vc1,
    output logic                          flush_src_tok_parity,
    output logic [1:0][NumPorts-1:0][1:0] flush_src_pend_spike,
    output logic                          flush_src_empty,

    output logic [NumBanks-1:0]                             nom_valid,
    output logic [NumBanks-1:0][SlotWidth-1:0]              nom_slot,
    output logic [NumBanks-1:0][ NumPorts-1:0]              nom_branch,
    output logic [NumBanks-1:0][ NumTorus-1:0][VcWidth-1:0] nom_vc,
    output logic [NumBanks-1:0][  VcWidth-1:0]              nom_pool,
    output logic [NumBanks-1:0]                             nom_resp,
    output logic [NumBanks-1:0][ NumPorts-1:0]              nom_held,
    output logic [NumBanks-1:0][FlitWidth-1:0]              nom_flit,
    output logic [NumPorts-1:0]                             nom_vc2_wait,

    input logic [NumPorts-1:0][NumPorts-1:0] grant_grant,
    input logic [NumPorts-1:0]               grant_mark,
    input logic [NumPorts-1:0][NumPorts-1:0][NumBanks-1:0][Vc1:Vc0] grant_keep,
    input logic [NumTorus-1:0][  NumVcs-1:0] out_cred_avail,
    input logic [NumTorus-1:0]               out_cred_nonmark,
    input logic                              ej_room,
    input logic                              mq_room,

    output err_inc_t err_port,
    output err_inc_t err_route
);

  fa_link_if link ();
  fa_table_if table_port ();
  fa_flush_src_if flush_src ();
  fa_nom_if nom ();
  fa_grant_if grant[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_mq_if mq ();

  assign link.valid           = link_valid;
  assign link.vc              = link_vc;
  assign link.flit            = link_flit;
  assign link_credit          = link.credit;
  assign link_bubble          = link.bubble;

  assign table_port.req_valid = table_port_req_valid;
  assign table_port.req_write = table_port_req_write;
  assign table_port.req_word  = table_port_req_word;
  assign table_port.req_data  = table_port_req_data;
  assign table_port.req_be    = table_port_req_be;
  assign table_port_req_ready = table_port.req_ready;
  assign table_port_rsp_valid = table_port.rsp_valid;
  assign table_port_rsp_data  = table_port.rsp_data;

  assign flush_src_tok_valid  = flush_src.tok_valid;
  assign flush_src_tok_vc1    = flush_src.tok_vc1;
  assign flush_src_tok_parity = flush_src.tok_parity;
  assign flush_src_pend_spike = flush_src.pend_spike;
  assign flush_src_empty      = flush_src.empty;

  assign nom_valid            = nom.valid;
  assign nom_slot             = nom.slot;
  assign nom_branch           = nom.branch;
  assign nom_vc               = nom.vc;
  assign nom_pool             = nom.pool;
  assign nom_resp             = nom.resp;
  assign nom_held             = nom.held;
  assign nom_flit             = nom.flit;
  assign nom_vc2_wait         = nom.vc2_wait;

  for (genvar port = 0; port < NumPorts; port++) begin : g_grant
    assign grant[port].grant = grant_grant[port];
    assign grant[port].mark  = grant_mark[port];
    assign grant[port].keep  = grant_keep[port];
  end

  for (genvar port = 0; port < NumTorus; port++) begin : g_out
    assign out[port].cred_avail   = out_cred_avail[port];
    assign out[port].cred_nonmark = out_cred_nonmark[port];
  end

  assign ej.room = ej_room;
  assign mq.room = mq_room;

  fa_input_slice #(
      .PortId(PortId)
  ) u_input_slice (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .link      (link),
      .table_port(table_port),
      .flush_src (flush_src),
      .nom       (nom),
      .grant     (grant),
      .out       (out),
      .ej        (ej),
      .mq        (mq),
      .err_port  (err_port),
      .err_route (err_route)
  );

endmodule
