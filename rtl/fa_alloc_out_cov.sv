// Cover points of a torus output stage: every input on every legal VC, VC2
// contention, the reserved credit and the owed requesters

module fa_alloc_out_cov
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [       NumVcs-1:0][NumRequesters-1:0] named,
    input logic [NumRequesters-1:0]                    ask         [NumVcs],
    input logic [NumRequesters-1:0]                    blocked     [NumVcs],
    input logic [NumRequesters-1:0]                    req_granted,
    input logic [       NumVcs-1:0]                    vc_grant,
    input logic [     NumPorts-1:0]                    granted,
    input logic [     NumPorts-1:0]                    vc2_wait,
    input logic                                        grant_mark,
    input logic                                        send_valid,
    input logic [      VcWidth-1:0]                    send_vc,
    input logic                                        enter_wait,
    input logic [       NumVcs-1:0]                    cred_avail,
    input logic                                        cred_nonmark
);

  default clocking cb @(posedge clk);
  endclocking

  // Grants per input and VC
  logic [NumPorts-1:0][NumVcs-1:0] path;

  for (genvar i = 0; i < NumPorts; i++) begin : g_path
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign path[i][v] = send_valid && granted[i] && (send_vc == VcWidth'(v));
    end
  end

  // Inputs whose VC2 head has a branch to this output, before any room check,
  // and inputs with a VC2 nomination of this output
  logic [NumPorts-1:0] vc2_head;
  logic [NumPorts-1:0] vc2_nominee;

  always_comb begin
    for (int i = 0; i < NumPorts; i++) begin
      vc2_head[i] = (i != PortId) && vc2_wait[i];
      vc2_nominee[i] = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        if (i != PortId && named[Vc2][i*NumBanks+b]) vc2_nominee[i] = 1'b1;
      end
    end
  end

  // Owed requesters keeping a group, and requesters that lost to every other
  // requester that can ask here before their grant
  localparam logic [NumRequesters-1:0] Asking =
      ~(NumRequesters'({NumBanks{1'b1}}) << (PortId * NumBanks));

  logic kept;
  logic granted_last;

  fa_alloc_grant_cov #(
      .NumGroups(NumVcs),
      .Asking   (Asking)
  ) u_grant_cov (
      .clk        (clk),
      .rst_n      (rst_n),
      .ask        (ask),
      .blocked    (blocked),
      .granted    (req_granted),
      .group_grant(vc_grant),
      .kept       (kept),
      .last_won   (granted_last)
  );

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));

  if (PortId == PortEast) begin : g_east
    `FA_COVER(c_path_west_east_vc0, path[PortWest][Vc0])
    `FA_COVER(c_path_west_east_vc1, path[PortWest][Vc1])
    `FA_COVER(c_path_west_east_vc2, path[PortWest][Vc2])
    `FA_COVER(c_path_local_east_vc0, path[PortLocal][Vc0])
    `FA_COVER(c_path_local_east_vc1, path[PortLocal][Vc1])
    `FA_COVER(c_path_local_east_vc2, path[PortLocal][Vc2])
  end

  if (PortId == PortWest) begin : g_west
    `FA_COVER(c_path_east_west_vc0, path[PortEast][Vc0])
    `FA_COVER(c_path_east_west_vc1, path[PortEast][Vc1])
    `FA_COVER(c_path_east_west_vc2, path[PortEast][Vc2])
    `FA_COVER(c_path_local_west_vc0, path[PortLocal][Vc0])
    `FA_COVER(c_path_local_west_vc1, path[PortLocal][Vc1])
    `FA_COVER(c_path_local_west_vc2, path[PortLocal][Vc2])
  end

  if (PortId == PortNorth) begin : g_north
    `FA_COVER(c_path_east_north_vc0, path[PortEast][Vc0])
    `FA_COVER(c_path_east_north_vc1, path[PortEast][Vc1])
    `FA_COVER(c_path_east_north_vc2, path[PortEast][Vc2])
    `FA_COVER(c_path_west_north_vc0, path[PortWest][Vc0])
    `FA_COVER(c_path_west_north_vc1, path[PortWest][Vc1])
    `FA_COVER(c_path_west_north_vc2, path[PortWest][Vc2])
    `FA_COVER(c_path_south_north_vc0, path[PortSouth][Vc0])
    `FA_COVER(c_path_south_north_vc1, path[PortSouth][Vc1])
    `FA_COVER(c_path_south_north_vc2, path[PortSouth][Vc2])
    `FA_COVER(c_path_local_north_vc0, path[PortLocal][Vc0])
    `FA_COVER(c_path_local_north_vc1, path[PortLocal][Vc1])
    `FA_COVER(c_path_local_north_vc2, path[PortLocal][Vc2])
  end

  if (PortId == PortSouth) begin : g_south
    `FA_COVER(c_path_east_south_vc0, path[PortEast][Vc0])
    `FA_COVER(c_path_east_south_vc1, path[PortEast][Vc1])
    `FA_COVER(c_path_east_south_vc2, path[PortEast][Vc2])
    `FA_COVER(c_path_west_south_vc0, path[PortWest][Vc0])
    `FA_COVER(c_path_west_south_vc1, path[PortWest][Vc1])
    `FA_COVER(c_path_west_south_vc2, path[PortWest][Vc2])
    `FA_COVER(c_path_north_south_vc0, path[PortNorth][Vc0])
    `FA_COVER(c_path_north_south_vc1, path[PortNorth][Vc1])
    `FA_COVER(c_path_north_south_vc2, path[PortNorth][Vc2])
    `FA_COVER(c_path_local_south_vc0, path[PortLocal][Vc0])
    `FA_COVER(c_path_local_south_vc1, path[PortLocal][Vc1])
    `FA_COVER(c_path_local_south_vc2, path[PortLocal][Vc2])
  end

  // VC2 contention
  `FA_COVER(c_vc2_two_heads, $countones(vc2_head) >= 2)
  `FA_COVER(c_vc2_two_nominations, $countones(vc2_nominee) >= 2)
  `FA_COVER(c_vc2_wait_while_straight, enter_wait && grant_mark)

  // Owed requesters
  `FA_COVER(c_owed_keeps_group, kept)
  `FA_COVER(c_granted_after_losing_to_all, granted_last)

  // Only the reserved credit is left, so a straight VC2 nomination waits
  localparam int unsigned Straight = int'(opposite_port(PortWidth'(PortId)));

  `FA_COVER(c_vc2_straight_held_by_reserve,
            vc2_nominee[Straight] && !cred_avail[Vc2] && cred_nonmark)

  `undef FA_COVER

endmodule

bind fa_alloc_out fa_alloc_out_cov #(
    .PortId(PortId)
) u_alloc_out_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .named       (named),
    .ask         (u_grant.ask),
    .blocked     (u_grant.blocked),
    .req_granted (u_grant.granted),
    .vc_grant    (vc_grant),
    .granted     (grant.grant),
    .vc2_wait    (vc2_wait),
    .grant_mark  (grant.mark),
    .send_valid  (out.send_valid),
    .send_vc     (out.send_vc),
    .enter_wait  (out.enter_wait),
    .cred_avail  (out.cred_avail),
    .cred_nonmark(out.cred_nonmark)
);
