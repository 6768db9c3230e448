// One bank of slot memory, in a fakeregfile_64x64 macro at the shipped pool size

module fa_slot_mem
  import fa_pkg::*;
#(
    parameter int unsigned Words = NumSlots / NumBanks,
    localparam int unsigned AddrWidth = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                 clk,
    input  logic                 rd_en,
    input  logic [AddrWidth-1:0] rd_addr,
    output logic [FlitWidth-1:0] rd_data,
    input  logic                 wr_en,
    input  logic [AddrWidth-1:0] wr_addr,
    input  logic [FlitWidth-1:0] wr_data
);

  localparam int unsigned MacroAddrWidth = $clog2(SlotMemWords);

  if (Words == NumSlots / NumBanks) begin : g_macro
    fakeregfile_64x64 u_macro (
        .rclk     (clk),
        .ren_in   (rd_en),
        .raddr_in (MacroAddrWidth'(rd_addr)),
        .rdata_out(rd_data),
        .wclk     (clk),
        .wen_in   (wr_en),
        .waddr_in (MacroAddrWidth'(wr_addr)),
        .wdata_in (wr_data),
        .wmask_in ({FlitWidth{1'b1}})
    );
  end else begin : g_array
    logic [FlitWidth-1:0] mem[Words];

    always_ff @(posedge clk) begin
      if (rd_en) rd_data <= mem[rd_addr];
      if (wr_en) mem[wr_addr] <= wr_data;
    end
  end

endmodule
