// Output stage of the allocator for one torus output. The groups are the
// three VCs, and a branch has room when its VC has a credit now, with the mark
// kept from VC2 flits entering the ring and a reserved VC2 credit open to them
// only. The grant core picks the flit and we pass it to the output port on its
// VC, with the entering send and the other entering flits that still wait.

module fa_alloc_out
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input logic             clk,
    input logic             rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the port enables matter to an output stage
    input cfg_t             cfg,
    // verilator lint_on UNUSEDSIGNAL
          fa_nom_if.alloc   nom  [NumPorts],
          fa_grant_if.alloc grant,
          fa_out_if.alloc   out,
          fa_tok_if.alloc   tok
);

  // verilator lint_off VARHIDDEN
  localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc);
  // verilator lint_on VARHIDDEN
  localparam int unsigned Straight = int'(opposite_port(PortWidth'(PortId)));

  typedef logic [NumRequesters-1:0] req_vec_t;

  // Requesters, input * NumBanks + bank
  logic     [       NumVcs-1:0][NumRequesters-1:0] named;
  logic     [       NumVcs-1:0][NumRequesters-1:0] room;
  req_vec_t                                        held;
  req_vec_t                                        live;
  logic     [NumRequesters-1:0][    SlotWidth-1:0] slot;
  logic     [NumRequesters-1:0][    FlitWidth-1:0] flit;
  logic     [     NumPorts-1:0]                    vc2_wait;
  logic                                            port_on;
  logic                                            tok_free;

  assign port_on  = cfg.port_en[PortId];
  assign tok_free = !tok.valid[PortId];

  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    logic              input_on;
    logic [NumVcs-1:0] vc_room;

    // A disable stops the grant at once, also of a nomination made before it
    if (i == PortLocal) begin : g_local_on
      assign input_on = 1'b1;
    end else begin : g_torus_on
      assign input_on = cfg.port_en[i];
    end

    if (i == PortId) begin : g_uturn
      assign vc_room = '0;
    end else if (mgmt_continues(PortWidth'(i), PortWidth'(PortId))) begin : g_straight
      assign vc_room = out.cred_avail;
    end else begin : g_enter
      assign vc_room = {out.cred_nonmark, out.cred_avail[Vc1:Vc0]};
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      localparam int unsigned R = i * NumBanks + b;

      assign held[R] = nom[i].held[b][PortId];
      assign live[R] = port_on && input_on;
      assign slot[R] = nom[i].slot[b];
      assign flit[R] = nom[i].flit[b];

      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign named[v][R] = nom[i].valid[b] && nom[i].branch[b][PortId] &&
            nom[i].vc[b][PortId] == VcWidth'(v);
        assign room[v][R] = live[R] && vc_room[v];
      end
    end

    assign vc2_wait[i] = nom[i].vc2_wait[PortId];
  end

  // Grant core
  logic [   NumVcs-1:0] vc_grant;
  logic [ NumPorts-1:0] input_grant;
  logic                 any_grant;
  logic [FlitWidth-1:0] send_flit;
  // verilator lint_off UNUSEDSIGNAL
  // VC2 has no keep
  logic [   NumVcs-1:0][NumRequesters-1:0] keep;
  // verilator lint_on UNUSEDSIGNAL

  fa_alloc_grant #(
      .NumGroups (NumVcs),
      .NumAsking (NumRequesters - NumBanks),
      .SharedRoom(NumVcs'(3'b011)),
      .SlotsPerVc(SlotsPerVc)
  ) u_grant (
      .clk        (clk),
      .rst_n      (rst_n),
      .named      (named),
      .held       (held),
      .slot       (slot),
      .flit       (flit),
      .room       (room),
      .live       (live),
      .tok_free   (tok_free),
      .group_grant(vc_grant),
      .input_grant(input_grant),
      .any_grant  (any_grant),
      .grant_flit (send_flit),
      .keep       (keep)
  );

  // VC2 grants, straight on or entering the ring
  logic vc2_granted;
  logic straight_granted;
  logic send_enter;
  logic enter_wait;
  logic enter_wait_other;

  assign vc2_granted      = vc_grant[Vc2];
  assign straight_granted = input_grant[Straight];
  assign send_enter       = vc2_granted && !straight_granted;

  // Entering VC2 heads, and those besides the one granted in this cycle
  always_comb begin
    enter_wait       = 1'b0;
    enter_wait_other = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      if (i != PortId && !mgmt_continues(PortWidth'(i), PortWidth'(PortId))) begin
        enter_wait       = enter_wait || vc2_wait[i];
        enter_wait_other = enter_wait_other || (vc2_wait[i] && !(send_enter && input_grant[i]));
      end
    end
  end

  // Outputs
  assign grant.grant          = input_grant;
  assign grant.mark           = vc2_granted && straight_granted && out.mark_last;
  assign out.send_valid       = any_grant;
  assign out.send_vc          = {vc_grant[Vc2], vc_grant[Vc1]};
  assign out.send_flit        = send_flit;
  assign out.enter_wait       = enter_wait;
  assign out.enter_wait_other = enter_wait_other;
  assign out.send_enter       = send_enter;

  // Sibling keeps of the spike VCs
  for (genvar i = 0; i < NumPorts; i++) begin : g_keep
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      for (genvar v = Vc0; v <= Vc1; v++) begin : g_vc
        assign grant.keep[i][b][v] = keep[v][i*NumBanks+b];
      end
    end
  end

endmodule
