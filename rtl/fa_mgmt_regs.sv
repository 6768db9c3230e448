// Management register block

// APB and the remote responder share this block. Each cycle one new access is
// granted, APB first, and a control register answers in the cycle it is granted.
// Table window accesses go through a small sequencer that owns the table command
// port until the table has taken a write or returned a read, so a waiting table
// access never blocks control accesses of the other requester.
module fa_mgmt_regs
  import fa_pkg::*;
#(
    parameter logic        [NumTorus-1:0] PortsPresent = '1,
    parameter int unsigned                CountWidth   = 16,
    parameter int unsigned                TimeoutWidth = 24,
    parameter int unsigned                NumTags      = 4
) (
    input logic clk,
    input logic rst_n,

    // APB access phase
    input  logic                    apb_valid,
    input  logic                    apb_write,
    input  logic [RegAddrWidth-1:0] apb_addr,
    input  logic [   DataWidth-1:0] apb_wdata,
    input  logic [ DataWidth/8-1:0] apb_be,
    output logic                    apb_done,
    output logic [   DataWidth-1:0] apb_rdata,
    output logic                    apb_error,

    // Responder
    input  logic                    resp_valid,
    input  logic                    resp_write,
    input  logic [RegAddrWidth-1:0] resp_addr,
    input  logic [   DataWidth-1:0] resp_wdata,
    input  logic [ DataWidth/8-1:0] resp_be,
    output logic                    resp_done,
    output logic [   DataWidth-1:0] resp_rdata,
    output logic                    resp_error,

    // Configuration and flush state
    output cfg_t cfg,
    fa_flush_csr_if.mgmt csr,
    output logic cfg_written,

    // Remote access registers
    output logic [  CoordWidth-1:0] remote_dest_x,
    output logic [  CoordWidth-1:0] remote_dest_y,
    output logic [RegAddrWidth-1:0] remote_addr,
    output logic [   DataWidth-1:0] remote_wdata,
    output logic [TimeoutWidth-1:0] remote_timeout,
    output logic                    cmd_write,
    output logic                    cmd_read,
    output logic                    cmd_abort,
    output logic [     NumTags-1:0] cmd_free,
    input  logic                    remote_busy,
    input  logic                    remote_done,
    input  logic                    remote_error,
    input  logic                    remote_timed_out,
    input  logic [     NumTags-1:0] remote_held,
    input  logic [   DataWidth-1:0] remote_rdata,

    // Error status and counters
    input  logic [NumErr-1:0]                 err_status,
    input  logic [NumErr-1:0][CountWidth-1:0] err_count,
    output logic [NumErr-1:0]                 err_status_clear,
    output logic [NumErr-1:0]                 err_count_clear,

    // Route table command
    output logic                      table_req_valid,
    output logic                      table_req_write,
    output logic [TableWordWidth-1:0] table_req_word,
    output logic [     DataWidth-1:0] table_req_data,
    output logic [EntriesPerWord-1:0] table_req_be,
    input  logic                      table_req_ready,
    input  logic                      table_rsp_valid,
    input  logic [     DataWidth-1:0] table_rsp_data
);

  localparam int unsigned StrobeWidth = DataWidth / 8;
  localparam int unsigned CountIndexWidth = $clog2(NumErr);
  localparam int unsigned CmdWidth = 4 + NumTags;
  localparam logic [CreditWidth-1:0] MinCredit = CreditWidth'(1);
  localparam logic [CreditWidth-1:0] MaxCredit = CreditWidth'(MaxCredits);
  localparam logic [TimeoutWidth-1:0] TimeoutReset = TimeoutWidth'(32'h0001_0000);
  localparam logic [NumTorus-1:0][CreditWidth-1:0] CreditsReset = {NumTorus{MaxCredit}};

  typedef enum logic [1:0] {
    TableIdle,
    TableIssue,
    TableWait
  } table_state_e;

  function automatic logic in_table(input logic [RegAddrWidth-1:0] addr);
    return (addr >= RegTableBase) && (addr < RegTableBase + RegAddrWidth'(TableWords));
  endfunction

  function automatic logic [DataWidth-1:0] merge_bytes(input logic [DataWidth-1:0] old_word,
                                                       input logic [DataWidth-1:0] new_word,
                                                       input logic [StrobeWidth-1:0] be);
    for (int b = 0; b < StrobeWidth; b++) begin
      merge_bytes[8*b+:8] = be[b] ? new_word[8*b+:8] : old_word[8*b+:8];
    end
  endfunction

  // Register state
  cfg_t cfg_q;
  logic [CoordWidth-1:0] dest_x_q;
  logic [CoordWidth-1:0] dest_y_q;
  logic [RegAddrWidth-1:0] addr_q;
  logic [DataWidth-1:0] wdata_q;
  logic [TimeoutWidth-1:0] timeout_q;
  logic flush_wr_valid_q;
  logic flush_wr_parity_q;

  // Table sequencer state
  table_state_e table_state;
  logic table_owner_apb;
  logic table_write_q;
  logic [TableWordWidth-1:0] table_word_q;
  logic [DataWidth-1:0] table_data_q;
  logic [EntriesPerWord-1:0] table_be_q;
  logic table_busy;
  logic table_done;

  // Arbitration
  logic apb_table;
  logic resp_table;
  logic apb_new;
  logic resp_new;
  logic grant_apb;
  logic grant_resp;

  assign table_busy = (table_state != TableIdle);
  assign apb_table = in_table(apb_addr);
  assign resp_table = in_table(resp_addr);
  assign apb_new = apb_valid && !(table_busy && table_owner_apb);
  assign resp_new = resp_valid && !(table_busy && !table_owner_apb);
  assign grant_apb = apb_new && !(apb_table && table_busy);
  assign grant_resp = resp_new && !grant_apb && !(resp_table && table_busy);

  // Granted access
  logic                    sel_valid;
  logic                    sel_write;
  logic [RegAddrWidth-1:0] sel_addr;
  logic [   DataWidth-1:0] sel_wdata;
  logic [ StrobeWidth-1:0] sel_be;
  logic                    sel_table;
  logic                    ctrl_access;
  logic                    ctrl_write;
  logic                    table_start;

  assign sel_valid = grant_apb || grant_resp;
  assign sel_write = grant_apb ? apb_write : resp_write;
  assign sel_addr = grant_apb ? apb_addr : resp_addr;
  assign sel_wdata = grant_apb ? apb_wdata : resp_wdata;
  assign sel_be = grant_apb ? apb_be : resp_be;
  assign sel_table = grant_apb ? apb_table : resp_table;
  assign ctrl_access = sel_valid && !sel_table;
  assign ctrl_write = ctrl_access && sel_write;
  assign table_start = sel_valid && sel_table;

  // Error counter decode
  logic                       is_count;
  logic [   RegAddrWidth-1:0] count_offset;
  logic [CountIndexWidth-1:0] count_index;

  assign count_offset = sel_addr - RegErrCountBase;
  assign is_count = (sel_addr >= RegErrCountBase) && (count_offset < RegAddrWidth'(NumErr));
  assign count_index = count_offset[CountIndexWidth-1:0];

  // Read value, mapping and access rights
  logic [DataWidth-1:0] read_word;
  logic mapped;
  logic read_only;

  always_comb begin
    read_word = '0;
    mapped    = 1'b1;
    read_only = 1'b0;
    unique case (sel_addr)
      RegId: begin
        read_word = BlockId;
        read_only = 1'b1;
      end
      RegCtrl: read_word[0] = cfg_q.enable;
      RegPosition: read_word[15:0] = {cfg_q.my_y, cfg_q.my_x};
      RegSize: read_word[15:0] = {cfg_q.height_m1, cfg_q.width_m1};
      RegPortEnable: read_word[NumTorus-1:0] = cfg_q.port_en;
      RegCredits: read_word[NumTorus*CreditWidth-1:0] = cfg_q.init_credits;
      RegFlush: begin
        read_word[0] = csr.cur_parity;
        read_word[1] = csr.inj_hold;
        read_word[2] = csr.router_empty;
        read_word[3] = csr.inj_parity;
        read_word[16+:NumFlushChans] = csr.sent;
      end
      RegFlushFlags: begin
        read_word[0+:NumFlushChans] = csr.flags[0];
        read_word[16+:NumFlushChans] = csr.flags[1];
        read_only = 1'b1;
      end
      RegRemoteDest: read_word[15:0] = {dest_y_q, dest_x_q};
      RegRemoteAddr: read_word[RegAddrWidth-1:0] = addr_q;
      RegRemoteWdata: read_word = wdata_q;
      RegRemoteCmd: read_word = '0;
      RegRemoteStatus: begin
        read_word[0] = remote_busy;
        read_word[1] = remote_done;
        read_word[2] = remote_error;
        read_word[3] = remote_timed_out;
        read_word[4+:NumTags] = remote_held;
        read_only = 1'b1;
      end
      RegRemoteRdata: begin
        read_word = remote_rdata;
        read_only = 1'b1;
      end
      RegRemoteTimeout: read_word[TimeoutWidth-1:0] = timeout_q;
      RegErrStatus: read_word[NumErr-1:0] = err_status;
      default: begin
        if (is_count) begin
          read_word[CountWidth-1:0] = err_count[count_index];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  // Write value with byte strobes applied
  logic [DataWidth-1:0] write_word;
  logic [   NumErr-1:0] status_enable;

  assign write_word = merge_bytes(read_word, sel_wdata, sel_be);

  always_comb begin
    for (int bit_index = 0; bit_index < NumErr; bit_index++) begin
      status_enable[bit_index] = sel_be[bit_index/8];
    end
  end

  // Locks
  logic ports_off;
  logic lock_a_error;
  logic lock_b_error;
  logic lock_c_error;
  logic [NumTorus-1:0][CreditWidth-1:0] new_credits;
  // Bit 3 of REMOTE_CMD has no command.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CmdWidth-1:0] cmd_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmd_error;
  logic lock_error;

  assign ports_off = (cfg_q.port_en == '0);
  assign lock_a_error = (sel_be[1:0] != '0) && !ports_off;
  assign lock_c_error = sel_be[0] && !(ports_off && csr.router_empty);
  assign new_credits = write_word[NumTorus*CreditWidth-1:0];

  always_comb begin
    lock_b_error = 1'b0;
    for (int port = 0; port < NumTorus; port++) begin
      if (cfg_q.port_en[port] && (new_credits[port] != cfg_q.init_credits[port])) begin
        lock_b_error = 1'b1;
      end
      if ((new_credits[port] < MinCredit) || (new_credits[port] > MaxCredit)) begin
        lock_b_error = 1'b1;
      end
    end
  end

  // Both start bits at once is refused, and so is a start while busy unless it
  // comes with an abort, which ends the old access first.
  assign cmd_bits = sel_be[0] ? sel_wdata[CmdWidth-1:0] : '0;
  assign cmd_error = (cmd_bits[0] && cmd_bits[1]) ||
                     ((cmd_bits[0] || cmd_bits[1]) && remote_busy && !cmd_bits[2]);

  always_comb begin
    unique case (sel_addr)
      RegPosition, RegSize: lock_error = lock_a_error;
      RegCredits: lock_error = lock_b_error;
      RegFlush: lock_error = lock_c_error;
      RegRemoteCmd: lock_error = cmd_error;
      default: lock_error = 1'b0;
    endcase
  end

  logic access_error;
  logic write_ok;

  assign access_error = !mapped || (sel_write && (read_only || lock_error));
  assign write_ok = ctrl_write && !access_error;

  // Control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q.enable       <= 1'b0;
      cfg_q.my_x         <= '0;
      cfg_q.my_y         <= '0;
      cfg_q.width_m1     <= '0;
      cfg_q.height_m1    <= '0;
      cfg_q.port_en      <= '0;
      cfg_q.init_credits <= CreditsReset;
      dest_x_q           <= '0;
      dest_y_q           <= '0;
      addr_q             <= '0;
      wdata_q            <= '0;
      timeout_q          <= TimeoutReset;
    end else if (write_ok) begin
      unique case (sel_addr)
        RegCtrl: cfg_q.enable <= write_word[0];
        RegPosition: {cfg_q.my_y, cfg_q.my_x} <= write_word[15:0];
        RegSize: {cfg_q.height_m1, cfg_q.width_m1} <= write_word[15:0];
        RegPortEnable: cfg_q.port_en <= write_word[NumTorus-1:0] & PortsPresent;
        RegCredits: cfg_q.init_credits <= new_credits;
        RegRemoteDest: {dest_y_q, dest_x_q} <= write_word[15:0];
        RegRemoteAddr: addr_q <= write_word[RegAddrWidth-1:0];
        RegRemoteWdata: wdata_q <= write_word;
        RegRemoteTimeout: timeout_q <= write_word[TimeoutWidth-1:0];
        default: ;
      endcase
    end
  end

  // Flush parity write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_wr_valid_q  <= 1'b0;
      flush_wr_parity_q <= 1'b0;
    end else begin
      flush_wr_valid_q <= write_ok && (sel_addr == RegFlush) && sel_be[0];
      if (write_ok && (sel_addr == RegFlush) && sel_be[0]) begin
        flush_wr_parity_q <= sel_wdata[0];
      end
    end
  end

  assign csr.wr_valid = flush_wr_valid_q;
  assign csr.wr_parity = flush_wr_parity_q;

  // Remote commands
  assign cmd_write = write_ok && (sel_addr == RegRemoteCmd) && cmd_bits[0];
  assign cmd_read = write_ok && (sel_addr == RegRemoteCmd) && cmd_bits[1];
  assign cmd_abort = write_ok && (sel_addr == RegRemoteCmd) && cmd_bits[2];
  assign cmd_free = (write_ok && (sel_addr == RegRemoteCmd)) ? cmd_bits[4+:NumTags] : '0;

  // Error clears
  always_comb begin
    err_status_clear = '0;
    err_count_clear  = '0;
    if (write_ok && (sel_addr == RegErrStatus)) begin
      err_status_clear = sel_wdata[NumErr-1:0] & status_enable;
    end
    if (write_ok && is_count) begin
      err_count_clear[count_index] = 1'b1;
    end
  end

  // Table sequencer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_state     <= TableIdle;
      table_owner_apb <= 1'b0;
    end else begin
      unique case (table_state)
        TableIdle: begin
          if (table_start) begin
            table_state     <= TableIssue;
            table_owner_apb <= grant_apb;
          end
        end
        TableIssue: begin
          if (table_req_ready) begin
            table_state <= table_write_q ? TableIdle : TableWait;
          end
        end
        TableWait: begin
          if (table_rsp_valid) begin
            table_state <= TableIdle;
          end
        end
        default: table_state <= TableIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((table_state == TableIdle) && table_start) begin
      table_write_q <= sel_write;
      table_word_q  <= sel_addr[TableWordWidth-1:0];
      table_data_q  <= sel_wdata;
      table_be_q    <= sel_write ? sel_be : '0;
    end
  end

  assign table_done = ((table_state == TableIssue) && table_req_ready && table_write_q) ||
                      ((table_state == TableWait) && table_rsp_valid);

  assign table_req_valid = (table_state == TableIssue);
  assign table_req_write = table_write_q;
  assign table_req_word = table_word_q;
  assign table_req_data = table_data_q;
  assign table_req_be = table_be_q;

  // Answers
  assign apb_done = (grant_apb && !apb_table) || (table_done && table_owner_apb);
  assign apb_rdata = apb_table ? table_rsp_data : read_word;
  assign apb_error = grant_apb && !apb_table && access_error;

  assign resp_done = (grant_resp && !resp_table) || (table_done && !table_owner_apb);
  assign resp_rdata = resp_table ? table_rsp_data : read_word;
  assign resp_error = grant_resp && !resp_table && access_error;

  assign cfg = cfg_q;
  assign cfg_written = write_ok;

  assign remote_dest_x = dest_x_q;
  assign remote_dest_y = dest_y_q;
  assign remote_addr = addr_q;
  assign remote_wdata = wdata_q;
  assign remote_timeout = timeout_q;

endmodule
