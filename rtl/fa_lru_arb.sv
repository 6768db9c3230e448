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

  // Upper triangle, order_q[i][j] for i < j. The rest is constant and unread.
  // verilator lint_off UNUSEDSIGNAL
  logic [N-1:0][N-1:0] order_q;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar i = 0; i < N; i++) begin : g_row
    for (genvar j = 0; j < N; j++) begin : g_col
      if (i < j) begin : g_upper
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            order_q[i][j] <= 1'b1;
          end else if (move && grant[i]) begin
            order_q[i][j] <= 1'b0;
          end else if (move && grant[j]) begin
            order_q[i][j] <= 1'b1;
          end
        end

        assign above[i][j] = order_q[i][j];
      end else if (i > j) begin : g_lower
        assign order_q[i][j] = 1'b0;
        assign above[i][j]   = !order_q[j][i];
      end else begin : g_diagonal
        assign order_q[i][j] = 1'b0;
        assign above[i][j]   = 1'b0;
      end
    end
  end

  // Winner
  for (genvar i = 0; i < N; i++) begin : g_grant
    logic [N-1:0] beaten_by;

    for (genvar j = 0; j < N; j++) begin : g_rival
      assign beaten_by[j] = request[j] && above[j][i];
    end

    assign grant[i] = request[i] && (beaten_by == '0);
  end

endmodule
