// Output port checker, bound into every fa_output_port

// verilator coverage_off

module fa_output_port_chk
  import fa_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    enabled,
    input logic                                    enabled_q,
    input logic                                    dateline,
    input logic [CreditWidth-1:0]                  init_credits,
    input logic [     NumVcs-1:0][CreditWidth-1:0] count,
    input logic                                    mark,
    input logic                                    token,
    input logic [    VcWidth-1:0]                  token_vc,
    input logic                                    send_valid,
    input logic [    VcWidth-1:0]                  send_vc,
    input logic [  FlitWidth-1:0]                  send_flit,
    input logic [     NumVcs-1:0]                  credit,
    input logic                                    credit_bubble,
    input logic                                    link_valid,
    input logic [    VcWidth-1:0]                  link_vc,
    input logic [            2:0]                  link_type,
    input logic [  FlitWidth-1:0]                  link_flit,
    input logic [ErrIncWidth-1:0]                  overflow_count,
    input logic                                    up_live,
    input logic                                    mark_req,
    input logic                                    mark_ack_out,
    input logic                                    up_ack,
    input logic                                    up_req_out,
    input logic                                    asking,
    input logic                                    stale,
    input logic                                    serving,
    input logic                                    serve,
    input logic                                    ask,
    input logic                                    release_mark,
    input logic                                    enter_wait_other,
    input logic                                    send_enter,
    input logic                                    reserved,
    input logic                                    hold
);

  // Releases of our mark while entering flits wait, between entering sends
  localparam int unsigned HandbackBound = 1;

  logic               live;
  logic [VcWidth-1:0] used_vc;
  logic [ NumVcs-1:0] overflow;

  assign live    = enabled && enabled_q;
  assign used_vc = token ? token_vc : send_vc;

  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      overflow[v] = live && credit[v] && (count[v] == init_credits);
    end
  end

  a_send_vc :
  assert property (@(posedge clk) disable iff (!rst_n) send_valid |-> send_vc < VcWidth'(NumVcs));

  a_token_alone :
  assert property (@(posedge clk) disable iff (!rst_n) token |-> !send_valid);

  a_token_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      token && enabled |=> link_valid && link_vc == $past(
      token_vc
  ) && link_type == FlitToken);

  a_flit_on_link :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_valid && !token && enabled |=> link_valid && link_vc == $past(
      send_vc
  ) && link_flit == $past(
      send_flit
  ));

  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !enabled |=> !link_valid && count == '0 && !mark && !mark_ack_out && !asking && !serving);

  a_enable_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      enabled && !enabled_q |=> count == {NumVcs{$past(
      init_credits
  )}} && mark == $past(
      dateline
  ));

  a_mark_count :
  assert property (@(posedge clk) disable iff (!rst_n) mark |-> count[Vc2] != '0);

  // A straight VC2 send on the last credit besides a reserved one takes the mark
  logic vc2_send;
  logic straight_last;

  assign vc2_send = (token || send_valid) && used_vc == VcWidth'(Vc2);
  assign straight_last = vc2_send && !send_enter && count[Vc2] == 1 + CreditWidth'(reserved);

  a_mark_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && straight_last && mark && !(credit[Vc2] && credit_bubble) && !serve |=> !mark);

  // Mark handoff
  a_ask_mark_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      ask |-> mark && count[Vc2] == 1 && !asking && !reserved);

  a_ask_request :
  assert property (@(posedge clk) disable iff (!rst_n) ask |=> up_req_out && asking);

  a_request_one :
  assert property (@(posedge clk) disable iff (!rst_n) up_req_out |-> !ask);

  a_ack_paired :
  assert property (@(posedge clk) disable iff (!rst_n) up_live && up_ack |-> asking);

  a_request_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) live && mark_req |-> !serving);

  a_serve_ack :
  assert property (@(posedge clk) disable iff (!rst_n) serve |=> mark_ack_out && mark);

  a_serve_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && serving && !serve |=> serving && !mark_ack_out);

  a_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_live && up_ack && asking && !stale && !serve && !(credit[Vc2] && credit_bubble) &&
      !straight_last |=> !mark);

  a_stale_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && up_live && up_ack && asking && stale && mark && !straight_last |=> mark);

  // Reserved credit
  logic reserve_next;

  assign reserve_next = live && enter_wait_other && ((up_live && up_ack && asking && !stale &&
      !(straight_last && mark) && !(credit[Vc2] && credit_bubble && !overflow[Vc2])) ||
      (reserved && !send_enter));

  a_reserve_rule :
  assert property (@(posedge clk) disable iff (!rst_n) hold == reserve_next);

  a_reserve_next :
  assert property (@(posedge clk) disable iff (!rst_n) enabled |=> reserved == $past(reserve_next));

  a_reserve_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && release_mark && enter_wait_other |=> reserved);

  a_reserve_beside_mark :
  assert property (@(posedge clk) disable iff (!rst_n) reserved |-> count[Vc2] > CreditWidth'(mark));

  a_asking_mark :
  assert property (@(posedge clk) disable iff (!rst_n) asking && !stale |-> mark);

  a_reserve_not_asking :
  assert property (@(posedge clk) disable iff (!rst_n) !(reserved && asking));

  a_reserve_no_ask :
  assert property (@(posedge clk) disable iff (!rst_n) reserved |-> !ask);

  a_reserve_no_serve :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && serve && hold |=> reserved && mark && count[Vc2] >= 2);

  a_reserve_straight :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && reserved && vc2_send && !send_enter |-> count[Vc2] >= 2);

  a_reserve_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enabled |=> !reserved);

  // Handback bound. A release in the cycle of an entering send counts for the
  // flits that still wait.
  logic [1:0] handbacks_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      handbacks_q <= '0;
    end else if (!live || !enter_wait_other) begin
      handbacks_q <= '0;
    end else if (send_enter) begin
      handbacks_q <= 2'(release_mark);
    end else if (release_mark && handbacks_q <= 2'(HandbackBound)) begin
      handbacks_q <= handbacks_q + 1'b1;
    end
  end

  a_handback_bound :
  assert property (@(posedge clk) disable iff (!rst_n) handbacks_q <= 2'(HandbackBound));

  a_overflow_count :
  assert property (@(posedge clk) disable iff (!rst_n) overflow_count == ErrIncWidth'($countones(
      overflow
  )));

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    a_credit_available :
    assert property (@(posedge clk) disable iff (!rst_n)
        (token || send_valid) && used_vc == VcWidth'(v) |-> count[v] != '0);

    a_count_limit :
    assert property (@(posedge clk) disable iff (!rst_n) enabled_q |-> count[v] <= init_credits);
  end

endmodule

bind fa_output_port fa_output_port_chk u_output_port_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .enabled         (enabled),
    .enabled_q       (enabled_q),
    .dateline        (dateline),
    .init_credits    (init_credits),
    .count           (count),
    .mark            (mark),
    .token           (token),
    .token_vc        ({1'b0, tok.vc1[PortId]}),
    .send_valid      (out.send_valid),
    .send_vc         (out.send_vc),
    .send_flit       (out.send_flit),
    .credit          (link.credit),
    .credit_bubble   (link.bubble),
    .link_valid      (link_valid),
    .link_vc         (link_vc),
    .link_type       (link_flit[FlitWidth-1-:3]),
    .link_flit       (link_flit),
    .overflow_count  (err[ErrCreditOverflow]),
    .up_live         (up_live),
    .mark_req        (link.mark_req),
    .mark_ack_out    (link.mark_ack),
    .up_ack          (up.mark_ack),
    .up_req_out      (up.mark_req),
    .asking          (asking_q),
    .stale           (stale_q),
    .serving         (serving_q),
    .serve           (serve),
    .ask             (ask),
    .release_mark    (release_mark),
    .enter_wait_other(out.enter_wait_other),
    .send_enter      (out.send_enter),
    .reserved        (reserved_q),
    .hold            (hold)
);

// verilator coverage_on
