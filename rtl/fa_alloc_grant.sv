// Grant core of an output stage, shared by the torus and local outputs. The
// requesters are the ten banks of the five inputs. We pick a group with one
// least-recently-used arbiter and a requester of that group with another, one
// per group, and select the granted flit from the ten-source column. A
// requester whose held slot missed for want of room or because its group lost
// becomes owed, and from the second cycle on it keeps the group from every
// requester below it while its branch has room.

module fa_alloc_grant
  import fa_pkg::*;
#(
    parameter int unsigned NumGroups = NumVcs,
    // For the checker's bound: the requesters that can ever ask here, and the
    // groups in which every requester has room in the same cycles
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned NumAsking = NumRequesters,
    // verilator lint_on UNUSEDPARAM
    parameter logic [NumGroups-1:0] SharedRoom = '1,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc)
    // verilator lint_on VARHIDDEN
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic [    NumGroups-1:0][NumRequesters-1:0] named,
    input  logic [NumRequesters-1:0]                    held,
    input  logic [NumRequesters-1:0][    SlotWidth-1:0] slot,
    input  logic [NumRequesters-1:0][    FlitWidth-1:0] flit,
    input  logic [    NumGroups-1:0][NumRequesters-1:0] room,
    input  logic [NumRequesters-1:0]                    live,
    input  logic                                        tok_free,
    output logic [    NumGroups-1:0]                    group_grant,
    output logic [     NumPorts-1:0]                    input_grant,
    output logic                                        any_grant,
    output logic [    FlitWidth-1:0]                    grant_flit,
    output logic [    NumGroups-1:0][NumRequesters-1:0] keep
);

  typedef logic [NumRequesters-1:0] req_vec_t;

  // Last grant
  req_vec_t                 granted;
  logic                     last_valid_q;
  req_vec_t                 last_req_q;
  logic     [SlotWidth-1:0] last_slot_q;
  req_vec_t                 fresh;

  for (genvar r = 0; r < NumRequesters; r++) begin : g_fresh
    assign fresh[r] = !(last_valid_q && last_req_q[r] && slot[r] == last_slot_q);
  end

  // Owed and armed flags per group and requester
  req_vec_t                                        owed_q        [NumGroups];
  req_vec_t                                        armed_q       [NumGroups];

  // Requests. An armed owed requester with room blocks every requester below
  // it in its group's order.
  req_vec_t                                        ask           [NumGroups];
  req_vec_t                                        blocked       [NumGroups];
  req_vec_t                                        request       [NumGroups];
  logic     [    NumGroups-1:0]                    group_request;
  logic     [NumRequesters-1:0][NumRequesters-1:0] above         [NumGroups];

  for (genvar g = 0; g < NumGroups; g++) begin : g_request
    for (genvar r = 0; r < NumRequesters; r++) begin : g_req
      req_vec_t blocker;

      for (genvar o = 0; o < NumRequesters; o++) begin : g_blocker
        assign blocker[o] = armed_q[g][o] && above[g][o][r];
      end

      assign ask[g][r]     = named[g][r] && fresh[r] && room[g][r];
      assign blocked[g][r] = (blocker & room[g]) != '0;
      assign request[g][r] = ask[g][r] && !blocked[g][r];
    end

    assign group_request[g] = (request[g] != '0);
  end

  // Group arbiter, then one requester arbiter per group. A ready token takes
  // the output after both, because the flush unit decides it late in the cycle.
  logic     [NumGroups-1:0]                group_pick;
  req_vec_t                                req_pick    [NumGroups];
  // verilator lint_off UNUSEDSIGNAL
  logic     [NumGroups-1:0][NumGroups-1:0] group_above;
  // verilator lint_on UNUSEDSIGNAL

  fa_lru_arb #(
      .N(NumGroups)
  ) u_group_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(group_request),
      .move   (tok_free),
      .grant  (group_pick),
      .above  (group_above)
  );

  assign group_grant = group_pick & {NumGroups{tok_free}};
  assign any_grant   = (group_request != '0) && tok_free;

  for (genvar g = 0; g < NumGroups; g++) begin : g_req_arb
    fa_lru_arb #(
        .N(NumRequesters)
    ) u_req_arb (
        .clk    (clk),
        .rst_n  (rst_n),
        .request(request[g]),
        .move   (group_grant[g]),
        .grant  (req_pick[g]),
        .above  (above[g])
    );
  end

  always_comb begin
    granted = '0;
    for (int g = 0; g < NumGroups; g++) begin
      granted = granted | (req_pick[g] & {NumRequesters{group_grant[g]}});
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_input_grant
    assign input_grant[i] = (granted[i*NumBanks+:NumBanks] != '0);
  end

  // Column: ten sources, one-hot select
  logic [SlotWidth-1:0] grant_slot;

  always_comb begin
    grant_flit = '0;
    grant_slot = '0;
    for (int r = 0; r < NumRequesters; r++) begin
      if (granted[r]) begin
        grant_flit = grant_flit | flit[r];
        grant_slot = grant_slot | slot[r];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_req_q   <= '0;
      last_slot_q  <= '0;
    end else begin
      last_valid_q <= any_grant;
      last_req_q   <= granted;
      last_slot_q  <= grant_slot;
    end
  end

  // Owed flags. A token cycle neither sets nor clears them.
  req_vec_t missed[NumGroups];
  req_vec_t won   [NumGroups];

  for (genvar g = 0; g < NumGroups; g++) begin : g_owed
    assign missed[g] = named[g] & held & fresh & live & {NumRequesters{tok_free}} &
        (~room[g] | (request[g] & {NumRequesters{!group_grant[g]}}));
    assign won[g] = granted & {NumRequesters{group_grant[g]}};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        owed_q[g]  <= '0;
        armed_q[g] <= '0;
      end else begin
        owed_q[g]  <= (owed_q[g] | missed[g]) & ~won[g] & live;
        armed_q[g] <= owed_q[g] & ~won[g] & live;
      end
    end
  end

  // Sibling keeps, registers only. In a group with shared room an owed bank
  // above its sibling is armed by the next cycle unless it is granted now, so
  // the input stage can leave the sibling's nomination out.
  for (genvar g = 0; g < NumGroups; g++) begin : g_keep
    for (genvar r = 0; r < NumRequesters; r++) begin : g_req
      localparam int unsigned Sibling = r ^ 1;

      assign keep[g][r] = SharedRoom[g] && owed_q[g][Sibling] && above[g][Sibling][r];
    end
  end

endmodule
