// Assertions for fa_local_port

// verilator coverage_off

module fa_local_port_chk
  import fa_pkg::*;
#(
    parameter int unsigned EjDepth = 4,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   inj_tready,
    input logic                                   ej_tvalid,
    input logic                                   ej_tready,
    input logic           [        FlitWidth-1:0] ej_tdata,
    input logic                                   release_strobe,
    // verilator lint_off UNUSEDSIGNAL
    // The checker reads only part of each interface
          fa_link_if.tx                           link,
          fa_inj_if.eject                         minj,
          fa_ej_if.eject                          ej,
          fa_tok_if.eject                         tok,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                   token_fire,
    input logic                                   hold_q,
    // verilator lint_off UNUSEDSIGNAL
    // Only the head entry matters here
    input logic           [          EjDepth-1:0] ej_marker_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic           [$clog2(EjDepth+1)-1:0] ej_cnt_q,
    input logic           [      CreditWidth-1:0] vc0_credits_q,
    input logic           [      CreditWidth-1:0] vc2_credits_q
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset values
  a_reset_outputs :
  assert property (!rst_n |=> !inj_tready && !ej_tvalid && !release_strobe && !minj.ready);

  // Injection
  a_mgmt_cycle_no_core :
  assert property (disable iff (!rst_n) minj.ready |-> !inj_tready);

  a_mgmt_ready_gap :
  assert property (disable iff (!rst_n) minj.ready |=> !minj.ready);

  a_mgmt_valid_held :
  assert property (disable iff (!rst_n) minj.ready |-> minj.valid);

  a_mgmt_flit_stable :
  assert property (disable iff (!rst_n) minj.valid && !minj.ready |=> minj.valid && $stable(
      minj.flit
  ));

  a_hold_blocks :
  assert property (disable iff (!rst_n) hold_q |-> !inj_tready);

  a_token_holds :
  assert property (disable iff (!rst_n) token_fire |=> !inj_tready);

  logic vc0_write;
  logic vc2_write;

  assign vc0_write = link.valid && (link.vc == VcWidth'(Vc0));
  assign vc2_write = link.valid && (link.vc == VcWidth'(Vc2));

  a_write_vc :
  assert property (disable iff (!rst_n) link.valid |-> vc0_write || vc2_write);

  a_vc0_credit :
  assert property (disable iff (!rst_n) vc0_write |-> vc0_credits_q != '0);

  a_vc2_credit :
  assert property (disable iff (!rst_n) vc2_write |-> vc2_credits_q != '0);

  a_credit_bound :
  assert property (disable iff (!rst_n) 32'(vc0_credits_q) <= SlotsPerVc &&
      32'(vc2_credits_q) <= SlotsPerVc);

  // Ejection queue
  a_ej_bound :
  assert property (disable iff (!rst_n) 32'(ej_cnt_q) <= EjDepth);

  a_ej_push_room :
  assert property (disable iff (!rst_n) ej.push_valid || tok.valid[PortLocal] |-> ej.room);

  a_ej_one_push :
  assert property (disable iff (!rst_n) !(ej.push_valid && tok.valid[PortLocal]));

  a_ej_stable :
  assert property (disable iff (!rst_n) ej_tvalid && !ej_tready |=> ej_tvalid && $stable(ej_tdata));

  a_marker_hides_head :
  assert property (disable iff (!rst_n) (ej_cnt_q != '0) && ej_marker_q[0] |-> !ej_tvalid);

  a_release_pulse :
  assert property (disable iff (!rst_n) release_strobe |=> !release_strobe);

endmodule

bind fa_local_port fa_local_port_chk #(.SlotsPerVc(SlotsPerVc)) u_local_port_chk (.*);

// verilator coverage_on
