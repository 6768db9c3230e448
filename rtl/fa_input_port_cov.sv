// Cover points of an input port: the VC2 mark, reset with flits held, the two
// banks departing and reading, and the bank choice

module fa_input_port_cov
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic [NumVcs-1:0] credit,
    input logic              bubble,
    input logic              occupied,
    input logic              two_departures,
    input logic              read_routed_now,
    input logic              bank1_forced
);

  default clocking cb @(posedge clk);
  endclocking

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));
  `define FA_COVER_RESET(label, expr) label : cover property (rst_n ##1 (!rst_n && (expr)));

  if (PortId == PortEast) begin : g_east
    `FA_COVER_RESET(c_reset_input_east, occupied)
  end

  if (PortId == PortWest) begin : g_west
    `FA_COVER_RESET(c_reset_input_west, occupied)
  end

  if (PortId == PortNorth) begin : g_north
    `FA_COVER_RESET(c_reset_input_north, occupied)
  end

  if (PortId == PortSouth) begin : g_south
    `FA_COVER_RESET(c_reset_input_south, occupied)
  end

  if (PortId == PortLocal) begin : g_local
    `FA_COVER_RESET(c_reset_input_local, occupied)
  end

  `FA_COVER(c_mark_upstream, credit[Vc2] && bubble)
  `FA_COVER(c_two_departures, two_departures)
  `FA_COVER(c_read_routed_now, read_routed_now)
  `FA_COVER(c_bank1_forced, bank1_forced)

  `undef FA_COVER
  `undef FA_COVER_RESET

endmodule

bind fa_input_port fa_input_port_cov #(
    .PortId(PortId)
) u_input_port_cov (
    .clk(clk),
    .rst_n(rst_n),
    .credit(link.credit),
    .bubble(link.bubble),
    .occupied(occ_q != '0),
    .two_departures(sel_hit_valid == '1),
    .read_routed_now((mem_rd_en[0] && res_merge[slot.rd_slot[0]]) ||
                     (mem_rd_en[1] && res_merge[slot.rd_slot[1]])),
    .bank1_forced(arr_take && arr_bank && !bank_has_free[arr_vc][0] && !bank_pick)
);
