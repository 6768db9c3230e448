// Allocator checker, bound into every fa_mc_alloc

module fa_mc_alloc_chk
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    localparam int unsigned NumSlots = NumVcs * SlotsPerVc,
    localparam int unsigned SlotWidth = $clog2(NumSlots),
    // verilator lint_on VARHIDDEN
    parameter int unsigned ProgressBound = 1024
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [ NumSlots-1:0][NumPorts-1:0] pend         [NumPorts],
    input logic [ NumSlots-1:0][NumTorus-1:0] vc1          [NumPorts],
    input logic [ NumPorts-1:0]               vc2_resp,
    input logic [   NumVcs-1:0]               cred_avail   [NumTorus],
    input logic [ NumTorus-1:0]               cred_nonmark,
    input logic                               ej_room,
    input logic                               mq_room,
    input logic [ NumPorts-1:0]               tok_valid,
    input logic [ NumPorts-1:0]               sel_valid,
    input logic [SlotWidth-1:0]               sel_slot     [NumPorts],
    input logic [ NumPorts-1:0]               depart       [NumPorts],
    input logic [ NumPorts-1:0]               bubble,
    input logic [ NumPorts-1:0]               xbar_valid,
    input logic [PortWidth-1:0]               xbar_src     [NumPorts],
    input logic [  VcWidth-1:0]               xbar_vc      [NumPorts],
    input logic [ NumPorts-1:0]               first_matched
);

  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;

  // Output VC of a slot's branch and whether that VC has room, from the ports alone
  function automatic logic [VcWidth-1:0] branch_vc(input logic [PortWidth-1:0] port,
                                                   input logic [SlotWidth-1:0] slot_num,
                                                   input logic [PortWidth-1:0] out_port);
    if (slot_num >= SlotWidth'(Vc2Base)) begin
      return VcWidth'(Vc2);
    end else if (out_port < PortWidth'(NumTorus)) begin
      return {1'b0, vc1[port][slot_num][out_port[1:0]]};
    end else begin
      return {1'b0, slot_num >= SlotWidth'(SlotsPerVc)};
    end
  endfunction

  function automatic logic branch_room(input logic [PortWidth-1:0] port,
                                       input logic [PortWidth-1:0] out_port,
                                       input logic [VcWidth-1:0] vc);
    if (tok_valid[out_port]) begin
      return 1'b0;
    end else if (out_port == PortWidth'(PortLocal)) begin
      return (vc == VcWidth'(Vc2)) ? (vc2_resp[port] || mq_room) : ej_room;
    end else if (vc == VcWidth'(Vc2) && !mgmt_continues(port, out_port)) begin
      return cred_nonmark[out_port[1:0]];
    end else begin
      return cred_avail[out_port[1:0]][vc];
    end
  endfunction

  logic [NumPorts-1:0] sel_pend     [NumPorts];
  logic [NumPorts-1:0] sel_eligible [NumPorts];
  logic [ VcWidth-1:0] sel_vc       [NumPorts] [NumPorts];
  logic [NumPorts-1:0] any_eligible;
  logic [NumPorts-1:0] users        [NumPorts];
  logic [NumPorts-1:0] requesters   [NumPorts];

  always_comb begin
    for (int o = 0; o < NumPorts; o++) begin
      requesters[o] = '0;
    end
    for (int i = 0; i < NumPorts; i++) begin
      any_eligible[i] = 1'b0;
      sel_pend[i]     = '0;
      sel_eligible[i] = '0;
      for (int o = 0; o < NumPorts; o++) begin
        sel_vc[i][o] = '0;
      end
      for (int s = 0; s < NumSlots; s++) begin
        for (int o = 0; o < NumPorts; o++) begin
          if (pend[i][s][o] && branch_room(
                  PortWidth'(i),
                  PortWidth'(o),
                  branch_vc(
                      PortWidth'(i), SlotWidth'(s), PortWidth'(o))
              )) begin
            any_eligible[i]  = 1'b1;
            requesters[o][i] = 1'b1;
          end
        end
        if (sel_slot[i] == SlotWidth'(s)) begin
          sel_pend[i] = pend[i][s];
          for (int o = 0; o < NumPorts; o++) begin
            sel_vc[i][o] = branch_vc(PortWidth'(i), SlotWidth'(s), PortWidth'(o));
            sel_eligible[i][o] = pend[i][s][o] &&
                branch_room(PortWidth'(i), PortWidth'(o), sel_vc[i][o]);
          end
        end
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      users[o] = '0;
      for (int i = 0; i < NumPorts; i++) begin
        users[o][i] = depart[i][o];
      end
    end
  end

  // Input side
  for (genvar i = 0; i < NumPorts; i++) begin : g_input
    logic [SlotsPerVc-1:0] vc2_routed;

    for (genvar k = 0; k < SlotsPerVc; k++) begin : g_vc2
      assign vc2_routed[k] = (pend[i][Vc2Base+k] != '0);
    end

    // Input contract: only the VC2 head is exposed
    a_vc2_head_only :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(vc2_routed));

    a_sel_slot_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel_valid[i] |-> sel_slot[i] < SlotWidth'(NumSlots));

    a_depart_with_sel :
    assert property (@(posedge clk) disable iff (!rst_n) sel_valid[i] == (depart[i] != '0));

    a_depart_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel_valid[i] |-> (depart[i] & ~sel_pend[i]) == '0);

    a_depart_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel_valid[i] |-> (depart[i] & ~sel_eligible[i]) == '0);

    if (i < NumTorus) begin : g_torus
      localparam int unsigned Straight = int'(opposite_port(PortWidth'(i)));

      a_bubble :
      assert property (@(posedge clk) disable iff (!rst_n)
          bubble[i] == (sel_valid[i] && sel_slot[i] >= SlotWidth'(Vc2Base) && depart[i][Straight] &&
                        !cred_nonmark[Straight]));
    end else begin : g_local
      a_no_bubble :
      assert property (@(posedge clk) disable iff (!rst_n) !bubble[i]);
    end
  end

  // Output side
  for (genvar o = 0; o < NumPorts; o++) begin : g_output
    a_one_input :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(users[o]));

    a_valid :
    assert property (@(posedge clk) disable iff (!rst_n) xbar_valid[o] == (users[o] != '0));

    a_src :
    assert property (@(posedge clk) disable iff (!rst_n)
        xbar_valid[o] |-> xbar_src[o] < PortWidth'(NumPorts) && users[o][xbar_src[o]]);

    a_token_blocks :
    assert property (@(posedge clk) disable iff (!rst_n) tok_valid[o] |-> !xbar_valid[o]);

    // An output left idle while one of its requesters sends nothing must have
    // lost its second-iteration grant to another requester without a
    // first-iteration grant, which sent elsewhere.
    a_second_iteration :
    assert property (@(posedge clk) disable iff (!rst_n)
        !xbar_valid[o] && (requesters[o] & ~sel_valid) != '0 |->
        (requesters[o] & ~first_matched & sel_valid) != '0);

    if (o < NumTorus) begin : g_torus
      a_vc :
      assert property (@(posedge clk) disable iff (!rst_n)
          xbar_valid[o] |-> xbar_vc[o] == sel_vc[xbar_src[o]][o]);
    end
  end

  // A branch that is eligible in every cycle leaves within ProgressBound cycles
  int unsigned wait_q  [NumPorts][NumSlots][NumPorts];
  logic        overdue;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumPorts; i++) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int o = 0; o < NumPorts; o++) begin
          if (!rst_n || !pend[i][s][o] || !branch_room(
                  PortWidth'(i),
                  PortWidth'(o),
                  branch_vc(
                      PortWidth'(i), SlotWidth'(s), PortWidth'(o))
              ) || (sel_valid[i] && (sel_slot[i] == SlotWidth'(s)) && depart[i][o])) begin
            wait_q[i][s][o] <= 0;
          end else begin
            wait_q[i][s][o] <= wait_q[i][s][o] + 1;
          end
        end
      end
    end
  end

  always_comb begin
    overdue = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int s = 0; s < NumSlots; s++) begin
        for (int o = 0; o < NumPorts; o++) begin
          if (wait_q[i][s][o] >= ProgressBound) overdue = 1'b1;
        end
      end
    end
  end

  a_progress_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !overdue);

  // Some slot leaves whenever some branch is eligible
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) any_eligible != '0 |-> sel_valid != '0);

endmodule

bind fa_mc_alloc fa_mc_alloc_chk #(
    .SlotsPerVc(SlotsPerVc)
) u_mc_alloc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pend         (pend),
    .vc1          (vc1),
    .vc2_resp     (vc2_resp),
    .cred_avail   (cred_avail),
    .cred_nonmark (cred_nonmark),
    .ej_room      (ej_room),
    .mq_room      (mq_room),
    .tok_valid    (tok_valid),
    .sel_valid    (sel_valid),
    .sel_slot     (sel_slot),
    .depart       (depart),
    .bubble       (bubble),
    .xbar_valid   (xbar_valid),
    .xbar_src     (xbar_src),
    .xbar_vc      (xbar_vc),
    .first_matched(first_matched)
);
