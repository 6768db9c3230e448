// Cover points of the allocator: every input to every output on every legal VC

module fa_mc_alloc_cov
  import fa_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [ NumPorts-1:0] sel_valid,
    input logic [SlotWidth-1:0] sel_slot [NumPorts],
    input logic [ NumPorts-1:0] depart   [NumPorts],
    // verilator lint_off UNUSEDSIGNAL
    // The local output has no link VC
    input logic [  VcWidth-1:0] xbar_vc  [NumPorts],
    // verilator lint_on UNUSEDSIGNAL
    input logic [   NumVcs-1:0] has_branch[NumPorts][NumPorts],
    input logic [ NumPorts-1:0] vc2_resp,
    input logic                 mq_room
);

  default clocking cb @(posedge clk);
  endclocking

  // Departures per input, output and VC. On the local output the VC is the pool
  // that the slot sits in, because the ejection queue and the management unit
  // take every VC.
  logic [NumPorts-1:0][NumPorts-1:0][NumVcs-1:0] path;

  for (genvar i = 0; i < NumPorts; i++) begin : g_path
    logic [VcWidth-1:0] pool;

    assign pool = sel_slot[i][SlotWidth-1:SlotIdxWidth];

    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        if (o < NumTorus) begin : g_torus
          assign path[i][o][v] = sel_valid[i] && depart[i][o] && (xbar_vc[o] == VcWidth'(v));
        end else begin : g_local
          assign path[i][o][v] = sel_valid[i] && depart[i][o] && (pool == VcWidth'(v));
        end
      end
    end
  end

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));

  `FA_COVER(c_path_east_west_vc0, path[PortEast][PortWest][Vc0])
  `FA_COVER(c_path_east_west_vc1, path[PortEast][PortWest][Vc1])
  `FA_COVER(c_path_east_west_vc2, path[PortEast][PortWest][Vc2])
  `FA_COVER(c_path_east_north_vc0, path[PortEast][PortNorth][Vc0])
  `FA_COVER(c_path_east_north_vc1, path[PortEast][PortNorth][Vc1])
  `FA_COVER(c_path_east_north_vc2, path[PortEast][PortNorth][Vc2])
  `FA_COVER(c_path_east_south_vc0, path[PortEast][PortSouth][Vc0])
  `FA_COVER(c_path_east_south_vc1, path[PortEast][PortSouth][Vc1])
  `FA_COVER(c_path_east_south_vc2, path[PortEast][PortSouth][Vc2])
  `FA_COVER(c_path_east_local_vc0, path[PortEast][PortLocal][Vc0])
  `FA_COVER(c_path_east_local_vc1, path[PortEast][PortLocal][Vc1])
  `FA_COVER(c_path_east_local_vc2, path[PortEast][PortLocal][Vc2])
  `FA_COVER(c_path_west_east_vc0, path[PortWest][PortEast][Vc0])
  `FA_COVER(c_path_west_east_vc1, path[PortWest][PortEast][Vc1])
  `FA_COVER(c_path_west_east_vc2, path[PortWest][PortEast][Vc2])
  `FA_COVER(c_path_west_north_vc0, path[PortWest][PortNorth][Vc0])
  `FA_COVER(c_path_west_north_vc1, path[PortWest][PortNorth][Vc1])
  `FA_COVER(c_path_west_north_vc2, path[PortWest][PortNorth][Vc2])
  `FA_COVER(c_path_west_south_vc0, path[PortWest][PortSouth][Vc0])
  `FA_COVER(c_path_west_south_vc1, path[PortWest][PortSouth][Vc1])
  `FA_COVER(c_path_west_south_vc2, path[PortWest][PortSouth][Vc2])
  `FA_COVER(c_path_west_local_vc0, path[PortWest][PortLocal][Vc0])
  `FA_COVER(c_path_west_local_vc1, path[PortWest][PortLocal][Vc1])
  `FA_COVER(c_path_west_local_vc2, path[PortWest][PortLocal][Vc2])
  `FA_COVER(c_path_north_south_vc0, path[PortNorth][PortSouth][Vc0])
  `FA_COVER(c_path_north_south_vc1, path[PortNorth][PortSouth][Vc1])
  `FA_COVER(c_path_north_south_vc2, path[PortNorth][PortSouth][Vc2])
  `FA_COVER(c_path_north_local_vc0, path[PortNorth][PortLocal][Vc0])
  `FA_COVER(c_path_north_local_vc1, path[PortNorth][PortLocal][Vc1])
  `FA_COVER(c_path_north_local_vc2, path[PortNorth][PortLocal][Vc2])
  `FA_COVER(c_path_south_north_vc0, path[PortSouth][PortNorth][Vc0])
  `FA_COVER(c_path_south_north_vc1, path[PortSouth][PortNorth][Vc1])
  `FA_COVER(c_path_south_north_vc2, path[PortSouth][PortNorth][Vc2])
  `FA_COVER(c_path_south_local_vc0, path[PortSouth][PortLocal][Vc0])
  `FA_COVER(c_path_south_local_vc1, path[PortSouth][PortLocal][Vc1])
  `FA_COVER(c_path_south_local_vc2, path[PortSouth][PortLocal][Vc2])
  `FA_COVER(c_path_local_east_vc0, path[PortLocal][PortEast][Vc0])
  `FA_COVER(c_path_local_east_vc1, path[PortLocal][PortEast][Vc1])
  `FA_COVER(c_path_local_east_vc2, path[PortLocal][PortEast][Vc2])
  `FA_COVER(c_path_local_west_vc0, path[PortLocal][PortWest][Vc0])
  `FA_COVER(c_path_local_west_vc1, path[PortLocal][PortWest][Vc1])
  `FA_COVER(c_path_local_west_vc2, path[PortLocal][PortWest][Vc2])
  `FA_COVER(c_path_local_north_vc0, path[PortLocal][PortNorth][Vc0])
  `FA_COVER(c_path_local_north_vc1, path[PortLocal][PortNorth][Vc1])
  `FA_COVER(c_path_local_north_vc2, path[PortLocal][PortNorth][Vc2])
  `FA_COVER(c_path_local_south_vc0, path[PortLocal][PortSouth][Vc0])
  `FA_COVER(c_path_local_south_vc1, path[PortLocal][PortSouth][Vc1])
  `FA_COVER(c_path_local_south_vc2, path[PortLocal][PortSouth][Vc2])
  `FA_COVER(c_path_local_local_vc0, path[PortLocal][PortLocal][Vc0])
  `FA_COVER(c_path_local_local_vc2, path[PortLocal][PortLocal][Vc2])

  // VC2 contention: heads of two inputs for one output in one cycle, a head
  // waiting to enter a ring while a straight head leaves on its output, and a
  // response taken while the responder queue is full
  logic [NumTorus-1:0] vc2_pair;
  logic [NumTorus-1:0] vc2_wait_straight;
  logic                vc2_resp_full;

  for (genvar o = 0; o < NumTorus; o++) begin : g_vc2
    localparam int unsigned Straight = int'(opposite_port(PortWidth'(o)));

    logic [NumPorts-1:0] heads;
    logic [NumPorts-1:0] entering;

    for (genvar i = 0; i < NumPorts; i++) begin : g_in
      assign heads[i] = has_branch[i][o][Vc2];
      if (mgmt_continues(PortWidth'(i), PortWidth'(o))) begin : g_straight
        assign entering[i] = 1'b0;
      end else begin : g_enter
        assign entering[i] = has_branch[i][o][Vc2];
      end
    end

    assign vc2_pair[o] = !$onehot0(heads);
    assign vc2_wait_straight[o] = (entering != '0) && path[Straight][o][Vc2];
  end

  always_comb begin
    vc2_resp_full = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      vc2_resp_full |= path[i][PortLocal][Vc2] && vc2_resp[i] && !mq_room;
    end
  end

  `FA_COVER(c_vc2_two_heads, vc2_pair != '0)
  `FA_COVER(c_vc2_wait_while_straight, vc2_wait_straight != '0)
  `FA_COVER(c_vc2_response_queue_full, vc2_resp_full)

  `undef FA_COVER

endmodule

bind fa_mc_alloc fa_mc_alloc_cov u_mc_alloc_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .sel_valid (sel_valid),
    .sel_slot  (sel_slot),
    .depart    (depart),
    .xbar_vc   (xbar_vc),
    .has_branch(has_branch),
    .vc2_resp  (vc2_resp),
    .mq_room   (mq_room)
);
