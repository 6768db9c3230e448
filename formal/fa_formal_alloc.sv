// Progress harness: the allocator of the reduced router with free slot state
//
// The routed slots, credits, tokens and room of the east, west and local ports
// are free inputs. Only two input-port rules hold them, and formal-loss proves
// both on the whole router: a pending branch stays pending until it leaves, and
// an input shows at most one VC2 slot. We follow one branch of one slot and
// count the cycles in which it is eligible without leaving.

module fa_formal_alloc
  import fa_pkg::*;
#(
    parameter int unsigned SlotsPerVc = 2,
    parameter int unsigned ProgressBound = 16,
    localparam int unsigned NumSlots = fa_pkg::NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots)
) (
    input logic clk,

    // Slot state and room of the east, west and local ports
    input logic [2:0][NumSlots-1:0][2:0] pend_in,
    input logic [2:0][NumSlots-1:0][1:0] vc1_in,
    input logic [2:0]                    vc2_resp_in,
    input logic [1:0][  NumVcs-1:0]      cred_avail_in,
    input logic [1:0]                    cred_nonmark_in,
    input logic                          ej_room,
    input logic                          mq_room,
    input logic [2:0]                    tok_valid_in,

    // Tracked branch, held after the first cycle
    input logic [          1:0] sym_in,
    input logic [SlotWidth-1:0] sym_slot,
    input logic [          1:0] sym_out
);

  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;
  localparam int unsigned NumIn = 3;

  function automatic int unsigned port_of(input int unsigned index);
    return (index < 2) ? index : PortLocal;
  endfunction

  // North and south do not exist, so their inputs are constant
  logic [NumPorts-1:0][NumSlots-1:0][NumPorts-1:0] pend;
  logic [NumPorts-1:0][NumSlots-1:0][NumTorus-1:0] vc1;
  logic [NumPorts-1:0]                             vc2_resp;
  logic [NumTorus-1:0][  NumVcs-1:0]               cred_avail;
  logic [NumTorus-1:0]                             cred_nonmark;
  logic [NumPorts-1:0]                             tok_valid;

  always_comb begin
    pend         = '0;
    vc1          = '0;
    vc2_resp     = '0;
    cred_avail   = '0;
    cred_nonmark = '0;
    tok_valid    = '0;
    for (int k = 0; k < 3; k++) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int m = 0; m < 3; m++) begin
          pend[port_of(k)][s][port_of(m)] = pend_in[k][s][m];
        end
        vc1[port_of(k)][s][1:0] = vc1_in[k][s];
      end
      vc2_resp[port_of(k)]  = vc2_resp_in[k];
      tok_valid[port_of(k)] = tok_valid_in[k];
    end
    cred_avail[1:0]   = cred_avail_in;
    cred_nonmark[1:0] = cred_nonmark_in;
  end

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Allocator under proof
  fa_slot_if #(.SlotsPerVc(SlotsPerVc)) slot[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_mq_if mq ();
  fa_tok_if tok ();
  fa_xbar_if xbar ();

  for (genvar p = 0; p < NumPorts; p++) begin : g_slot
    assign slot[p].pend     = pend[p];
    assign slot[p].vc1      = vc1[p];
    assign slot[p].vc2_resp = vc2_resp[p];
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    assign out[o].cred_avail   = cred_avail[o];
    assign out[o].cred_nonmark = cred_nonmark[o];
  end

  assign ej.room   = ej_room;
  assign mq.room   = mq_room;
  assign tok.valid = tok_valid;

  fa_mc_alloc #(
      .SlotsPerVc(SlotsPerVc)
  ) u_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .out  (out),
      .ej   (ej),
      .mq   (mq),
      .tok  (tok),
      .xbar (xbar)
  );

  // An input shows at most one VC2 slot
  logic [SlotsPerVc-1:0] vc2_shown[NumPorts];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int k = 0; k < SlotsPerVc; k++) begin
        vc2_shown[p][k] = (pend[p][Vc2Base+k] != '0);
      end
      assume ((vc2_shown[p] & (vc2_shown[p] - 1'b1)) == '0);
    end
  end

  // Tracked branch
  logic [          1:0] sym_in_q;
  logic [SlotWidth-1:0] sym_slot_q;
  logic [          1:0] sym_out_q;

  always_ff @(posedge clk) begin
    sym_in_q   <= sym_in;
    sym_slot_q <= sym_slot;
    sym_out_q  <= sym_out;
  end

  always_comb begin
    assume (sym_in < 2'd3 && sym_out < 2'd3 && sym_slot < SlotWidth'(NumSlots));
    if (!init_q) assume (sym_in == sym_in_q && sym_slot == sym_slot_q && sym_out == sym_out_q);
  end

  logic [NumIn-1:0][NumIn-1:0] view_pend;
  logic [NumIn-1:0][NumIn-1:0] view_eligible;
  logic [NumIn-1:0][NumIn-1:0] view_left;
  logic [NumIn-1:0][NumTorus-1:0] view_vc1;

  for (genvar k = 0; k < NumIn; k++) begin : g_in
    localparam int unsigned P = port_of(k);

    assign view_vc1[k] = vc1[P][sym_slot];

    for (genvar m = 0; m < NumIn; m++) begin : g_out
      localparam int unsigned O = port_of(m);

      assign view_pend[k][m] = pend[P][sym_slot][O];
      assign view_eligible[k][m] = u_alloc.branch_eligible[P][O][sym_slot];
      assign view_left[k][m]     = slot[P].sel_valid && (slot[P].sel_slot == sym_slot) &&
          slot[P].depart[O];
    end
  end

  logic                t_pend;
  logic                t_eligible;
  logic                t_left;
  logic [NumTorus-1:0] t_vc1;
  logic                held_q;
  logic [NumTorus-1:0] held_vc1_q;

  assign t_pend     = view_pend[sym_in][sym_out];
  assign t_eligible = view_eligible[sym_in][sym_out];
  assign t_left     = view_left[sym_in][sym_out];
  assign t_vc1      = view_vc1[sym_in];

  // A pending branch stays pending, with its VCs, until it leaves
  always_ff @(posedge clk) begin
    held_q     <= rst_n && t_pend && !t_left;
    held_vc1_q <= t_vc1;
  end

  always_comb begin
    if (held_q) assume (t_pend && (t_vc1 == held_vc1_q));
  end

  // Progress bound
  logic [$clog2(ProgressBound+1)-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !(t_pend && t_eligible && !t_left)) begin
      wait_q <= '0;
    end else if (32'(wait_q) < ProgressBound) begin
      wait_q <= wait_q + 1'b1;
    end
  end

`ifdef FA_PROGRESS_COVER
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover property (32'(wait_q) == ProgressBound - 1);
    end
  end
`else
  always_ff @(posedge clk) begin
    if (rst_n) assert property (32'(wait_q) < ProgressBound);
  end
`endif

endmodule
