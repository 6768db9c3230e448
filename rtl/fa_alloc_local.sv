// Output stage of the allocator for the local output. It grants one of the
// nominations that name the local output, by round robin over the pools with
// requests and over the inputs of that pool, and pushes the granted spike into
// the ejection queue or the granted management flit into the management unit.
// As at a torus output, a nomination of the slot granted in the previous cycle
// is ignored.

module fa_alloc_local
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input logic             clk,
    input logic             rst_n,
          fa_nom_if.alloc   nom  [NumPorts],
          fa_grant_if.alloc grant,
          fa_ej_if.alloc    ej,
          fa_mq_if.alloc    mq,
          fa_tok_if.alloc   tok
);

  // verilator lint_off VARHIDDEN
  localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc);
  // verilator lint_on VARHIDDEN

  typedef logic [NumPorts-1:0] port_vec_t;
  typedef logic [NumVcs-1:0] vc_vec_t;

  // Bit k is the OR of bits 0 to k
  function automatic port_vec_t prefix_or(input port_vec_t value);
    port_vec_t result;
    result = value;
    for (int shift = 1; shift < NumPorts; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  // A pointer is kept as a mask of the positions above the last grant
  function automatic port_vec_t mask_after(input port_vec_t onehot);
    return prefix_or(onehot << 1);
  endfunction

  // Round-robin choice as a priority matrix: a request loses to every request
  // ahead of it in the order that starts at the pointer
  function automatic port_vec_t rr_grant(input port_vec_t request, input port_vec_t mask);
    port_vec_t result;
    for (int p = 0; p < NumPorts; p++) begin
      logic beaten;
      beaten = 1'b0;
      for (int q = 0; q < NumPorts; q++) begin
        if (q != p) begin
          beaten = beaten ||
              (request[q] && ((mask[q] && !mask[p]) || (mask[q] == mask[p] && q < p)));
        end
      end
      result[p] = request[p] && !beaten;
    end
    return result;
  endfunction

  // Interface copies
  logic [NumBanks-1:0]                named   [NumPorts];
  logic [NumBanks-1:0][  VcWidth-1:0] nom_pool[NumPorts];
  logic [NumBanks-1:0]                nom_resp[NumPorts];
  logic [NumBanks-1:0][SlotWidth-1:0] nom_slot[NumPorts];
  logic [NumBanks-1:0][FlitWidth-1:0] nom_flit[NumPorts];
  logic [NumBanks-1:0]                nom_urgent[NumPorts];
  logic                               ej_room;
  logic                               mq_room;
  logic                               tok_free;

  for (genvar i = 0; i < NumPorts; i++) begin : g_nom
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign named[i][b]    = nom[i].valid[b] && nom[i].branch[b][PortLocal];
      assign nom_pool[i][b] = nom[i].pool[b];
      assign nom_resp[i][b] = nom[i].resp[b];
      assign nom_slot[i][b] = nom[i].slot[b];
      assign nom_flit[i][b] = nom[i].flit[b];
      assign nom_urgent[i][b] = nom[i].held[b][PortLocal];
    end
  end

  assign ej_room = ej.room;
  assign mq_room = mq.room;
  assign tok_free = !tok.valid[PortLocal];

  // Last grant
  logic                      last_valid;
  port_vec_t                 last_input;
  logic      [SlotWidth-1:0] last_slot;

  // Requests per pool and input. A response needs no room, because the
  // management unit takes it on arrival. While an urgent nomination asks, only
  // urgent nominations take part.
  port_vec_t                 plain      [NumVcs];
  port_vec_t                 hot        [NumVcs];
  port_vec_t                 request    [NumVcs];
  vc_vec_t                   vc_request;
  vc_vec_t                   vc_hot;

  for (genvar i = 0; i < NumPorts; i++) begin : g_request
    vc_vec_t asks;
    vc_vec_t urgent_asks;

    always_comb begin
      asks        = '0;
      urgent_asks = '0;
      for (int b = 0; b < NumBanks; b++) begin
        logic    fresh;
        vc_vec_t bank_asks;
        fresh = named[i][b] && !(last_valid && last_input[i] && nom_slot[i][b] == last_slot);
        bank_asks[Vc0] = fresh && nom_pool[i][b] == VcWidth'(Vc0) && ej_room;
        bank_asks[Vc1] = fresh && nom_pool[i][b] == VcWidth'(Vc1) && ej_room;
        bank_asks[Vc2] = fresh && nom_pool[i][b] == VcWidth'(Vc2) && (nom_resp[i][b] || mq_room);
        asks = asks | bank_asks;
        urgent_asks = urgent_asks | (bank_asks & {NumVcs{nom_urgent[i][b]}});
      end
    end

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign plain[v][i] = asks[v];
      assign hot[v][i]   = urgent_asks[v];
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_request
    assign vc_hot[v] = (hot[v] != '0);
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_request_set
    assign request[v]    = (vc_hot != '0) ? hot[v] : plain[v];
    assign vc_request[v] = (request[v] != '0);
  end

  // Pool and input arbiters, side by side
  vc_vec_t   vc_mask;
  port_vec_t input_mask [NumVcs];
  vc_vec_t   vc_pick;
  vc_vec_t   vc_grant;
  port_vec_t input_grant[NumVcs];
  port_vec_t granted;
  logic      any_grant;

  // A release marker takes the output. It is applied after the arbiters,
  // because the flush unit decides it late in the cycle.
  assign vc_pick  = vc_vec_t'(rr_grant(port_vec_t'(vc_request), port_vec_t'(vc_mask)));
  assign vc_grant = vc_pick & {NumVcs{tok_free}};

  for (genvar v = 0; v < NumVcs; v++) begin : g_input_arbiter
    assign input_grant[v] = rr_grant(request[v], input_mask[v]);
  end

  always_comb begin
    granted = '0;
    for (int v = 0; v < NumVcs; v++) begin
      granted = granted | (input_grant[v] & {NumPorts{vc_grant[v]}});
    end
  end

  assign any_grant = (vc_request != '0) && tok_free;

  // Column: ten sources, one-hot select
  logic [FlitWidth-1:0] push_flit;
  logic [SlotWidth-1:0] grant_slot;

  always_comb begin
    push_flit  = '0;
    grant_slot = '0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (granted[i] && named[i][b]) begin
          push_flit  = push_flit | nom_flit[i][b];
          grant_slot = grant_slot | nom_slot[i][b];
        end
      end
    end
  end

  // Outputs
  logic ej_push;
  logic mq_push;

  assign ej_push = any_grant && !vc_grant[Vc2];
  assign mq_push = vc_grant[Vc2];

  assign grant.grant   = granted;
  assign grant.mark    = 1'b0;
  assign ej.push_valid = ej_push;
  assign ej.push_flit  = push_flit;
  assign mq.push_valid = mq_push;
  assign mq.push_flit  = push_flit;

  // Pointers, moved on a grant only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vc_mask <= '0;
    end else if (any_grant) begin
      vc_mask <= vc_vec_t'(mask_after(port_vec_t'(vc_grant)));
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_input_pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        input_mask[v] <= '0;
      end else if (vc_grant[v]) begin
        input_mask[v] <= mask_after(input_grant[v]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_input <= '0;
      last_slot  <= '0;
    end else begin
      last_valid <= any_grant;
      last_input <= granted;
      last_slot  <= grant_slot;
    end
  end

endmodule
