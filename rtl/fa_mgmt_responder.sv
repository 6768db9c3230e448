// Remote request responder

// Requests from the local output wait in a 4-entry queue and run in order on the
// register block. A write that the block refuses is dropped and reported as a
// reject. A read leaves its answer in a response register for the injection
// stage, and the next read waits until that register is free.
module fa_mgmt_responder
  import fa_pkg::*;
#(
    parameter int unsigned QueueDepth = 4
) (
    input logic clk,
    input logic rst_n,

    // Requests from the local output
    input  logic                            push_valid,
    input  logic [           FlitWidth-1:0] push_flit,
    output logic                            room,
    output logic [$clog2(QueueDepth+1)-1:0] count,

    // Register block
    output logic                    acc_valid,
    output logic                    acc_write,
    output logic [RegAddrWidth-1:0] acc_addr,
    output logic [   DataWidth-1:0] acc_wdata,
    output logic [ DataWidth/8-1:0] acc_be,
    input  logic                    acc_done,
    input  logic [   DataWidth-1:0] acc_rdata,
    input  logic                    acc_error,

    // Response toward the injection stage
    output logic                 out_valid,
    output logic [FlitWidth-1:0] out_flit,
    input  logic                 out_load,

    output logic reject
);

  localparam int unsigned PtrWidth = $clog2(QueueDepth);
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned StrobeWidth = DataWidth / 8;

  typedef struct packed {
    logic                    is_read;
    logic [RegAddrWidth-1:0] addr;
    logic [DataWidth-1:0]    data;
  } request_t;

  request_t                  queue    [QueueDepth];
  logic       [PtrWidth-1:0] head;
  logic       [PtrWidth-1:0] tail;

  // Queue
  // A request's destination is this tile and its error bit is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  mgmt_flit_t                incoming;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      push;
  logic                      pop;

  assign incoming = push_flit;
  assign push = push_valid && (count != CountWidth'(QueueDepth));
  assign pop = acc_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      count <= '0;
    end else begin
      if (push) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
      end
      count <= count + CountWidth'(push) - CountWidth'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      queue[tail] <= '{
          is_read: (incoming.ftype == FlitRead),
          addr: incoming.addr,
          data: incoming.data
      };
    end
  end

  assign room = (count != CountWidth'(QueueDepth));

  // Head on the register block
  request_t                   request;
  logic                       in_table;
  logic     [StrobeWidth-1:0] table_be_bits;

  assign request   = queue[head];
  assign acc_valid = (count != '0) && !(request.is_read && out_valid);
  assign acc_write = !request.is_read;
  assign acc_addr  = request.addr;
  assign acc_wdata = request.data;

  // Remote table writes carry each entry's enable in bit 7 of its byte
  always_comb begin
    table_be_bits = '0;
    for (int b = 0; b < StrobeWidth; b++) begin
      table_be_bits[b] = request.data[8*b+7];
    end
  end

  assign in_table = (request.addr >= RegTableBase) &&
                    (request.addr < RegTableBase + RegAddrWidth'(TableWords));
  assign acc_be = in_table ? table_be_bits : '1;

  // Response register
  // The reserved bits of the requester field are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  read_info_t info;
  /* verilator lint_on UNUSEDSIGNAL */
  mgmt_flit_t answer;

  assign info = request.data;

  always_comb begin
    answer        = '0;
    answer.ftype  = flit_type_e'({1'b1, info.tag});
    answer.dest_x = info.req_x;
    answer.dest_y = info.req_y;
    answer.addr   = request.addr;
    answer.error  = acc_error;
    answer.data   = acc_error ? '0 : acc_rdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (acc_done && request.is_read) begin
      out_valid <= 1'b1;
    end else if (out_load) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (acc_done && request.is_read) begin
      out_flit <= answer;
    end
  end

  assign reject = acc_done && !request.is_read && acc_error;

endmodule
