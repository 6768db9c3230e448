// Cover points of a torus output: credit counters, the VC2 mark and reset with a flit
// in the link register

module fa_output_port_cov
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    live,
    input logic [CreditWidth-1:0]                  init_credits,
    input logic [     NumVcs-1:0][CreditWidth-1:0] count,
    input logic                                    give_mark,
    input logic                                    link_valid,
    input logic                                    mark,
    input logic                                    reserved,
    input logic                                    hold,
    input logic                                    serving,
    input logic                                    asking,
    input logic                                    mark_req,
    input logic                                    mark_ack,
    input logic                                    send_enter
);

  default clocking cb @(posedge clk);
  endclocking

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));
  `define FA_COVER_RESET(label, expr) label : cover property (rst_n ##1 (!rst_n && (expr)));

  if (PortId == PortEast) begin : g_east
    `FA_COVER(c_credit_east_vc0_zero, live && count[Vc0] == '0)
    `FA_COVER(c_credit_east_vc1_zero, live && count[Vc1] == '0)
    `FA_COVER(c_credit_east_vc2_zero, live && count[Vc2] == '0)
    `FA_COVER(c_credit_east_vc0_init, live && count[Vc0] == init_credits)
    `FA_COVER(c_credit_east_vc1_init, live && count[Vc1] == init_credits)
    `FA_COVER(c_credit_east_vc2_init, live && count[Vc2] == init_credits)
    `FA_COVER_RESET(c_reset_output_east, link_valid)
  end

  if (PortId == PortWest) begin : g_west
    `FA_COVER(c_credit_west_vc0_zero, live && count[Vc0] == '0)
    `FA_COVER(c_credit_west_vc1_zero, live && count[Vc1] == '0)
    `FA_COVER(c_credit_west_vc2_zero, live && count[Vc2] == '0)
    `FA_COVER(c_credit_west_vc0_init, live && count[Vc0] == init_credits)
    `FA_COVER(c_credit_west_vc1_init, live && count[Vc1] == init_credits)
    `FA_COVER(c_credit_west_vc2_init, live && count[Vc2] == init_credits)
    `FA_COVER_RESET(c_reset_output_west, link_valid)
  end

  if (PortId == PortNorth) begin : g_north
    `FA_COVER(c_credit_north_vc0_zero, live && count[Vc0] == '0)
    `FA_COVER(c_credit_north_vc1_zero, live && count[Vc1] == '0)
    `FA_COVER(c_credit_north_vc2_zero, live && count[Vc2] == '0)
    `FA_COVER(c_credit_north_vc0_init, live && count[Vc0] == init_credits)
    `FA_COVER(c_credit_north_vc1_init, live && count[Vc1] == init_credits)
    `FA_COVER(c_credit_north_vc2_init, live && count[Vc2] == init_credits)
    `FA_COVER_RESET(c_reset_output_north, link_valid)
  end

  if (PortId == PortSouth) begin : g_south
    `FA_COVER(c_credit_south_vc0_zero, live && count[Vc0] == '0)
    `FA_COVER(c_credit_south_vc1_zero, live && count[Vc1] == '0)
    `FA_COVER(c_credit_south_vc2_zero, live && count[Vc2] == '0)
    `FA_COVER(c_credit_south_vc0_init, live && count[Vc0] == init_credits)
    `FA_COVER(c_credit_south_vc1_init, live && count[Vc1] == init_credits)
    `FA_COVER(c_credit_south_vc2_init, live && count[Vc2] == init_credits)
    `FA_COVER_RESET(c_reset_output_south, link_valid)
  end

  `FA_COVER(c_mark_received, give_mark)

  // Reserved credit
  `FA_COVER(c_reserve_set, live && !reserved && hold)
  `FA_COVER(c_reserve_request_waits, live && reserved && serving)
  `FA_COVER(c_reserve_with_mark, live && reserved && mark)
  `FA_COVER(c_reserve_cleared_idle, live && reserved && !send_enter && !hold)
  `FA_COVER(c_ack_with_request, live && mark_ack && asking && mark_req)
  c_reserve_late_entry :
  cover property (disable iff (!rst_n)
      live && reserved && !send_enter ##1 live && reserved && !send_enter ##1
      live && reserved && send_enter);

  `undef FA_COVER
  `undef FA_COVER_RESET

endmodule

bind fa_output_port fa_output_port_cov #(
    .PortId(PortId)
) u_output_port_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .live        (live),
    .init_credits(init_credits),
    .count       (count),
    .give_mark   (give_mark),
    .link_valid  (link_valid),
    .mark        (mark),
    .reserved    (reserved_q),
    .hold        (hold),
    .serving     (serving_q),
    .asking      (asking_q),
    .mark_req    (link.mark_req),
    .mark_ack    (up.mark_ack),
    .send_enter  (out.send_enter)
);
