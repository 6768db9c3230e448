// Cover points of the local output stage: every input on every pool, and a
// response granted while the management queue is full

module fa_alloc_local_cov
  import fa_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic [NumBanks-1:0]              named   [NumPorts],
    input logic [NumBanks-1:0][VcWidth-1:0] nom_pool[NumPorts],
    input logic [NumBanks-1:0]              nom_resp[NumPorts],
    input logic [NumPorts-1:0]              granted,
    input logic                             mq_room
);

  default clocking cb @(posedge clk);
  endclocking

  // Grants per input and pool. The local output takes every pool, so the
  // granted bank's pool stands for the VC.
  logic [NumPorts-1:0][NumVcs-1:0] path;
  logic                            resp_granted;

  always_comb begin
    resp_granted = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      path[i] = '0;
      for (int b = 0; b < NumBanks; b++) begin
        if (granted[i] && named[i][b]) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (nom_pool[i][b] == VcWidth'(v)) path[i][v] = 1'b1;
          end
          if (nom_pool[i][b] == VcWidth'(Vc2) && nom_resp[i][b]) resp_granted = 1'b1;
        end
      end
    end
  end

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));

  `FA_COVER(c_path_east_local_vc0, path[PortEast][Vc0])
  `FA_COVER(c_path_east_local_vc1, path[PortEast][Vc1])
  `FA_COVER(c_path_east_local_vc2, path[PortEast][Vc2])
  `FA_COVER(c_path_west_local_vc0, path[PortWest][Vc0])
  `FA_COVER(c_path_west_local_vc1, path[PortWest][Vc1])
  `FA_COVER(c_path_west_local_vc2, path[PortWest][Vc2])
  `FA_COVER(c_path_north_local_vc0, path[PortNorth][Vc0])
  `FA_COVER(c_path_north_local_vc1, path[PortNorth][Vc1])
  `FA_COVER(c_path_north_local_vc2, path[PortNorth][Vc2])
  `FA_COVER(c_path_south_local_vc0, path[PortSouth][Vc0])
  `FA_COVER(c_path_south_local_vc1, path[PortSouth][Vc1])
  `FA_COVER(c_path_south_local_vc2, path[PortSouth][Vc2])
  `FA_COVER(c_path_local_local_vc0, path[PortLocal][Vc0])
  `FA_COVER(c_path_local_local_vc2, path[PortLocal][Vc2])

  // VC2 contention
  `FA_COVER(c_vc2_response_queue_full, resp_granted && !mq_room)

  `undef FA_COVER

endmodule

bind fa_alloc_local fa_alloc_local_cov u_alloc_local_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .named   (named),
    .nom_pool(nom_pool),
    .nom_resp(nom_resp),
    .granted (grant.grant),
    .mq_room (mq_room)
);
