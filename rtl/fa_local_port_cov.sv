// Cover points of the local port: its credit counters and reset with spikes in the
// ejection queue

module fa_local_port_cov
  import fa_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [CreditWidth-1:0] vc0_credits,
    input logic [CreditWidth-1:0] vc2_credits,
    input logic                   ej_occupied
);

  localparam logic [CreditWidth-1:0] PoolCredits = CreditWidth'(SlotsPerVc);

  default clocking cb @(posedge clk);
  endclocking

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));
  `define FA_COVER_RESET(label, expr) label : cover property (rst_n ##1 (!rst_n && (expr)));

  `FA_COVER(c_credit_local_vc0_zero, vc0_credits == '0)
  `FA_COVER(c_credit_local_vc2_zero, vc2_credits == '0)
  `FA_COVER(c_credit_local_vc0_init, vc0_credits == PoolCredits)
  `FA_COVER(c_credit_local_vc2_init, vc2_credits == PoolCredits)
  `FA_COVER_RESET(c_reset_ejection, ej_occupied)

  `undef FA_COVER
  `undef FA_COVER_RESET

endmodule

bind fa_local_port fa_local_port_cov u_local_port_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .vc0_credits(vc0_credits_q),
    .vc2_credits(vc2_credits_q),
    .ej_occupied(ej_cnt_q != '0)
);
