// Assertions for the management unit

// verilator coverage_off

module fa_mgmt_chk
  import fa_pkg::*;
#(
    parameter int unsigned QueueDepth = 4,
    parameter int unsigned NumTags    = 4
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic                 psel,
    input logic                 penable,
    input logic                 pwrite,
    input logic [         13:0] paddr,
    input logic [DataWidth-1:0] pwdata,
    input logic [          3:0] pstrb,
    input logic [DataWidth-1:0] prdata,
    input logic                 pready,
    input logic                 pslverr,

    // Configuration
    input cfg_t cfg,
    input logic cfg_written,
    input logic flush_wr_valid,

    // Injection stage
    input logic                 inj_valid,
    input logic [FlitWidth-1:0] inj_flit,
    input logic                 inj_ready,
    input logic                 inj_from_remote,

    // Requester
    input logic                 remote_load,
    // Only the type and the read tag of the offered flit are checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [FlitWidth-1:0] remote_out_flit,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 remote_start_read,
    input logic                 remote_busy,
    input logic                 remote_done,
    input logic                 remote_timed_out,
    input logic                 remote_waiting,
    input logic [ TagWidth-1:0] remote_tag,
    input logic [  NumTags-1:0] remote_held,

    // Responder queue
    input logic                            request_push,
    input logic [$clog2(QueueDepth+1)-1:0] queue_count,

    // Route table command
    input logic                      table_req_valid,
    input logic                      table_req_write,
    input logic [TableWordWidth-1:0] table_req_word,
    input logic [     DataWidth-1:0] table_req_data,
    input logic [EntriesPerWord-1:0] table_req_be,
    input logic                      table_req_ready,
    input logic                      table_rsp_valid
);

  localparam int unsigned TypeWidth = 3;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam logic [CountWidth-1:0] QueueCount = CountWidth'(QueueDepth);

  logic [TypeWidth-1:0] inj_type;
  logic [TypeWidth-1:0] remote_type;
  logic [ TagWidth-1:0] remote_read_tag;
  logic                 paddr_table;
  logic                 apb_waiting;
  logic                 first_access;

  assign inj_type = inj_flit[FlitWidth-1-:TypeWidth];
  assign remote_type = remote_out_flit[FlitWidth-1-:TypeWidth];
  assign remote_read_tag = remote_out_flit[TagWidth-1:0];
  assign paddr_table = (paddr[13:2] >= RegTableBase) &&
                       (paddr[13:2] < RegTableBase + RegAddrWidth'(TableWords));

  // Access phase that has already waited
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_waiting <= 1'b0;
    end else begin
      apb_waiting <= psel && penable && !pready;
    end
  end

  assign first_access = psel && penable && !apb_waiting;

  // APB completer
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  a_ready_in_access :
  assert property (@(posedge clk) pready |-> psel && penable);

  a_outputs_with_ready :
  assert property (@(posedge clk) !pready |-> !pslverr && (prdata == '0));

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> !$isunknown({prdata, pslverr}));

  a_control_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) first_access && !paddr_table |-> pready);

  a_table_waits :
  assert property (@(posedge clk) disable iff (!rst_n) first_access && paddr_table |-> !pready);

  // APB requester must hold its access until pready. pwdata carries no
  // meaning in a read, so it is held in writes only.
  a_requester_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=>
      psel && penable && $stable(
      pwrite
  ) && $stable(
      paddr
  ) && $stable(
      pstrb
  ) && (!pwrite || $stable(
      pwdata
  )));

  // Configuration
  a_cfg_written :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_written |=> $stable(cfg));

  a_parity_lock :
  assert property (@(posedge clk) disable iff (!rst_n) flush_wr_valid |-> ($past(
      cfg.port_en
  ) == '0));

  // Injection handshake
  a_inj_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && !inj_ready |=> inj_valid && $stable(
      inj_flit
  ));

  a_inj_type :
  assert property (@(posedge clk) disable iff (!rst_n) inj_valid |-> (inj_type >= FlitWrite));

  // Remote reads
  a_tag_not_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      remote_load && (remote_type == FlitRead) |-> !remote_held[remote_read_tag]);

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      inj_valid && inj_ready && inj_from_remote && (inj_type == FlitRead) |->
      !remote_waiting);

  a_waiting_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      remote_waiting |-> remote_busy && !remote_held[remote_tag]);

  // Tags held when the read started
  logic [NumTags-1:0] held_at_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_at_start <= '0;
    end else if (remote_start_read) begin
      held_at_start <= remote_held;
    end
  end

  a_no_late_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      remote_waiting ##1 (remote_done && !remote_timed_out) |->
      !held_at_start[$past(
      remote_tag
  )]);

  // Request queue
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QueueCount);

  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) request_push |-> (queue_count < QueueCount));

  // Table command
  a_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_req_valid && !table_req_ready |=>
      table_req_valid && $stable(
      table_req_write
  ) && $stable(
      table_req_word
  ) && $stable(
      table_req_data
  ) && $stable(
      table_req_be
  ));

  a_table_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) table_rsp_valid |-> $past(
      table_req_valid && table_req_ready && !table_req_write
  ));

endmodule

bind fa_mgmt fa_mgmt_chk u_fa_mgmt_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .cfg              (cfg),
    .cfg_written      (cfg_written),
    .flush_wr_valid   (flush_wr_valid),
    .inj_valid        (inj_valid),
    .inj_flit         (inj_flit),
    .inj_ready        (inj_ready),
    .inj_from_remote  (inj_from_remote),
    .remote_load      (remote_load),
    .remote_out_flit  (remote_out_flit),
    .remote_start_read(cmd_read),
    .remote_busy      (remote_busy),
    .remote_done      (remote_done),
    .remote_timed_out (remote_timed_out),
    .remote_waiting   (remote_waiting),
    .remote_tag       (remote_tag),
    .remote_held      (remote_held),
    .request_push     (request_push),
    .queue_count      (queue_count),
    .table_req_valid  (table_req_valid),
    .table_req_write  (table_req_write),
    .table_req_word   (table_req_word),
    .table_req_data   (table_req_data),
    .table_req_be     (table_req_be),
    .table_req_ready  (table_req_ready),
    .table_rsp_valid  (table_rsp_valid)
);

// verilator coverage_on
