// APB4 requester with blocking read and write tasks

module fa_tb_apb #(
    parameter string Name = "apb",
    parameter int WaitLimit = 1000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [13:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0]  pstrb,
    output logic [2:0]  pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  import fa_tb_pkg::*;

  localparam logic [31:0] ReadDataStep = 32'h9E37_79B9;

  bit busy = 0;
  int last_wait_cycles = 0;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer. Signals change only right after a rising edge, and pready,
  // prdata and pslverr are taken as they were in the cycle before the edge.
  // With now set, the caller is right after an edge and the setup phase starts
  // in the next cycle.
  task automatic transfer(input bit write_access, input logic [13:0] addr,
                          input logic [31:0] wdata, input logic [3:0] strb,
                          output logic [31:0] rdata, output logic err, input bit now = 0);
    int waited = 0;
    while (busy) @(posedge clk);
    busy = 1;
    if (!now) @(posedge clk);

    // Setup
    psel <= 1;
    penable <= 0;
    pwrite <= write_access;
    paddr <= addr;
    pwdata <= write_access ? wdata : 32'($urandom);
    pstrb <= write_access ? strb : 4'b0000;
    pprot <= 3'($urandom);
    @(posedge clk);

    // Access, held until pready. In a read pwdata carries no meaning, so it
    // changes in every cycle to catch a completer or checker that samples it.
    penable <= 1;
    if (!write_access) pwdata <= pwdata + ReadDataStep;
    forever begin
      @(posedge clk);
      if (pready) break;
      waited++;
      if (!write_access) pwdata <= pwdata + ReadDataStep;
      if (waited > WaitLimit) begin
        fail(Name, $sformatf("pready stayed low for %0d cycles at address 0x%04h", waited, addr));
        break;
      end
    end
    rdata = prdata;
    err = pslverr;
    last_wait_cycles = waited;
    psel <= 0;
    penable <= 0;
    busy = 0;
  endtask

  task automatic write(input logic [13:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic err);
    logic [31:0] unused;
    transfer(1, addr, data, strb, unused, err);
  endtask

  task automatic read(input logic [13:0] addr, output logic [31:0] data, output logic err);
    transfer(0, addr, '0, '0, data, err);
  endtask

  // Word-address shorthands that fail on an unexpected pslverr
  task automatic write_word(input int word, input logic [31:0] data);
    logic err;
    write(14'(word << 2), data, 4'hF, err);
    if (err) fail(Name, $sformatf("pslverr on write of word 0x%03h", word));
  endtask

  task automatic read_word(input int word, output logic [31:0] data);
    logic err;
    read(14'(word << 2), data, err);
    if (err) fail(Name, $sformatf("pslverr on read of word 0x%03h", word));
  endtask

  task automatic expect_word(input int word, input logic [31:0] expected,
                             input logic [31:0] mask = '1);
    logic [31:0] data;
    read_word(word, data);
    if ((data & mask) !== (expected & mask))
      fail(Name, $sformatf("word 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", word, data,
                           expected, mask));
  endtask

endmodule
