// Assertions for fa_route_unit

module fa_route_unit_chk
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned NumSlots = NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    localparam int unsigned SlotIdxWidth = $clog2(SlotsPerVc)
    // verilator lint_on VARHIDDEN
) (
    input logic                      clk,
    input logic                      rst_n,
    input cfg_t                      cfg,
    input logic                      rq_valid,
    input logic     [ SlotWidth-1:0] rq_slot,
    input logic     [           2:0] rq_type,
    input logic     [CoordWidth-1:0] rq_dest_x,
    input logic     [CoordWidth-1:0] rq_dest_y,
    input logic                      rq_take,
    input logic                      res_valid,
    input logic     [ SlotWidth-1:0] res_slot,
    input logic                      res_free,
    input logic     [  NumPorts-1:0] res_branch,
    input logic     [  NumTorus-1:0] res_vc1,
    input logic                      tok_valid,
    input err_inc_t                  err
);

  localparam logic [PortWidth-1:0] InPort = PortWidth'(PortId);
  localparam bit FromTorus = (PortId != PortLocal);

  // Flit and configuration of the take cycle
  logic       [   VcWidth-1:0] pool_q;
  logic       [           2:0] ftype_q;
  logic       [CoordWidth-1:0] dest_x_q;
  logic       [CoordWidth-1:0] dest_y_q;
  cfg_t                        cfg_q;
  logic       [   VcWidth-1:0] pool;
  flit_type_e                  ftype;
  logic                        dead;
  logic                        spike;
  logic                        token;
  logic                        in_vc1;
  logic                        mgmt;

  always_ff @(posedge clk) begin
    if (rq_take) begin
      pool_q <= rq_slot[SlotWidth-1:SlotIdxWidth];
      ftype_q <= rq_type;
      dest_x_q <= rq_dest_x;
      dest_y_q <= rq_dest_y;
      cfg_q <= cfg;
    end
  end

  assign pool   = pool_q;
  assign ftype  = flit_type_e'(ftype_q);
  assign dead   = FromTorus && pool == VcWidth'(Vc0) && is_dateline(cfg_q, InPort);
  assign spike  = !dead && pool < VcWidth'(Vc2) && ftype == FlitSpike;
  assign token  = !dead && pool < VcWidth'(Vc2) && ftype == FlitToken;
  assign in_vc1 = FromTorus && pool == VcWidth'(Vc1);
  assign mgmt   = pool >= VcWidth'(Vc2) && ftype >= FlitWrite;

  // Handshake and timing
  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_take |-> rq_valid);
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) rq_valid |-> rq_slot < SlotWidth'(NumSlots));
  a_result_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) rq_take |=> res_valid && res_slot == $past(
      rq_slot
  ));
  a_no_result_without_take :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_take |=> !res_valid);

  // Result shape
  a_free_xor_branch :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> res_free == (res_branch == '0));
  a_free_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && res_free |-> tok_valid || err[ErrNoBranch] != '0 || err[ErrBadType] != '0 ||
      err[ErrDeadChannel] != '0 || err[ErrUndeliverable] != '0 || err[ErrTurn] != '0);
  a_vc2_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && pool >= VcWidth'(Vc2) |-> $onehot0(
      res_branch
  ));
  a_no_disabled_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> (res_branch[NumTorus-1:0] & ~cfg_q.port_en) == '0);
  a_dead_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && dead |-> res_free && err[ErrDeadChannel] == ErrIncWidth'(1));
  a_token_absorbed :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && token |-> tok_valid && res_free);
  a_token_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) tok_valid |-> res_valid && token);
  a_quiet_without_result :
  assert property (@(posedge clk) disable iff (!rst_n) !res_valid |-> err == '0);
  a_no_branch_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && spike |-> res_free == (err[ErrNoBranch] == ErrIncWidth'(1)));

  // Spike branch rules per output
  logic [NumPorts-1:0] legal;
  logic [NumPorts-1:0] turn;
  logic [NumPorts-1:0] blocked;
  logic [NumTorus-1:0] rule_vc1;
  logic [NumTorus-1:0] dateline;

  always_comb begin
    branch_t rule;
    rule_vc1 = '0;
    dateline = '0;
    for (int unsigned out = 0; out < NumPorts; out++) begin
      rule = spike_branch(InPort, in_vc1, PortWidth'(out), is_dateline(cfg_q, PortWidth'(out)));
      legal[out] = rule.legal;
      turn[out] = rule.turn_fault;
      blocked[out] = rule.legal && out < NumTorus && !cfg_q.port_en[out%NumTorus];
      if (out < NumTorus) begin
        rule_vc1[out] = rule.vc1;
        dateline[out] = is_dateline(cfg_q, PortWidth'(out));
      end
    end
  end

  a_legal_branch :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && spike |-> (res_branch & ~legal) == '0);
  a_branch_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && spike |-> ((res_vc1 ^ rule_vc1) & res_branch[NumTorus-1:0]) == '0);
  a_dateline_vc1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && spike |-> (dateline & res_branch[NumTorus-1:0] & ~res_vc1) == '0);
  a_turn_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && spike |-> err[ErrTurn] <= ErrIncWidth'($countones(
      turn
  )));
  a_disabled_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && spike |-> err[ErrDisabledBranch] <= ErrIncWidth'($countones(
      blocked
  )));
  a_removed_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && spike |-> ErrIncWidth'($countones(
      res_branch
  )) + err[ErrTurn] + err[ErrDisabledBranch] <= ErrIncWidth'(NumPorts));

  // Management hops. The allowed set is written out here rather than taken
  // from the package function that the route unit uses.
  logic        [NumPorts-1:0] vc2_allowed;
  mgmt_route_t                hop;
  logic                       hop_turn;
  logic                       hop_open;

  always_comb begin
    vc2_allowed = '1;
    if (FromTorus) begin
      vc2_allowed[PortId] = 1'b0;
      if (PortId == PortNorth || PortId == PortSouth) begin
        vc2_allowed[PortEast] = 1'b0;
        vc2_allowed[PortWest] = 1'b0;
      end
    end
  end

  assign hop = mgmt_route(cfg_q, dest_x_q, dest_y_q);
  assign hop_turn = hop.in_torus && !vc2_allowed[hop.port];
  assign hop_open = hop.port == PortWidth'(PortLocal) || cfg_q.port_en[hop.port[1:0]];

  a_mgmt_turn_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && mgmt && hop_turn |-> res_free && err[ErrTurn] == ErrIncWidth'(1));
  a_mgmt_hop_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && mgmt && hop.in_torus && !hop_turn && hop_open |->
      !res_free && res_branch == NumPorts'(1) << hop.port && err == '0);
  a_mgmt_undeliverable :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && mgmt && !hop_turn && !(hop.in_torus && hop_open) |->
      res_free && err[ErrUndeliverable] == ErrIncWidth'(1));
  a_mgmt_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && mgmt && res_free |-> err[ErrTurn] + err[ErrUndeliverable] == ErrIncWidth'(1));
  a_vc2_no_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid && pool >= VcWidth'(Vc2) |-> (res_branch & ~vc2_allowed) == '0);

endmodule

bind fa_route_unit fa_route_unit_chk #(
    .PortId    (PortId),
    .SlotsPerVc(SlotsPerVc)
) u_route_unit_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .cfg       (cfg),
    .rq_valid  (route.rq_valid),
    .rq_slot   (route.rq_slot),
    .rq_type   (route.rq_flit[fa_pkg::FlitWidth-1-:3]),
    .rq_dest_x (mgmt.dest_x),
    .rq_dest_y (mgmt.dest_y),
    .rq_take   (route.rq_take),
    .res_valid (route.res_valid),
    .res_slot  (route.res_slot),
    .res_free  (route.res_free),
    .res_branch(route.res_branch),
    .res_vc1   (route.res_vc1),
    .tok_valid (flush_src.tok_valid),
    .err       (err)
);
