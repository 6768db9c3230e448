// Cover points of the route stage: multicast fan-out, table writes against
// lookups and management turn drops

module fa_route_unit_cov
  import fa_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      res_valid,
    input logic                      res_free,
    input logic [      NumPorts-1:0] res_branch,
    input logic                      mgmt_turn_drop,
    input logic                      spike_offered,
    input logic [TableWordWidth-1:0] word,
    input logic                      table_req_valid,
    input logic                      table_req_write,
    input logic [TableWordWidth-1:0] table_req_word,
    input logic                      table_req_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // Branches of a routed spike
  logic [NumPorts:1] fanout;

  always_comb begin
    for (int k = 1; k <= NumPorts; k++) begin
      fanout[k] = res_valid && !res_free && ($countones(res_branch) == k);
    end
  end

  // A spike offered for lookup while a write to its table word holds the macro
  logic write_busy;
  logic write_meets_lookup;

  assign write_busy = (table_req_valid && table_req_write) || !table_req_ready;
  assign write_meets_lookup = spike_offered && write_busy && (word == table_req_word);

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));

  `FA_COVER(c_fanout_1, fanout[1])
  `FA_COVER(c_fanout_2, fanout[2])
  `FA_COVER(c_fanout_3, fanout[3])
  `FA_COVER(c_fanout_4, fanout[4])
  `FA_COVER(c_fanout_5, fanout[5])
  `FA_COVER(c_table_write_meets_lookup, write_meets_lookup)
  `FA_COVER(c_mgmt_turn_drop, res_valid && res_free && mgmt_turn_drop)

  `undef FA_COVER

endmodule

bind fa_route_unit fa_route_unit_cov u_route_unit_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .res_valid      (route.res_valid),
    .res_free       (route.res_free),
    .res_branch     (route.res_branch),
    .mgmt_turn_drop (mgmt_turn_q),
    .spike_offered  (route.rq_valid && is_spike),
    .word           (spike.tree[fa_pkg::TreeWidth-1:fa_pkg::TreeWidth-fa_pkg::TableWordWidth]),
    .table_req_valid(table_port.req_valid),
    .table_req_write(table_port.req_write),
    .table_req_word (table_port.req_word),
    .table_req_ready(table_port.req_ready)
);
