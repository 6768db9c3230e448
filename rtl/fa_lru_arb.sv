// Least-recently-used matrix arbiter. One register per pair of requesters
// says which of the two is above. The winner is the requester that asks with
// no asking requester above it, and a move puts the winner below all others.
// Reset puts the requesters in index order, requester 0 on top.

module fa_lru_arb #(
    parameter int unsigned N = 2
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [N-1:0]        request,
    input  logic                move,
    output logic [N-1:0]        grant,
    output logic [N-1:0][N-1:0] above
);

  // Upper triangle, row by row, bit pair_index(i, j) for i < j
  localparam int unsigned NumPairs = N * (N - 1) / 2;

  function automatic int unsigned pair_index(input int unsigned i, input int unsigned j);
    return i * N - i * (i + 1) / 2 + j - i - 1;
  endfunction

  logic [NumPairs-1:0] order_q;

  // One process for the whole triangle keeps the simulator's per-block
  // coverage and setup code small in benches with many arbiters
  always_ff @(posedge clk) begin
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (!rst_n) begin
          order_q[pair_index(i, j)] <= 1'b1;
        end else if (move && grant[i]) begin
          order_q[pair_index(i, j)] <= 1'b0;
        end else if (move && grant[j]) begin
          order_q[pair_index(i, j)] <= 1'b1;
        end
      end
    end
  end

  // Full matrix
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i < j) begin
          above[i][j] = order_q[pair_index(i, j)];
        end else if (i > j) begin
          above[i][j] = !order_q[pair_index(j, i)];
        end else begin
          above[i][j] = 1'b0;
        end
      end
    end
  end

  // Winner
  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant[i] = request[i];
      for (int j = 0; j < N; j++) begin
        if (request[j] && above[j][i]) grant[i] = 1'b0;
      end
    end
  end

endmodule
