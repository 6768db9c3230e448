// Single-port RAM wrapper

module fa_sram_sp #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 39,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    Width-1:0] wdata,
    output logic [    Width-1:0] rdata
);

  if (Depth == 2048 && Width == 39) begin : g_macro
    fakeram7_2048x39 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_array
    logic [Width-1:0] mem[Depth];

    // A write also returns the old word, as the macro does
    always_ff @(posedge clk) begin
      if (ce) begin
        rdata <= mem[addr];
        if (we) begin
          mem[addr] <= wdata;
        end
      end
    end
  end

endmodule
