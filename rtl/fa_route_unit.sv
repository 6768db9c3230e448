// Route stage of one input. The flit offered by the input port is taken when
// the table copy can look it up, and its result goes back in the next cycle.
// Everything that does not need the table word (the rule result per output,
// the management route, drops and tokens) is worked out in the take cycle and
// registered, so the cycle after the take only masks the looked-up entry.

module fa_route_unit
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    parameter int unsigned TableDepth = 2048
    // verilator lint_on VARHIDDEN
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  cfg_t                 cfg,
           fa_route_if.route     route,
           fa_table_if.store     table_port,
           fa_flush_src_if.route flush_src,
    output err_inc_t             err
);

  // verilator lint_off VARHIDDEN
  localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc);
  localparam int unsigned SlotIdxWidth = $clog2(SlotsPerVc);
  // verilator lint_on VARHIDDEN
  localparam logic [PortWidth-1:0] InPort = PortWidth'(PortId);
  localparam logic [PortWidth-1:0] LocalPort = PortWidth'(PortLocal);
  localparam bit FromTorus = (PortId != PortLocal);

  function automatic logic [NumPorts-1:0] mgmt_allowed_hops();
    for (int unsigned out = 0; out < NumPorts; out++) begin
      mgmt_allowed_hops[out] = !mgmt_turn_fault(InPort, PortWidth'(out));
    end
  endfunction

  localparam logic [NumPorts-1:0] MgmtAllowed = mgmt_allowed_hops();

  function automatic logic port_enabled(input logic [NumTorus-1:0] port_en,
                                        input logic [PortWidth-1:0] port);
    if (port == LocalPort) begin
      return 1'b1;
    end
    return port_en[port[1:0]];
  endfunction

  // Only the type, parity, tree and destination fields are used here.
  // verilator lint_off UNUSEDSIGNAL
  spike_flit_t                 spike;
  mgmt_flit_t                  mgmt;
  // verilator lint_on UNUSEDSIGNAL
  logic        [  VcWidth-1:0] pool;

  logic                        dead;
  logic                        spike_pool;
  logic                        is_spike;
  logic                        is_token;
  logic                        is_mgmt;
  logic                        bad_type;
  logic                        in_vc1;

  logic        [ NumPorts-1:0] allow;
  logic        [ NumPorts-1:0] turn;
  logic        [ NumPorts-1:0] blocked;
  logic        [ NumTorus-1:0] out_vc1;

  mgmt_route_t                 hop;
  logic                        mgmt_turn;
  logic                        deliver;
  logic        [ NumPorts-1:0] mgmt_branch;

  logic                        lookup_valid;
  logic                        lookup_ready;
  logic        [MaskWidth-1:0] entry;

  logic                        take_q;
  logic        [SlotWidth-1:0] slot_q;
  logic                        lookup_q;
  logic        [ NumPorts-1:0] allow_q;
  logic        [ NumPorts-1:0] turn_q;
  logic        [ NumPorts-1:0] blocked_q;
  logic        [ NumTorus-1:0] vc1_q;
  logic        [ NumPorts-1:0] fixed_branch_q;
  logic                        fixed_free_q;
  logic                        token_q;
  logic                        token_vc1_q;
  logic                        parity_q;
  logic                        dead_q;
  logic                        bad_type_q;
  logic                        undeliverable_q;
  logic                        mgmt_turn_q;

  logic        [ NumPorts-1:0] spike_branch_mask;
  logic                        no_branch;

  // Offered flit
  assign spike = route.rq_flit;
  assign mgmt = route.rq_flit;
  assign pool = route.rq_slot[SlotWidth-1:SlotIdxWidth];

  // Classification
  assign dead = FromTorus && (pool == VcWidth'(Vc0)) && is_dateline(cfg, InPort);
  assign spike_pool = (pool == VcWidth'(Vc0)) || (pool == VcWidth'(Vc1));
  assign is_spike = spike_pool && !dead && (spike.ftype == FlitSpike);
  assign is_token = spike_pool && !dead && (spike.ftype == FlitToken);
  assign is_mgmt = !spike_pool && (mgmt.ftype >= FlitWrite);
  assign bad_type = !dead && !is_spike && !is_token && !is_mgmt;
  assign in_vc1 = FromTorus && (pool == VcWidth'(Vc1));

  // Spike rules per output, before the table entry is known
  always_comb begin
    branch_t rule;
    logic    enabled;
    out_vc1 = '0;
    for (int unsigned out = 0; out < NumPorts; out++) begin
      rule = spike_branch(InPort, in_vc1, PortWidth'(out), is_dateline(cfg, PortWidth'(out)));
      enabled = port_enabled(cfg.port_en, PortWidth'(out));
      allow[out] = rule.legal && enabled;
      turn[out] = rule.turn_fault;
      blocked[out] = rule.legal && !enabled;
      if (out < NumTorus) begin
        out_vc1[out] = rule.vc1 && enabled;
      end
    end
  end

  // Management next hop
  assign hop = mgmt_route(cfg, mgmt.dest_x, mgmt.dest_y);
  assign mgmt_turn = hop.in_torus && !MgmtAllowed[hop.port];
  assign deliver = hop.in_torus && MgmtAllowed[hop.port] && port_enabled(cfg.port_en, hop.port);
  assign mgmt_branch = deliver ? (NumPorts'(1) << hop.port) : '0;

  // Take and lookup
  assign route.rq_take = route.rq_valid && lookup_ready;
  assign lookup_valid = route.rq_take && is_spike;

  fa_route_table #(
      .RamDepth(TableDepth)
  ) u_route_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_tree (spike.tree),
      .lookup_ready(lookup_ready),
      .lookup_entry(entry),
      .table_port  (table_port)
  );

  // Take-cycle results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q          <= 1'b0;
      slot_q          <= '0;
      lookup_q        <= 1'b0;
      allow_q         <= '0;
      turn_q          <= '0;
      blocked_q       <= '0;
      vc1_q           <= '0;
      fixed_branch_q  <= '0;
      fixed_free_q    <= 1'b0;
      token_q         <= 1'b0;
      token_vc1_q     <= 1'b0;
      parity_q        <= 1'b0;
      dead_q          <= 1'b0;
      bad_type_q      <= 1'b0;
      undeliverable_q <= 1'b0;
      mgmt_turn_q     <= 1'b0;
    end else begin
      take_q          <= route.rq_take;
      slot_q          <= route.rq_slot;
      lookup_q        <= lookup_valid;
      allow_q         <= lookup_valid ? allow : '0;
      turn_q          <= lookup_valid ? turn : '0;
      blocked_q       <= lookup_valid ? blocked : '0;
      vc1_q           <= lookup_valid ? out_vc1 : '0;
      fixed_branch_q  <= (route.rq_take && is_mgmt) ? mgmt_branch : '0;
      fixed_free_q    <= route.rq_take && !is_spike && !(is_mgmt && deliver);
      token_q         <= route.rq_take && is_token;
      token_vc1_q     <= (pool == VcWidth'(Vc1));
      parity_q        <= spike.parity;
      dead_q          <= route.rq_take && dead;
      bad_type_q      <= route.rq_take && bad_type;
      undeliverable_q <= route.rq_take && is_mgmt && !deliver && !mgmt_turn;
      mgmt_turn_q     <= route.rq_take && is_mgmt && mgmt_turn;
    end
  end

  // Result
  assign spike_branch_mask = entry & allow_q;
  assign no_branch = lookup_q && (spike_branch_mask == '0);

  assign route.res_valid = take_q;
  assign route.res_slot = slot_q;
  assign route.res_branch = spike_branch_mask | fixed_branch_q;
  assign route.res_free = no_branch || fixed_free_q;
  assign route.res_vc1 = vc1_q;

  assign flush_src.tok_valid = token_q;
  assign flush_src.tok_vc1 = token_vc1_q;
  assign flush_src.tok_parity = parity_q;

  // Error counts
  always_comb begin
    err                    = '0;
    err[ErrTurn]           = ErrIncWidth'($countones({entry & turn_q, mgmt_turn_q}));
    err[ErrDisabledBranch] = ErrIncWidth'($countones(entry & blocked_q));
    err[ErrNoBranch]       = ErrIncWidth'(no_branch);
    err[ErrBadType]        = ErrIncWidth'(bad_type_q);
    err[ErrDeadChannel]    = ErrIncWidth'(dead_q);
    err[ErrUndeliverable]  = ErrIncWidth'(undeliverable_q);
  end

endmodule
