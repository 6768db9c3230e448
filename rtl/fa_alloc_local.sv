// Output stage of the allocator for the local output. Spikes of both pools
// form one group, because they share the ejection queue, and management flits
// form the other. A spike needs an ejection queue entry, a request needs a
// responder queue entry and a response needs none. The grant core picks the
// flit and we push it into the ejection queue or the management unit.

module fa_alloc_local
  import fa_pkg::*;
#(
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
          fa_ej_if.alloc    ej,
          fa_mq_if.alloc    mq,
          fa_tok_if.alloc   tok
);

  // verilator lint_off VARHIDDEN
  localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc);
  // verilator lint_on VARHIDDEN

  // Groups
  localparam int unsigned NumGroups = 2;
  localparam int unsigned GroupSpike = 0;
  localparam int unsigned GroupMgmt = 1;

  typedef logic [NumRequesters-1:0] req_vec_t;

  // Requesters, input * NumBanks + bank
  logic     [    NumGroups-1:0][NumRequesters-1:0] named;
  logic     [    NumGroups-1:0][NumRequesters-1:0] room;
  req_vec_t                                        held;
  req_vec_t                                        resp;
  logic     [NumRequesters-1:0][      VcWidth-1:0] pool;
  req_vec_t                                        live;
  logic     [NumRequesters-1:0][    SlotWidth-1:0] slot;
  logic     [NumRequesters-1:0][    FlitWidth-1:0] flit;
  logic                                            tok_free;

  assign tok_free = !tok.valid[PortLocal];

  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    logic input_on;

    // A disable stops the grant at once, also of a nomination made before it
    if (i == PortLocal) begin : g_local_on
      assign input_on = 1'b1;
    end else begin : g_torus_on
      assign input_on = cfg.port_en[i];
    end

    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      localparam int unsigned R = i * NumBanks + b;

      logic to_local;
      logic mgmt;

      assign pool[R]              = nom[i].pool[b];
      assign resp[R]              = nom[i].resp[b];

      assign to_local             = nom[i].valid[b] && nom[i].branch[b][PortLocal];
      assign mgmt                 = pool[R] == VcWidth'(Vc2);

      assign named[GroupSpike][R] = to_local && !mgmt;
      assign named[GroupMgmt][R]  = to_local && mgmt;

      // A response needs no room, because the management unit takes it on arrival
      assign room[GroupSpike][R]  = input_on && ej.room;
      assign room[GroupMgmt][R]   = input_on && (resp[R] || mq.room);

      assign held[R]              = nom[i].held[b][PortLocal];
      assign live[R]              = input_on;
      assign slot[R]              = nom[i].slot[b];
      assign flit[R]              = nom[i].flit[b];
    end
  end

  // Grant core
  logic [NumGroups-1:0] group_grant;
  logic [ NumPorts-1:0] input_grant;
  logic                 any_grant;
  logic [FlitWidth-1:0] push_flit;
  // verilator lint_off UNUSEDSIGNAL
  // The management group has no keep
  logic [NumGroups-1:0][NumRequesters-1:0] keep;
  // verilator lint_on UNUSEDSIGNAL

  fa_alloc_grant #(
      .NumGroups (NumGroups),
      .NumAsking (NumRequesters),
      .SharedRoom(NumGroups'(2'b01)),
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
      .group_grant(group_grant),
      .input_grant(input_grant),
      .any_grant  (any_grant),
      .grant_flit (push_flit),
      .keep       (keep)
  );

  // Outputs
  assign grant.grant   = input_grant;
  assign grant.mark    = 1'b0;
  assign ej.push_valid = any_grant && !group_grant[GroupMgmt];
  assign ej.push_flit  = push_flit;
  assign mq.push_valid = group_grant[GroupMgmt];
  assign mq.push_flit  = push_flit;

  // Both spike pools share the spike group, which the input stages see as VC0
  for (genvar i = 0; i < NumPorts; i++) begin : g_keep
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign grant.keep[i][b][Vc0] = keep[GroupSpike][i*NumBanks+b];
      assign grant.keep[i][b][Vc1] = 1'b0;
    end
  end

endmodule
