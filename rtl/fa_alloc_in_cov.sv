// Cover points of the allocator's input stage: both banks, fresh slots, holds,
// clashes of the banks and partly granted multicast nominations

module fa_alloc_in_cov
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter  int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned NumSlots   = NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth  = $clog2(NumSlots),
    localparam int unsigned NumPairs   = NumPorts * NumVcs
    // verilator lint_on VARHIDDEN
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic [NumSlots-1:0][ NumPorts-1:0]             pend,
    input logic [NumBanks-1:0]                            rd_valid,
    input logic [NumBanks-1:0][SlotWidth-1:0]             rd_slot,
    input logic [NumBanks-1:0]                            nom_valid,
    input logic [NumBanks-1:0][ NumPorts-1:0]             branch,
    input logic [NumBanks-1:0][ NumPorts-1:0]             depart,
    input logic [NumBanks-1:0][ NumPorts-1:0]             held,
    input logic [NumBanks-1:0][ NumPorts-1:0][NumVcs-1:0] hold,
    input logic [NumBanks-1:0]                            chosen_valid,
    input logic [NumPairs-1:0]                            chosen_pair [NumBanks],
    input logic                                           clash
);

  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;

  default clocking cb @(posedge clk);
  endclocking

  // A spike slot whose branches appear in this cycle was routed in it
  logic [NumSlots-1:0][NumPorts-1:0] pend_q;
  logic [NumSlots-1:0]               fresh;
  logic [NumBanks-1:0]               read_fresh;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend;
    end
  end

  for (genvar s = 0; s < NumSlots; s++) begin : g_fresh
    assign fresh[s] = (s < Vc2Base) && (pend[s] != '0) && (pend_q[s] == '0);
  end

  // Holds started, held slots granted, and pairs nominated after every other
  // pair of the bank
  logic        [NumBanks-1:0][NumPorts-1:0][NumVcs-1:0] hold_q;
  logic        [NumBanks-1:0]                           hold_start;
  logic        [NumBanks-1:0]                           held_granted;
  logic        [NumBanks-1:0]                           pair_late;
  logic        [NumBanks-1:0]                           partial;
  int unsigned                                          pair_age_q   [NumBanks][NumPairs];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      hold_q <= hold;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NumBanks; b++) begin
      for (int p = 0; p < NumPairs; p++) begin
        if (!rst_n || (chosen_valid[b] && chosen_pair[b][p])) begin
          pair_age_q[b][p] <= 0;
        end else if (chosen_valid[b]) begin
          pair_age_q[b][p] <= pair_age_q[b][p] + 1;
        end
      end
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    always_comb begin
      pair_late[b] = 1'b0;
      for (int p = 0; p < NumPairs; p++) begin
        if (chosen_valid[b] && chosen_pair[b][p] && pair_age_q[b][p] >= NumPairs - 1) begin
          pair_late[b] = 1'b1;
        end
      end
    end

    assign read_fresh[b] = rd_valid[b] && fresh[rd_slot[b]];
    assign hold_start[b] = (hold[b] & ~hold_q[b]) != '0;
    assign held_granted[b] = nom_valid[b] && ((held[b] & depart[b]) != '0);
    assign partial[b] = nom_valid[b] && !$onehot(
        branch[b]
    ) && (depart[b] != '0) && (depart[b] != branch[b]);
  end

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));

  `FA_COVER(c_both_banks, nom_valid == '1)
  `FA_COVER(c_nominate_routed, read_fresh != '0)
  `FA_COVER(c_hold_start, hold_start != '0)
  `FA_COVER(c_held_granted, held_granted != '0)
  `FA_COVER(c_pair_late, pair_late != '0)
  `FA_COVER(c_bank_clash, clash && chosen_valid == '1)
  `FA_COVER(c_multicast_partial, partial != '0)

  `undef FA_COVER

endmodule

bind fa_alloc_in fa_alloc_in_cov #(
    .SlotsPerVc(SlotsPerVc)
) u_alloc_in_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .pend        (pend),
    .rd_valid    (slot.rd_valid),
    .rd_slot     (slot.rd_slot),
    .nom_valid   (nom.valid),
    .branch      (nom.branch),
    .depart      (depart),
    .held        (nom.held),
    .hold        (hold_q),
    .chosen_valid(chosen_valid),
    .chosen_pair (chosen_pair),
    .clash       (clash)
);
