// Grant core checker, bound into every fa_alloc_grant

// verilator coverage_off

module fa_alloc_grant_chk
  import fa_pkg::*;
#(
    parameter int unsigned NumGroups = NumVcs,
    parameter int unsigned NumAsking = NumRequesters,
    parameter logic [NumGroups-1:0] SharedRoom = '1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [    NumGroups-1:0][NumRequesters-1:0] named,
    input logic [NumRequesters-1:0]                    held,
    input logic [NumRequesters-1:0]                    fresh,
    input logic [    NumGroups-1:0][NumRequesters-1:0] room,
    input logic [NumRequesters-1:0]                    live,
    input logic                                        tok_free,
    input logic [    NumGroups-1:0]                    group_grant,
    input logic [NumRequesters-1:0]                    granted,
    input logic [     NumPorts-1:0]                    input_grant,
    input logic                                        any_grant,
    input logic [NumRequesters-1:0]                    owed_q     [NumGroups],
    input logic [NumRequesters-1:0]                    armed_q    [NumGroups],
    input logic [NumRequesters-1:0][NumRequesters-1:0] above      [NumGroups],
    input logic [    NumGroups-1:0][NumRequesters-1:0] keep
);

  // The architecture's bound on the misses of a held slot
  localparam int unsigned Bound = (NumAsking + 1) * (NumGroups + 1);

  // Requesters that an armed owed requester with room keeps out
  logic [NumGroups-1:0][NumRequesters-1:0] kept_out;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        kept_out[g][r] = 1'b0;
        for (int o = 0; o < NumRequesters; o++) begin
          if (armed_q[g][o] && room[g][o] && above[g][o][r]) kept_out[g][r] = 1'b1;
        end
      end
    end
  end

  // Grant
  a_group_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(group_grant));

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted));

  a_grant_both :
  assert property (@(posedge clk) disable iff (!rst_n)
      (granted != '0) == (group_grant != '0) && any_grant == (granted != '0));

  a_token_first :
  assert property (@(posedge clk) disable iff (!rst_n) !tok_free |-> !any_grant);

  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    a_input_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        input_grant[i] == (granted[i*NumBanks+:NumBanks] != '0));
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    a_grant_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_grant[g] |-> (granted & ~(named[g] & fresh & room[g])) == '0);

    a_armed_owed :
    assert property (@(posedge clk) disable iff (!rst_n) (armed_q[g] & ~owed_q[g]) == '0);

    a_not_below_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        group_grant[g] |-> (granted & kept_out[g]) == '0);
  end

  // Sibling keeps. A keep whose sibling names no nomination in the group
  // means that the sibling keeps the group from the bank in the next cycle,
  // and the input stage then names no nomination of the bank there. A bank is
  // kept out by its sibling only after a cycle in which the sibling named the
  // group or the bank was granted there, outcomes the input stage cannot
  // foresee.
  // verilator lint_off UNUSEDSIGNAL
  // Only the groups with shared room are checked
  logic [NumGroups-1:0][NumRequesters-1:0] sibling_out;
  logic [NumGroups-1:0][NumRequesters-1:0] keep_due_q;
  logic [NumGroups-1:0][NumRequesters-1:0] foreseen_q;
  // verilator lint_on UNUSEDSIGNAL
  logic                                    started_q;

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        sibling_out[g][r] = armed_q[g][r^1] && room[g][r^1] && above[g][r^1][r];
      end
    end
  end

  always_ff @(posedge clk) begin
    started_q <= rst_n;
    for (int g = 0; g < NumGroups; g++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        keep_due_q[g][r] <= keep[g][r] && !named[g][r^1] && live[r];
        foreseen_q[g][r] <= !rst_n || named[g][r^1] || (group_grant[g] && granted[r]);
      end
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_keep
    if (SharedRoom[g]) begin : g_shared
      a_keep_sound :
      assert property (@(posedge clk) disable iff (!rst_n || !started_q)
          (keep_due_q[g] & room[g] & ~sibling_out[g]) == '0);

      a_keep_obeyed :
      assert property (@(posedge clk) disable iff (!rst_n || !started_q)
          (keep_due_q[g] & named[g]) == '0);

      a_sibling_foreseen :
      assert property (@(posedge clk) disable iff (!rst_n || !started_q)
          (named[g] & fresh & room[g] & sibling_out[g] & ~foreseen_q[g]) == '0);
    end else begin : g_unshared
      a_no_keep :
      assert property (@(posedge clk) disable iff (!rst_n) keep[g] == '0);
    end
  end

  // Misses of a held slot. A miss without room counts only when a send to
  // another requester took the room in the cycle before, and a miss while an
  // owed requester above keeps the group does not count, because neither is
  // part of the architecture's argument.
  logic [NumGroups-1:0][NumRequesters-1:0] taken_q;
  logic [NumGroups-1:0][NumRequesters-1:0] miss;
  logic [NumGroups-1:0][NumRequesters-1:0] served;
  logic [          7:0]                    misses_q[NumGroups][NumRequesters];

  always_comb begin
    for (int g = 0; g < NumGroups; g++) begin
      served[g] = granted & {NumRequesters{group_grant[g]}};
      miss[g] = named[g] & held & fresh & live & ~kept_out[g] & ~served[g] &
          {NumRequesters{tok_free}} & (room[g] | taken_q[g]);
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) begin
      if (!rst_n) begin
        taken_q[g] <= '0;
      end else begin
        taken_q[g] <= room[g] & {NumRequesters{group_grant[g]}} & ~granted;
      end

      for (int r = 0; r < NumRequesters; r++) begin
        if (!rst_n || served[g][r] || !live[r]) begin
          misses_q[g][r] <= '0;
        end else if (miss[g][r] && misses_q[g][r] != '1) begin
          misses_q[g][r] <= misses_q[g][r] + 1'b1;
        end
      end
    end
  end

  for (genvar g = 0; g < NumGroups; g++) begin : g_bound
    if (SharedRoom[g]) begin : g_shared
      for (genvar r = 0; r < NumRequesters; r++) begin : g_req
        a_miss_bound :
        assert property (@(posedge clk) disable iff (!rst_n) 32'(misses_q[g][r]) < Bound);
      end
    end
  end

endmodule

bind fa_alloc_grant fa_alloc_grant_chk #(
    .NumGroups (NumGroups),
    .NumAsking (NumAsking),
    .SharedRoom(SharedRoom)
) u_alloc_grant_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .named      (named),
    .held       (held),
    .fresh      (fresh),
    .room       (room),
    .live       (live),
    .tok_free   (tok_free),
    .group_grant(group_grant),
    .granted    (granted),
    .input_grant(input_grant),
    .any_grant  (any_grant),
    .owed_q     (owed_q),
    .armed_q    (armed_q),
    .above      (above),
    .keep       (keep)
);

// verilator coverage_on
