// Output stage of the allocator for one torus output. Among the registered
// nominations that name this output we keep those whose VC has room now, pick
// a VC and then an input by round robin, with one input pointer per VC, and
// move the granted flit from its bank's read port to the output port. A
// nomination of the slot we granted in the previous cycle is ignored, because
// the input stage made it before our grant cleared the branch.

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
  logic      [NumBanks-1:0]                named        [NumPorts];
  logic      [NumBanks-1:0][  VcWidth-1:0] nom_vc       [NumPorts];
  logic      [NumBanks-1:0][SlotWidth-1:0] nom_slot     [NumPorts];
  logic      [NumBanks-1:0][FlitWidth-1:0] nom_flit     [NumPorts];
  logic      [NumBanks-1:0]                nom_urgent   [NumPorts];
  port_vec_t                               vc2_wait;
  vc_vec_t                                 cred_avail;
  logic                                    cred_nonmark;
  logic                                    mark_last;
  logic                                    port_on;
  logic                                    tok_free;

  for (genvar i = 0; i < NumPorts; i++) begin : g_nom
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      assign named[i][b]    = nom[i].valid[b] && nom[i].branch[b][PortId];
      assign nom_vc[i][b]   = nom[i].vc[b][PortId];
      assign nom_slot[i][b] = nom[i].slot[b];
      assign nom_flit[i][b] = nom[i].flit[b];
      assign nom_urgent[i][b] = nom[i].urgent[b];
    end

    assign vc2_wait[i] = nom[i].vc2_wait[PortId];
  end

  assign cred_avail   = out.cred_avail;
  assign cred_nonmark = out.cred_nonmark;
  assign mark_last    = out.mark_last;
  assign port_on      = cfg.port_en[PortId];
  assign tok_free     = !tok.valid[PortId];

  // Last grant. Our own input never asks, so its bit of last_input is never read.
  logic                      last_valid;
  // verilator lint_off UNUSEDSIGNAL
  port_vec_t                 last_input;
  // verilator lint_on UNUSEDSIGNAL
  logic      [SlotWidth-1:0] last_slot;

  // Requests per VC and input. While an urgent nomination asks, only urgent
  // nominations take part.
  port_vec_t                 plain      [NumVcs];
  port_vec_t                 hot        [NumVcs];
  port_vec_t                 request    [NumVcs];
  vc_vec_t                   vc_request;
  vc_vec_t                   vc_hot;

  for (genvar i = 0; i < NumPorts; i++) begin : g_request
    if (i == PortId) begin : g_uturn
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign plain[v][i] = 1'b0;
        assign hot[v][i]   = 1'b0;
      end
    end else begin : g_source
      logic    input_on;
      vc_vec_t room;
      vc_vec_t asks;
      vc_vec_t urgent_asks;

      // A disable stops the grant at once, also of a nomination made before it
      if (i == PortLocal) begin : g_local_on
        assign input_on = 1'b1;
      end else begin : g_torus_on
        assign input_on = cfg.port_en[i];
      end

      if (mgmt_continues(PortWidth'(i), PortWidth'(PortId))) begin : g_straight
        assign room = cred_avail;
      end else begin : g_enter
        assign room = {cred_nonmark, cred_avail[Vc1:Vc0]};
      end

      always_comb begin
        asks        = '0;
        urgent_asks = '0;
        for (int b = 0; b < NumBanks; b++) begin
          for (int v = 0; v < NumVcs; v++) begin
            logic fresh;
            fresh = named[i][b] && nom_vc[i][b] == VcWidth'(v) &&
                !(last_valid && last_input[i] && nom_slot[i][b] == last_slot);
            asks[v] = asks[v] || fresh;
            urgent_asks[v] = urgent_asks[v] || (fresh && nom_urgent[i][b]);
          end
        end
      end

      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign plain[v][i] = port_on && input_on && asks[v] && room[v];
        assign hot[v][i]   = port_on && input_on && urgent_asks[v] && room[v];
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_request
    assign vc_hot[v] = (hot[v] != '0);
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_request_set
    assign request[v]    = (vc_hot != '0) ? hot[v] : plain[v];
    assign vc_request[v] = (request[v] != '0);
  end

  // VC and input arbiters, side by side
  vc_vec_t   vc_mask;
  port_vec_t input_mask [NumVcs];
  vc_vec_t   vc_pick;
  vc_vec_t   vc_grant;
  port_vec_t input_grant[NumVcs];
  port_vec_t granted;
  logic      any_grant;

  // A ready token takes the output. It is applied after the arbiters, because
  // the flush unit decides it late in the cycle.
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
  logic [FlitWidth-1:0] send_flit;
  logic [SlotWidth-1:0] grant_slot;

  always_comb begin
    send_flit  = '0;
    grant_slot = '0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (granted[i] && named[i][b]) begin
          send_flit  = send_flit | nom_flit[i][b];
          grant_slot = grant_slot | nom_slot[i][b];
        end
      end
    end
  end

  // Outputs
  logic [VcWidth-1:0] send_vc;
  logic               grant_mark;
  logic               enter_wait;
  logic               enter_wait_other;
  logic               send_enter;

  assign send_vc    = {vc_grant[Vc2], vc_grant[Vc1]};
  assign grant_mark = granted[Straight] && vc_grant[Vc2] && mark_last;

  // Entering VC2 heads, and those besides the one granted in this cycle
  assign send_enter = vc_grant[Vc2] && !granted[Straight];

  always_comb begin
    enter_wait       = 1'b0;
    enter_wait_other = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      if (i != PortId && !mgmt_continues(PortWidth'(i), PortWidth'(PortId))) begin
        enter_wait       = enter_wait || vc2_wait[i];
        enter_wait_other = enter_wait_other || (vc2_wait[i] && !(send_enter && granted[i]));
      end
    end
  end

  assign grant.grant          = granted;
  assign grant.mark           = grant_mark;
  assign out.send_valid       = any_grant;
  assign out.send_vc          = send_vc;
  assign out.send_flit        = send_flit;
  assign out.enter_wait       = enter_wait;
  assign out.enter_wait_other = enter_wait_other;
  assign out.send_enter       = send_enter;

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
