// Owed and arbiter events of a grant core, for the output stages' cover modules

module fa_alloc_grant_cov
  import fa_pkg::*;
#(
    parameter int unsigned NumGroups = NumVcs,
    parameter logic [NumRequesters-1:0] Asking = '1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [NumRequesters-1:0] ask        [NumGroups],
    input  logic [NumRequesters-1:0] blocked    [NumGroups],
    input  logic [NumRequesters-1:0] granted,
    input  logic [    NumGroups-1:0] group_grant,
    output logic                     kept,
    output logic                     last_won
);

  // Requesters each one lost to since its last grant, while it asked
  logic [NumRequesters-1:0] lost_q[NumGroups] [NumRequesters];
  logic [NumRequesters-1:0] served[NumGroups];

  always_comb begin
    kept     = 1'b0;
    last_won = 1'b0;
    for (int g = 0; g < NumGroups; g++) begin
      served[g] = granted & {NumRequesters{group_grant[g]}};
      if ((ask[g] & blocked[g]) != '0) kept = 1'b1;
      for (int r = 0; r < NumRequesters; r++) begin
        logic [NumRequesters-1:0] others;
        // The other bank of the same input never asks here in the same
        // cycle, because an input's nominations name disjoint outputs
        others = Asking & ~(NumRequesters'({NumBanks{1'b1}}) << (r / NumBanks * NumBanks));
        if (served[g][r] && Asking[r] && (others & ~lost_q[g][r]) == '0) last_won = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NumGroups; g++) begin
      for (int r = 0; r < NumRequesters; r++) begin
        if (!rst_n || served[g][r]) begin
          lost_q[g][r] <= '0;
        end else if (ask[g][r]) begin
          lost_q[g][r] <= lost_q[g][r] | served[g];
        end
      end
    end
  end

endmodule
