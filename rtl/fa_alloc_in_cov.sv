// Cover points of the allocator's input stage: both banks, fresh slots, misses
// and partly granted multicast nominations

module fa_alloc_in_cov
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter  int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned NumSlots   = NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth  = $clog2(NumSlots)
    // verilator lint_on VARHIDDEN
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NumSlots-1:0][ NumPorts-1:0] pend,
    input logic [NumBanks-1:0]                rd_valid,
    input logic [NumBanks-1:0][SlotWidth-1:0] rd_slot,
    input logic [NumBanks-1:0]                nom_valid,
    input logic [NumBanks-1:0][ NumPorts-1:0] branch,
    input logic [NumBanks-1:0][ NumPorts-1:0] depart,
    input logic [NumBanks-1:0][ NumPorts-1:0] out_mask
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

  // Pointer position of a mask, where an empty mask means output 0
  function automatic logic [NumPorts-1:0] position(input logic [NumPorts-1:0] mask);
    logic [NumPorts-1:0] lower;
    lower = mask << 1;
    for (int shift = 1; shift < NumPorts; shift = shift * 2) begin
      lower = lower | (lower << shift);
    end
    return (mask == '0) ? NumPorts'(1) : (mask & ~lower);
  endfunction

  // A miss, and the output pointer parked on another output at the edge
  logic [NumBanks-1:0] miss;
  logic [NumBanks-1:0] miss_q;
  logic [NumBanks-1:0] parked;
  logic [NumBanks-1:0] partial;
  logic [NumBanks-1:0][NumPorts-1:0] out_mask_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_q     <= '0;
      out_mask_q <= '0;
    end else begin
      miss_q     <= miss;
      out_mask_q <= out_mask;
    end
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    assign read_fresh[b] = rd_valid[b] && fresh[rd_slot[b]];
    assign miss[b] = nom_valid[b] && (depart[b] == '0);
    assign parked[b] = miss_q[b] && (position(out_mask[b]) != position(out_mask_q[b]));
    assign partial[b] = nom_valid[b] && !$onehot(
        branch[b]
    ) && (depart[b] != '0) && (depart[b] != branch[b]);
  end

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));

  `FA_COVER(c_both_banks, nom_valid == '1)
  `FA_COVER(c_nominate_routed, read_fresh != '0)
  `FA_COVER(c_miss_park, parked != '0)
  `FA_COVER(c_multicast_partial, partial != '0)

  `undef FA_COVER

endmodule

bind fa_alloc_in fa_alloc_in_cov #(
    .SlotsPerVc(SlotsPerVc)
) u_alloc_in_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .pend     (pend),
    .rd_valid (slot.rd_valid),
    .rd_slot  (slot.rd_slot),
    .nom_valid(nom.valid),
    .branch   (nom.branch),
    .depart   (depart),
    .out_mask (out_mask_q)
);
