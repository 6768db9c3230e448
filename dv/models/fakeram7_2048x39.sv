// Simulation model of the fakeram7_2048x39 route table macro

module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int unsigned Depth = 2048;
  localparam int unsigned Width = 39;

  logic [Width-1:0] mem[Depth];

  function automatic logic [Width-1:0] random_word();
    return Width'({$urandom, $urandom});
  endfunction

  // Contents are random at power-up. They come from $urandom, so a run is
  // repeated exactly with the same simulator seed.
  initial begin
    for (int word = 0; word < Depth; word++) begin
      mem[word] = random_word();
    end
  end

  // The output is random after a cycle without ce_in, so that a design
  // relying on a held read word fails.
  always @(posedge clk) begin
    if (ce_in) begin
      rd_out <= mem[addr_in];
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end
    end else begin
      rd_out <= random_word();
    end
  end

endmodule
