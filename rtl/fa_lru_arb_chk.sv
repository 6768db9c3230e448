// Assertions for fa_lru_arb, bound into every instance

// Checker lines are left out of the coverage figures, so we keep them out
// of the coverage setup, which was too long to compile in the router bench
// verilator coverage_off

module fa_lru_arb_chk #(
    parameter int unsigned N = 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic [N-1:0]        request,
    input logic                move,
    input logic [N-1:0]        grant,
    input logic [N-1:0][N-1:0] above
);

  // Total order. The relation must be irreflexive and antisymmetric, and
  // such a relation is transitive exactly when the requesters have N
  // different counts of requesters below them, which costs N squared steps
  // instead of N cubed.
  logic         order_ok;
  logic [N-1:0] depth_seen;

  always_comb begin
    order_ok   = 1'b1;
    depth_seen = '0;
    for (int i = 0; i < N; i++) begin
      int unsigned below;
      below = 0;
      for (int j = 0; j < N; j++) begin
        if (i == j && above[i][j]) order_ok = 1'b0;
        if (i != j && above[i][j] == above[j][i]) order_ok = 1'b0;
        if (above[i][j]) below++;
      end
      if (below < N) depth_seen[below] = 1'b1;
    end
    if (depth_seen != '1) order_ok = 1'b0;
  end

  // Previous cycle
  logic [N-1:0]        grant_q;
  logic                moved_q;
  logic [N-1:0][N-1:0] above_q;
  logic                live_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
      moved_q <= 1'b0;
      above_q <= '0;
      live_q  <= 1'b0;
    end else begin
      grant_q <= grant;
      moved_q <= move && grant != '0;
      above_q <= above;
      live_q  <= 1'b1;
    end
  end

  // After a move the last winner is below every other requester, and the
  // others keep their order among themselves
  logic move_ok;

  always_comb begin
    move_ok = 1'b1;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i != j && moved_q) begin
          if (grant_q[i] && above[i][j]) move_ok = 1'b0;
          if (!grant_q[i] && !grant_q[j] && above[i][j] != above_q[i][j]) move_ok = 1'b0;
        end
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & (grant - 1'b1)) == '0);

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);

  a_grant_any :
  assert property (@(posedge clk) disable iff (!rst_n) request == '0 || grant != '0);

  a_total_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  a_move :
  assert property (@(posedge clk) disable iff (!rst_n) move_ok);

  a_still :
  assert property (@(posedge clk) disable iff (!rst_n) !live_q || moved_q || above == above_q);

endmodule

bind fa_lru_arb fa_lru_arb_chk #(.N(N)) u_lru_arb_chk (.*);

// verilator coverage_on
