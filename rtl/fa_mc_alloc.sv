// Multicast switch allocator. We allocate output first in two iSLIP-style
// iterations: every output picks one of its requesting VCs and then one input,
// each input accepts one of its grants and sends one slot, and that slot also
// leaves on every other output that granted the input where its own branch is
// eligible. The second iteration repeats this for the outputs and inputs that the
// first one left unmatched. Only first-iteration matches move the output and
// accept pointers.

module fa_mc_alloc
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input logic            clk,
    input logic            rst_n,
          fa_slot_if.alloc slot [NumPorts],
          fa_out_if.alloc  out  [NumTorus],
          fa_ej_if.alloc   ej,
          fa_mq_if.alloc   mq,
          fa_tok_if.alloc  tok,
          fa_xbar_if.alloc xbar
);

  // verilator lint_off VARHIDDEN
  localparam int unsigned NumSlots = NumVcs * SlotsPerVc;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  // verilator lint_on VARHIDDEN
  localparam int unsigned SpikeSlots = 2 * SlotsPerVc;
  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;

  // The port and VC pointers reuse these vectors, so they are never narrower
  // than NumPorts, also when a pool has fewer than three slots
  localparam int unsigned VecWidth = (SpikeSlots > NumPorts) ? SpikeSlots : NumPorts;

  typedef logic [VecWidth-1:0] spike_vec_t;
  typedef logic [NumSlots-1:0] slot_vec_t;
  typedef logic [NumPorts-1:0] port_vec_t;
  typedef logic [NumVcs-1:0] vc_vec_t;

  // Bit k is the OR of bits 0 to k, built as a log-depth prefix tree
  function automatic spike_vec_t prefix_or(input spike_vec_t value);
    spike_vec_t result;
    result = value;
    for (int shift = 1; shift < VecWidth; shift = shift * 2) begin
      result = result | (result << shift);
    end
    return result;
  endfunction

  function automatic spike_vec_t first_one(input spike_vec_t value);
    return value & ~prefix_or(value << 1);
  endfunction

  // A pointer is kept as a mask of the positions at or above it
  function automatic spike_vec_t rr_pick(input spike_vec_t request, input spike_vec_t mask);
    spike_vec_t upper;
    upper = request & mask;
    return (upper != '0) ? first_one(upper) : first_one(request);
  endfunction

  // Same choice as rr_pick for the port and VC arbiters on the grant path. We
  // build it as a priority matrix, where a request loses to every request ahead
  // of it in round-robin order, because that is shallower than the prefix form
  // and the two iterations have to fit in one cycle.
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

  function automatic spike_vec_t mask_after(input spike_vec_t grant);
    return prefix_or(grant << 1);
  endfunction

  // One-hot to binary, one OR tree per index bit
  function automatic logic [SlotWidth-1:0] slot_index(input slot_vec_t onehot);
    logic      [SlotWidth-1:0] index;
    slot_vec_t                 with_bit;
    for (int b = 0; b < SlotWidth; b++) begin
      for (int s = 0; s < NumSlots; s++) begin
        with_bit[s] = onehot[s] && ((s >> b) % 2 == 1);
      end
      index[b] = |with_bit;
    end
    return index;
  endfunction

  function automatic logic [PortWidth-1:0] port_index(input port_vec_t onehot);
    logic      [PortWidth-1:0] index;
    port_vec_t                 with_bit;
    for (int b = 0; b < PortWidth; b++) begin
      for (int p = 0; p < NumPorts; p++) begin
        with_bit[p] = onehot[p] && ((p >> b) % 2 == 1);
      end
      index[b] = |with_bit;
    end
    return index;
  endfunction

  // Interface copies
  logic      [ NumSlots-1:0][NumPorts-1:0] pend         [NumPorts];
  logic      [ NumSlots-1:0][NumTorus-1:0] vc1          [NumPorts];
  port_vec_t                               vc2_resp;
  vc_vec_t                                 cred_avail   [NumTorus];
  logic      [ NumTorus-1:0]               cred_nonmark;
  logic      [ NumTorus-1:0]               mark_last;
  logic                                    ej_room;
  logic                                    mq_room;
  port_vec_t                               tok_valid;

  port_vec_t                               sel_valid;
  logic      [SlotWidth-1:0]               sel_slot     [NumPorts];
  port_vec_t                               depart       [NumPorts];
  port_vec_t                               bubble;
  port_vec_t                               xbar_valid;
  logic      [PortWidth-1:0]               xbar_src     [NumPorts];
  logic      [  VcWidth-1:0]               xbar_vc      [NumPorts];

  for (genvar i = 0; i < NumPorts; i++) begin : g_slot
    assign pend[i]           = slot[i].pend;
    assign vc1[i]            = slot[i].vc1;
    assign vc2_resp[i]       = slot[i].vc2_resp;
    assign slot[i].sel_valid = sel_valid[i];
    assign slot[i].sel_slot  = sel_slot[i];
    assign slot[i].depart    = depart[i];
    assign slot[i].bubble    = bubble[i];
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    assign cred_avail[o]   = out[o].cred_avail;
    assign cred_nonmark[o] = out[o].cred_nonmark;
    assign mark_last[o]    = out[o].mark_last;
    assign xbar.vc[o]      = xbar_vc[o];
  end

  assign ej_room   = ej.room;
  assign mq_room   = mq.room;
  assign tok_valid = tok.valid;

  for (genvar o = 0; o < NumPorts; o++) begin : g_xbar
    assign xbar.valid[o] = xbar_valid[o];
    assign xbar.src[o]   = xbar_src[o];
  end

  // Eligibility per input, output and VC
  vc_vec_t eligible[NumPorts][NumPorts];

  for (genvar i = 0; i < NumPorts; i++) begin : g_eligible
    for (genvar o = 0; o < NumTorus; o++) begin : g_torus
      logic vc2_room;

      if (mgmt_continues(PortWidth'(i), PortWidth'(o))) begin : g_straight
        assign vc2_room = cred_avail[o][Vc2];
      end else begin : g_enter
        assign vc2_room = cred_nonmark[o];
      end

      assign eligible[i][o] = {vc2_room, cred_avail[o][Vc1:Vc0]} & {NumVcs{!tok_valid[o]}};
    end

    assign eligible[i][PortLocal] = {vc2_resp[i] || mq_room, ej_room, ej_room} &
        {NumVcs{!tok_valid[PortLocal]}};
  end

  // Branch VC and eligible branches per slot
  slot_vec_t branch_vc1     [NumPorts][NumPorts];
  slot_vec_t branch_eligible[NumPorts][NumPorts];

  for (genvar i = 0; i < NumPorts; i++) begin : g_branch
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      always_comb begin
        for (int s = 0; s < NumSlots; s++) begin
          if (s >= Vc2Base) begin
            branch_vc1[i][o][s]      = 1'b0;
            branch_eligible[i][o][s] = pend[i][s][o] && eligible[i][o][Vc2];
          end else begin
            branch_vc1[i][o][s] = (o < NumTorus) ? vc1[i][s][o%NumTorus] : (s >= SlotsPerVc);
            branch_eligible[i][o][s] = pend[i][s][o] &&
                (branch_vc1[i][o][s] ? eligible[i][o][Vc1] : eligible[i][o][Vc0]);
          end
        end
      end
    end
  end

  // Slot candidates and the round-robin choice per input, output and VC. This
  // depends on slot state and pointers only, so it runs beside the output stage.
  spike_vec_t                              slot_mask     [NumPorts][NumPorts] [     2];
  slot_vec_t                               candidate     [NumPorts][NumPorts] [NumVcs];
  slot_vec_t                               pick          [NumPorts][NumPorts] [NumVcs];
  spike_vec_t                              pick_mask_next[NumPorts][NumPorts] [     2];
  logic       [SlotWidth-1:0]              pick_slot     [NumPorts][NumPorts] [NumVcs];
  port_vec_t                               pick_ride     [NumPorts][NumPorts] [NumVcs];
  logic       [ NumPorts-1:0][VcWidth-1:0] pick_vc       [NumPorts][NumPorts] [NumVcs];
  vc_vec_t                                 has_branch    [NumPorts][NumPorts];

  for (genvar i = 0; i < NumPorts; i++) begin : g_pick
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      always_comb begin
        for (int s = 0; s < NumSlots; s++) begin
          candidate[i][o][Vc0][s] = (s < Vc2Base) && pend[i][s][o] && !branch_vc1[i][o][s];
          candidate[i][o][Vc1][s] = (s < Vc2Base) && pend[i][s][o] && branch_vc1[i][o][s];
          candidate[i][o][Vc2][s] = (s >= Vc2Base) && pend[i][s][o];
        end
        for (int v = 0; v < NumVcs; v++) begin
          has_branch[i][o][v] = (candidate[i][o][v] != '0);
        end
      end

      // Only the VC2 head has pending branches, so it needs no arbiter
      for (genvar v = 0; v < 2; v++) begin : g_spike
        assign pick[i][o][v] = slot_vec_t'(rr_pick(
            spike_vec_t'(candidate[i][o][v]), slot_mask[i][o][v]
        ));
        assign pick_mask_next[i][o][v] = mask_after(spike_vec_t'(pick[i][o][v]));
      end
      assign pick[i][o][Vc2] = candidate[i][o][Vc2];

      // Where the picked slot could also leave, and on which VC
      for (genvar v = 0; v < NumVcs; v++) begin : g_vc
        assign pick_slot[i][o][v] = slot_index(pick[i][o][v]);

        for (genvar other = 0; other < NumPorts; other++) begin : g_other
          if (other == o) begin : g_own
            assign pick_ride[i][o][v][other] = 1'b1;
          end else begin : g_ride
            assign pick_ride[i][o][v][other] = (pick[i][o][v] & branch_eligible[i][other]) != '0;
          end

          if (v == Vc2) begin : g_vc2
            assign pick_vc[i][o][v][other] = VcWidth'(Vc2);
          end else begin : g_spike
            assign pick_vc[i][o][v][other] = {1'b0, (pick[i][o][v] & branch_vc1[i][other]) != '0};
          end
        end
      end
    end
  end

  // A VC2 head that enters a ring asks its output for a mark handoff
  for (genvar o = 0; o < NumTorus; o++) begin : g_enter_wait
    port_vec_t entering;

    for (genvar i = 0; i < NumPorts; i++) begin : g_in
      if (mgmt_continues(PortWidth'(i), PortWidth'(o))) begin : g_straight
        assign entering[i] = 1'b0;
      end else begin : g_enter
        assign entering[i] = has_branch[i][o][Vc2];
      end
    end

    assign out[o].enter_wait = (entering != '0);
  end

  // Output stage of the first iteration. The VC and input arbiters work in
  // parallel.
  vc_vec_t   vc_mask    [NumPorts];
  port_vec_t input_mask [NumPorts] [NumVcs];
  port_vec_t request    [NumPorts] [NumVcs];
  vc_vec_t   vc_request [NumPorts];
  vc_vec_t   vc_grant   [NumPorts];
  port_vec_t input_grant[NumPorts] [NumVcs];
  port_vec_t grant      [NumPorts];

  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      for (genvar i = 0; i < NumPorts; i++) begin : g_in
        assign request[o][v][i] = has_branch[i][o][v] && eligible[i][o][v];
      end

      assign vc_request[o][v]  = (request[o][v] != '0);
      assign input_grant[o][v] = rr_grant(request[o][v], input_mask[o][v]);
    end

    assign vc_grant[o] = vc_vec_t'(rr_grant(port_vec_t'(vc_request[o]), port_vec_t'(vc_mask[o])));

    always_comb begin
      grant[o] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        grant[o] = grant[o] | (input_grant[o][v] & {NumPorts{vc_grant[o][v]}});
      end
    end
  end

  // Input stage of the first iteration
  port_vec_t accept_mask   [NumPorts];
  port_vec_t granted       [NumPorts];
  port_vec_t accept        [NumPorts];
  port_vec_t first_matched;
  port_vec_t ride_via      [NumPorts] [NumPorts];
  port_vec_t first_depart  [NumPorts];
  port_vec_t first_used;

  for (genvar i = 0; i < NumPorts; i++) begin : g_first
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      assign granted[i][o] = grant[o][i];

      for (genvar other = 0; other < NumPorts; other++) begin : g_other
        logic [NumVcs-1:0] via_vc;

        for (genvar v = 0; v < NumVcs; v++) begin : g_vc
          assign via_vc[v] = vc_grant[o][v] && pick_ride[i][o][v][other];
        end

        assign ride_via[i][o][other] = |via_vc;
      end
    end

    assign accept[i] = rr_grant(granted[i], accept_mask[i]);
    assign first_matched[i] = (granted[i] != '0);

    // The ride-along set depends only on the output stage, so the accept
    // arbiter result enters late
    always_comb begin
      port_vec_t ride_set;
      ride_set = '0;
      for (int o = 0; o < NumPorts; o++) begin
        ride_set = ride_set | (ride_via[i][o] & {NumPorts{accept[i][o]}});
      end
      first_depart[i] = granted[i] & ride_set;
    end
  end

  for (genvar o = 0; o < NumPorts; o++) begin : g_first_used
    port_vec_t users;

    for (genvar i = 0; i < NumPorts; i++) begin : g_in
      assign users[i] = first_depart[i][o];
    end

    assign first_used[o] = (users != '0);
  end

  // Second iteration. Its arbiters see only the requests of inputs without a
  // first grant, so they run while the other inputs accept, and an output that
  // the first match used drops its grant afterwards. The output pointers stay
  // where the first iteration leaves them, which keeps them desynchronised as
  // in iSLIP.
  port_vec_t second_request    [NumPorts] [NumVcs];
  vc_vec_t   second_vc_request [NumPorts];
  vc_vec_t   second_vc_grant   [NumPorts];
  port_vec_t second_input_grant[NumPorts] [NumVcs];
  port_vec_t second_grant      [NumPorts];
  port_vec_t second_granted    [NumPorts];
  port_vec_t second_accept     [NumPorts];

  for (genvar o = 0; o < NumPorts; o++) begin : g_second_output
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign second_request[o][v] = request[o][v] & ~first_matched;
      assign second_vc_request[o][v] = (second_request[o][v] != '0);
      assign second_input_grant[o][v] = rr_grant(second_request[o][v], input_mask[o][v]);
    end

    assign second_vc_grant[o] = vc_vec_t'(rr_grant(
        port_vec_t'(second_vc_request[o]), port_vec_t'(vc_mask[o])
    ));

    always_comb begin
      second_grant[o] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        second_grant[o] |= second_input_grant[o][v] & {NumPorts{second_vc_grant[o][v]}};
      end
      second_grant[o] = second_grant[o] & {NumPorts{!first_used[o]}};
    end
  end

  for (genvar i = 0; i < NumPorts; i++) begin : g_second_input
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      assign second_granted[i][o] = second_grant[o][i];
    end

    assign second_accept[i] = rr_grant(second_granted[i], accept_mask[i]);
  end

  // Slot selection. The accepted output and its VC select one of the fifteen
  // picks, flattened as choice index o * NumVcs + v.
  localparam int unsigned NumChoices = NumPorts * NumVcs;

  typedef logic [NumChoices-1:0] choice_vec_t;

  vc_vec_t                                 chosen   [NumPorts] [NumPorts];
  choice_vec_t                             choice   [NumPorts];
  port_vec_t                               ride     [NumPorts];
  logic        [NumPorts-1:0][VcWidth-1:0] depart_vc[NumPorts];

  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      assign chosen[i][o] = (vc_grant[o] & {NumVcs{accept[i][o]}}) |
          (second_vc_grant[o] & {NumVcs{second_accept[i][o]}});
      assign choice[i][o*NumVcs+:NumVcs] = chosen[i][o];
    end

    always_comb begin
      choice_vec_t slot_bit[SlotWidth];
      choice_vec_t ride_bit[ NumPorts];
      choice_vec_t vc_bit  [ NumPorts] [VcWidth];

      for (int c = 0; c < NumChoices; c++) begin
        for (int b = 0; b < SlotWidth; b++) begin
          slot_bit[b][c] = pick_slot[i][c/NumVcs][c%NumVcs][b];
        end
        for (int o = 0; o < NumPorts; o++) begin
          ride_bit[o][c] = pick_ride[i][c/NumVcs][c%NumVcs][o];
          for (int b = 0; b < VcWidth; b++) begin
            vc_bit[o][b][c] = pick_vc[i][c/NumVcs][c%NumVcs][o][b];
          end
        end
      end

      for (int b = 0; b < SlotWidth; b++) begin
        sel_slot[i][b] = |(choice[i] & slot_bit[b]);
      end
      for (int o = 0; o < NumPorts; o++) begin
        ride[i][o] = |(choice[i] & ride_bit[o]);
        for (int b = 0; b < VcWidth; b++) begin
          depart_vc[i][o][b] = |(choice[i] & vc_bit[o][b]);
        end
      end
    end

    assign sel_valid[i] = first_matched[i] || (second_granted[i] != '0);
    assign depart[i]    = (granted[i] | second_granted[i]) & ride[i];

    // A VC2 flit continuing on the last credit takes the ring's mark
    if (i < NumTorus) begin : g_torus
      localparam int unsigned Straight = int'(opposite_port(PortWidth'(i)));

      assign bubble[i] = chosen[i][Straight][Vc2] && mark_last[Straight];
    end else begin : g_local
      assign bubble[i] = 1'b0;
    end
  end

  // Crossbar control
  for (genvar o = 0; o < NumPorts; o++) begin : g_xbar_control
    port_vec_t users;
    port_vec_t vc_bit[VcWidth];

    for (genvar i = 0; i < NumPorts; i++) begin : g_in
      assign users[i] = depart[i][o];
      for (genvar b = 0; b < VcWidth; b++) begin : g_bit
        assign vc_bit[b][i] = depart_vc[i][o][b];
      end
    end

    assign xbar_valid[o] = (users != '0);
    assign xbar_src[o]   = port_index(first_used[o] ? grant[o] : second_grant[o]);
    for (genvar b = 0; b < VcWidth; b++) begin : g_bit
      assign xbar_vc[o][b] = |(users & vc_bit[b]);
    end
  end

  // Output pointers, moved by first-iteration use only
  for (genvar o = 0; o < NumPorts; o++) begin : g_output_pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        vc_mask[o] <= '0;
      end else if (first_used[o]) begin
        vc_mask[o] <= vc_vec_t'(mask_after(spike_vec_t'(vc_grant[o])));
      end
    end

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          input_mask[o][v] <= '0;
        end else if (first_used[o] && vc_grant[o][v]) begin
          input_mask[o][v] <= port_vec_t'(mask_after(spike_vec_t'(input_grant[o][v])));
        end
      end
    end
  end

  // Input pointers. The accept pointer moves on a first-iteration match, and a
  // slot pointer moves whenever its pair sends.
  for (genvar i = 0; i < NumPorts; i++) begin : g_input_pointer
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        accept_mask[i] <= '0;
      end else if (first_matched[i]) begin
        accept_mask[i] <= port_vec_t'(mask_after(spike_vec_t'(accept[i])));
      end
    end

    for (genvar o = 0; o < NumPorts; o++) begin : g_out
      for (genvar v = 0; v < 2; v++) begin : g_vc
        always_ff @(posedge clk) begin
          if (!rst_n) begin
            slot_mask[i][o][v] <= '0;
          end else if (chosen[i][o][v]) begin
            slot_mask[i][o][v] <= pick_mask_next[i][o][v];
          end
        end
      end
    end
  end

endmodule
