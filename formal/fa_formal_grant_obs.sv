// Progress properties of one grant core, with the invariants that make them inductive

module fa_formal_grant_obs
  import fa_pkg::*;
#(
    parameter int unsigned NumGroups = NumVcs,
    parameter logic [NumRequesters-1:0] Asking = '1,
    parameter logic [NumGroups-1:0] SharedRoom = '1,
    parameter int unsigned Bound = 20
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
    input logic [NumRequesters-1:0]                    owed_q     [NumGroups],
    input logic [NumRequesters-1:0]                    armed_q    [NumGroups],
    input logic [NumRequesters-1:0][NumRequesters-1:0] above      [NumGroups],
    input logic [    NumGroups-1:0][    NumGroups-1:0] group_above
);

  localparam int unsigned CountWidth = $clog2(Bound + 1);

  // Requesters kept out by an armed owed requester with room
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

  // Misses of a held slot, counted as by the core's checker
  logic [NumGroups-1:0][NumRequesters-1:0] taken_q;
  logic [NumGroups-1:0][NumRequesters-1:0] miss;
  logic [NumGroups-1:0][NumRequesters-1:0] served;
  logic [NumGroups-1:0][NumRequesters-1:0][CountWidth-1:0] misses_q;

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
        end else if (miss[g][r] && 32'(misses_q[g][r]) < Bound) begin
          misses_q[g][r] <= misses_q[g][r] + 1'b1;
        end
      end
    end
  end

  // Invariants: every order is total among the requesters that can ask, only
  // an owed requester is armed, and
  // only a requester that can ask is owed. In a group with shared room the
  // count of misses plus what the arbiters can still spend stays below the
  // bound, with A the askers above the requester and B the groups above its
  // group (see the progress bound of the architecture).
  logic                                    order_ok;
  logic [NumGroups-1:0][NumRequesters-1:0] potential_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int g = 0; g < NumGroups; g++) begin
      for (int i = 0; i < NumRequesters; i++) begin
        for (int j = 0; j < NumRequesters; j++) begin
          for (int k = 0; k < NumRequesters; k++) begin
            if (Asking[i] && Asking[j] && Asking[k] && i != k && above[g][i][j] &&
                above[g][j][k] && !above[g][i][k]) begin
              order_ok = 1'b0;
            end
          end
        end
      end
      for (int h = 0; h < NumGroups; h++) begin
        for (int k = 0; k < NumGroups; k++) begin
          if (g != k && group_above[g][h] && group_above[h][k] && !group_above[g][k]) begin
            order_ok = 1'b0;
          end
        end
      end
    end

    for (int g = 0; g < NumGroups; g++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        int unsigned askers_above;
        int unsigned groups_above;
        int unsigned spend;
        askers_above = 0;
        groups_above = 0;
        for (int o = 0; o < NumRequesters; o++) begin
          if (Asking[o] && o != r && above[g][o][r]) askers_above++;
        end
        for (int h = 0; h < NumGroups; h++) begin
          if (h != g && group_above[h][g]) groups_above++;
        end
        if (armed_q[g][r]) begin
          spend = groups_above + 32'(taken_q[g][r]);
        end else if (owed_q[g][r]) begin
          spend = NumGroups + 1;
        end else begin
          spend = NumGroups + 2;
        end
        potential_ok[g][r] = !SharedRoom[g] || !Asking[r] ||
            32'(misses_q[g][r]) + (NumGroups + 1) * askers_above + spend < Bound;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int g = 0; g < NumGroups; g++) begin
        assert property ((granted & {NumRequesters{group_grant[g]}} & kept_out[g]) == '0);
        assert property ((armed_q[g] & ~owed_q[g]) == '0);
        assert property ((owed_q[g] & ~Asking) == '0);
        if (SharedRoom[g]) begin
          for (int r = 0; r < NumRequesters; r++) begin
            assert property (32'(misses_q[g][r]) < Bound);
          end
        end
      end
      assert property (order_ok);
      assert property (potential_ok == '1);
    end
  end

endmodule
