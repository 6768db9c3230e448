// Cover points of the local output stage: every input on every pool, a
// response granted while the management queue is full, and the owed requesters

module fa_alloc_local_cov
  import fa_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [              1:0][NumRequesters-1:0] named,
    input logic [NumRequesters-1:0][      VcWidth-1:0] nom_pool,
    input logic [NumRequesters-1:0]                    nom_resp,
    input logic [     NumPorts-1:0]                    granted,
    input logic                                        mq_room,
    input logic [NumRequesters-1:0]                    ask        [2],
    input logic [NumRequesters-1:0]                    blocked    [2],
    input logic [NumRequesters-1:0]                    req_granted,
    input logic [              1:0]                    group_grant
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
        if (granted[i] && (named[0][i*NumBanks+b] || named[1][i*NumBanks+b])) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (nom_pool[i*NumBanks+b] == VcWidth'(v)) path[i][v] = 1'b1;
          end
          if (nom_pool[i*NumBanks+b] == VcWidth'(Vc2) && nom_resp[i*NumBanks+b])
            resp_granted = 1'b1;
        end
      end
    end
  end

  // Owed requesters keeping a group, and requesters that lost to every other
  // requester before their grant
  logic kept;
  logic granted_last;

  fa_alloc_grant_cov #(
      .NumGroups(2)
  ) u_grant_cov (
      .clk        (clk),
      .rst_n      (rst_n),
      .ask        (ask),
      .blocked    (blocked),
      .granted    (req_granted),
      .group_grant(group_grant),
      .kept       (kept),
      .last_won   (granted_last)
  );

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

  // Owed requesters
  `FA_COVER(c_owed_keeps_group, kept)
  `FA_COVER(c_granted_after_losing_to_all, granted_last)

  `undef FA_COVER

endmodule

bind fa_alloc_local fa_alloc_local_cov u_alloc_local_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .named      (named),
    .nom_pool   (pool),
    .nom_resp   (resp),
    .granted    (grant.grant),
    .mq_room    (mq.room),
    .ask        (u_grant.ask),
    .blocked    (u_grant.blocked),
    .req_granted(u_grant.granted),
    .group_grant(group_grant)
);
