// Management unit with flat ports, for layout on its own

module fa_mgmt_flat
  import fa_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             psel,
    input  logic                                             penable,
    input  logic                                             pwrite,
    input  logic     [             13:0]                     paddr,
    input  logic     [              2:0]                     pprot,
    input  logic     [    DataWidth-1:0]                     pwdata,
    input  logic     [              3:0]                     pstrb,
    output logic     [    DataWidth-1:0]                     prdata,
    output logic                                             pready,
    output logic                                             pslverr,
    output cfg_t                                             cfg,
    output logic     [     NumPorts-1:0]                     table_port_req_valid,
    output logic     [     NumPorts-1:0]                     table_port_req_write,
    output logic     [     NumPorts-1:0][TableWordWidth-1:0] table_port_req_word,
    output logic     [     NumPorts-1:0][     DataWidth-1:0] table_port_req_data,
    output logic     [     NumPorts-1:0][EntriesPerWord-1:0] table_port_req_be,
    input  logic     [     NumPorts-1:0]                     table_port_req_ready,
    input  logic     [     NumPorts-1:0]                     table_port_rsp_valid,
    input  logic     [     NumPorts-1:0][     DataWidth-1:0] table_port_rsp_data,
    output logic                                             minj_valid,
    output logic     [    FlitWidth-1:0]                     minj_flit,
    input  logic                                             minj_ready,
    output logic                                             mq_room,
    input  logic                                             mq_push_valid,
    input  logic     [    FlitWidth-1:0]                     mq_push_flit,
    output logic                                             csr_wr_valid,
    output logic                                             csr_wr_parity,
    input  logic                                             csr_cur_parity,
    input  logic     [              1:0][ NumFlushChans-1:0] csr_flags,
    input  logic     [NumFlushChans-1:0]                     csr_sent,
    input  logic                                             csr_router_empty,
    input  logic                                             csr_inj_hold,
    input  logic                                             csr_inj_parity,
    input  err_inc_t [    NumErrSrc-1:0]                     err_in
);

  fa_table_if table_port[NumPorts] ();
  fa_inj_if minj ();
  fa_mq_if mq ();
  fa_flush_csr_if csr ();
  err_inc_t err[NumErrSrc];

  for (genvar port = 0; port < NumPorts; port++) begin : g_table
    assign table_port_req_valid[port] = table_port[port].req_valid;
    assign table_port_req_write[port] = table_port[port].req_write;
    assign table_port_req_word[port]  = table_port[port].req_word;
    assign table_port_req_data[port]  = table_port[port].req_data;
    assign table_port_req_be[port]    = table_port[port].req_be;
    assign table_port[port].req_ready = table_port_req_ready[port];
    assign table_port[port].rsp_valid = table_port_rsp_valid[port];
    assign table_port[port].rsp_data  = table_port_rsp_data[port];
  end

  for (genvar source = 0; source < NumErrSrc; source++) begin : g_err
    assign err[source] = err_in[source];
  end

  assign minj_valid       = minj.valid;
  assign minj_flit        = minj.flit;
  assign minj.ready       = minj_ready;
  assign mq_room          = mq.room;
  assign mq.push_valid    = mq_push_valid;
  assign mq.push_flit     = mq_push_flit;
  assign csr_wr_valid     = csr.wr_valid;
  assign csr_wr_parity    = csr.wr_parity;
  assign csr.cur_parity   = csr_cur_parity;
  assign csr.flags        = csr_flags;
  assign csr.sent         = csr_sent;
  assign csr.router_empty = csr_router_empty;
  assign csr.inj_hold     = csr_inj_hold;
  assign csr.inj_parity   = csr_inj_parity;

  fa_mgmt u_mgmt (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .cfg       (cfg),
      .table_port(table_port),
      .minj      (minj),
      .mq        (mq),
      .csr       (csr),
      .err_in    (err)
  );

endmodule
