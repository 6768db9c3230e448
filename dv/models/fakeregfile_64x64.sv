// Simulation model of the fakeregfile_64x64 slot memory macro, written from the
// pins of its library view: one synchronous read port and one write port with
// a bit mask

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned Depth = 64;
  localparam int unsigned Width = 64;

  logic [Width-1:0] mem[Depth];

  function automatic logic [Width-1:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // Contents are random at power-up, from $urandom, so a run repeats exactly
  // with the same simulator seed
  initial begin
    for (int word = 0; word < Depth; word++) begin
      mem[word] = random_word();
    end
  end

  // The read data is random after a cycle without ren_in, so that a design
  // relying on a held read word fails. A read of the word being written in the
  // same cycle is not defined by the library view, so it returns random data.
  always @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= random_word();
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
