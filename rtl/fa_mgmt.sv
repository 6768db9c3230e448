// Management unit

// APB and the remote responder share one register block that holds the
// configuration, sequences route table accesses and executes remote requests.
// Management flits leave through one injection stage that alternates between
// the requester's commands and the responder's answers. Flits reaching the local
// output are split here: responses go to the requester, requests to the
// responder's queue.
module fa_mgmt
  import fa_pkg::*;
#(
    parameter logic [NumTorus-1:0] PortsPresent = '1
) (
    input logic clk,
    input logic rst_n,

    // APB4 completer
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    // Byte address bits 1:0 and pprot are ignored by the register map.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [         13:0] paddr,
    input  logic [          2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [DataWidth-1:0] pwdata,
    input  logic [          3:0] pstrb,
    output logic [DataWidth-1:0] prdata,
    output logic                 pready,
    output logic                 pslverr,

    output cfg_t cfg,
    fa_table_if.mgmt table_port[NumPorts],
    fa_inj_if.mgmt minj,
    fa_mq_if.mgmt mq,
    fa_flush_csr_if.mgmt csr,
    input err_inc_t err_in[NumErrSrc]
);

  localparam int unsigned CountWidth = 16;
  localparam int unsigned TimeoutWidth = 24;
  localparam int unsigned NumTags = 1 << TagWidth;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned StrobeWidth = DataWidth / 8;

  // APB access phase
  logic                 apb_valid;
  logic                 apb_done;
  logic [DataWidth-1:0] apb_rdata;
  logic                 apb_error;

  assign apb_valid = rst_n && psel && penable;
  assign pready = apb_valid && apb_done;
  assign prdata = (pready && !pwrite) ? apb_rdata : '0;
  assign pslverr = pready && apb_error;

  // Responder access
  logic                                      resp_valid;
  logic                                      resp_write;
  logic [  RegAddrWidth-1:0]                 resp_addr;
  logic [     DataWidth-1:0]                 resp_wdata;
  logic [   StrobeWidth-1:0]                 resp_be;
  logic                                      resp_done;
  logic [     DataWidth-1:0]                 resp_rdata;
  logic                                      resp_error;

  // Remote access registers and status
  logic [    CoordWidth-1:0]                 remote_dest_x;
  logic [    CoordWidth-1:0]                 remote_dest_y;
  logic [  RegAddrWidth-1:0]                 remote_addr;
  logic [     DataWidth-1:0]                 remote_wdata;
  logic [  TimeoutWidth-1:0]                 remote_timeout;
  logic                                      cmd_write;
  logic                                      cmd_read;
  logic                                      cmd_abort;
  logic [       NumTags-1:0]                 cmd_free;
  logic                                      remote_busy;
  logic                                      remote_done;
  logic                                      remote_error;
  logic                                      remote_timed_out;
  logic [       NumTags-1:0]                 remote_held;
  logic [     DataWidth-1:0]                 remote_rdata;
  logic                                      remote_waiting;
  logic [      TagWidth-1:0]                 remote_tag;

  // Errors
  logic [        NumErr-1:0]                 err_status;
  logic [        NumErr-1:0][CountWidth-1:0] err_count;
  logic [        NumErr-1:0]                 err_status_clear;
  logic [        NumErr-1:0]                 err_count_clear;
  logic                                      stray;
  logic                                      reject;

  // Route table command
  logic                                      table_req_valid;
  logic                                      table_req_write;
  logic [TableWordWidth-1:0]                 table_req_word;
  logic [     DataWidth-1:0]                 table_req_data;
  logic [EntriesPerWord-1:0]                 table_req_be;
  logic                                      table_req_ready;
  logic                                      table_rsp_valid;
  logic [     DataWidth-1:0]                 table_rsp_data;

  logic                                      cfg_written;
  logic                                      flush_wr_valid;

  assign flush_wr_valid = csr.wr_valid;

  fa_mgmt_regs #(
      .PortsPresent(PortsPresent),
      .CountWidth  (CountWidth),
      .TimeoutWidth(TimeoutWidth),
      .NumTags     (NumTags)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_valid       (apb_valid),
      .apb_write       (pwrite),
      .apb_addr        (paddr[13:2]),
      .apb_wdata       (pwdata),
      .apb_be          (pstrb),
      .apb_done        (apb_done),
      .apb_rdata       (apb_rdata),
      .apb_error       (apb_error),
      .resp_valid      (resp_valid),
      .resp_write      (resp_write),
      .resp_addr       (resp_addr),
      .resp_wdata      (resp_wdata),
      .resp_be         (resp_be),
      .resp_done       (resp_done),
      .resp_rdata      (resp_rdata),
      .resp_error      (resp_error),
      .cfg             (cfg),
      .csr             (csr),
      .cfg_written     (cfg_written),
      .remote_dest_x   (remote_dest_x),
      .remote_dest_y   (remote_dest_y),
      .remote_addr     (remote_addr),
      .remote_wdata    (remote_wdata),
      .remote_timeout  (remote_timeout),
      .cmd_write       (cmd_write),
      .cmd_read        (cmd_read),
      .cmd_abort       (cmd_abort),
      .cmd_free        (cmd_free),
      .remote_busy     (remote_busy),
      .remote_done     (remote_done),
      .remote_error    (remote_error),
      .remote_timed_out(remote_timed_out),
      .remote_held     (remote_held),
      .remote_rdata    (remote_rdata),
      .err_status      (err_status),
      .err_count       (err_count),
      .err_status_clear(err_status_clear),
      .err_count_clear (err_count_clear),
      .table_req_valid (table_req_valid),
      .table_req_write (table_req_write),
      .table_req_word  (table_req_word),
      .table_req_data  (table_req_data),
      .table_req_be    (table_req_be),
      .table_req_ready (table_req_ready),
      .table_rsp_valid (table_rsp_valid),
      .table_rsp_data  (table_rsp_data)
  );

  // Every table copy gets the same command, and copy 0 answers for all of them
  for (genvar copy = 0; copy < NumPorts; copy++) begin : g_table
    assign table_port[copy].req_valid = table_req_valid;
    assign table_port[copy].req_write = table_req_write;
    assign table_port[copy].req_word  = table_req_word;
    assign table_port[copy].req_data  = table_req_data;
    assign table_port[copy].req_be    = table_req_be;
  end

  assign table_req_ready = table_port[0].req_ready;
  assign table_rsp_valid = table_port[0].rsp_valid;
  assign table_rsp_data  = table_port[0].rsp_data;

  // Local output split
  logic request_push;
  logic response_push;

  assign request_push = mq.push_valid &&
                        ((mq.push_flit[FlitWidth-1-:3] == FlitWrite) ||
                         (mq.push_flit[FlitWidth-1-:3] == FlitRead));
  assign response_push = mq.push_valid && is_response(mq.push_flit);

  // Injection stage
  logic                 remote_out_valid;
  logic [FlitWidth-1:0] remote_out_flit;
  logic                 remote_load;
  logic                 remote_sent;
  logic                 answer_valid;
  logic [FlitWidth-1:0] answer_flit;
  logic                 answer_load;
  logic                 inj_valid;
  logic [FlitWidth-1:0] inj_flit;
  logic                 inj_ready;
  logic                 inj_from_remote;
  logic                 prefer_remote;
  logic                 stage_free;
  logic                 pick_remote;

  assign inj_ready   = minj.ready;
  assign stage_free  = !inj_valid || inj_ready;
  assign pick_remote = remote_out_valid && (prefer_remote || !answer_valid);
  assign remote_load = stage_free && pick_remote;
  assign answer_load = stage_free && answer_valid && !pick_remote;
  assign remote_sent = inj_valid && inj_ready && inj_from_remote;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_valid       <= 1'b0;
      inj_from_remote <= 1'b0;
      prefer_remote   <= 1'b0;
    end else if (remote_load || answer_load) begin
      inj_valid       <= 1'b1;
      inj_from_remote <= remote_load;
      prefer_remote   <= !remote_load;
    end else if (inj_ready) begin
      inj_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (remote_load) begin
      inj_flit <= remote_out_flit;
    end else if (answer_load) begin
      inj_flit <= answer_flit;
    end
  end

  assign minj.valid = inj_valid;
  assign minj.flit  = inj_flit;

  fa_mgmt_remote #(
      .TimeoutWidth(TimeoutWidth),
      .NumTags     (NumTags)
  ) u_remote (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .dest_x        (remote_dest_x),
      .dest_y        (remote_dest_y),
      .addr          (remote_addr),
      .wdata         (remote_wdata),
      .timeout_cycles(remote_timeout),
      .cmd_write     (cmd_write),
      .cmd_read      (cmd_read),
      .cmd_abort     (cmd_abort),
      .cmd_free      (cmd_free),
      .busy          (remote_busy),
      .done          (remote_done),
      .error         (remote_error),
      .timed_out     (remote_timed_out),
      .held_tags     (remote_held),
      .rdata         (remote_rdata),
      .out_valid     (remote_out_valid),
      .out_flit      (remote_out_flit),
      .out_load      (remote_load),
      .out_sent      (remote_sent),
      .rsp_valid     (response_push),
      .rsp_flit      (mq.push_flit),
      .stray         (stray),
      .read_waiting  (remote_waiting),
      .read_tag      (remote_tag)
  );

  logic [$clog2(QueueDepth+1)-1:0] queue_count;

  fa_mgmt_responder #(
      .QueueDepth(QueueDepth)
  ) u_responder (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(request_push),
      .push_flit (mq.push_flit),
      .room      (mq.room),
      .count     (queue_count),
      .acc_valid (resp_valid),
      .acc_write (resp_write),
      .acc_addr  (resp_addr),
      .acc_wdata (resp_wdata),
      .acc_be    (resp_be),
      .acc_done  (resp_done),
      .acc_rdata (resp_rdata),
      .acc_error (resp_error),
      .out_valid (answer_valid),
      .out_flit  (answer_flit),
      .out_load  (answer_load),
      .reject    (reject)
  );

  fa_mgmt_errors #(
      .CountWidth(CountWidth)
  ) u_errors (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_in      (err_in),
      .stray       (stray),
      .reject      (reject),
      .status_clear(err_status_clear),
      .count_clear (err_count_clear),
      .status      (err_status),
      .count       (err_count)
  );

endmodule
