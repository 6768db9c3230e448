// Output port with flat ports, for layout on its own

module fa_output_port_flat
  import fa_pkg::*;
#(
    parameter int unsigned PortId = PortEast
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     cfg,
    output logic     [   NumVcs-1:0] out_cred_avail,
    output logic                     out_cred_nonmark,
    output logic                     out_mark_last,
    input  logic                     out_enter_wait,
    input  logic                     out_send_valid,
    input  logic     [  VcWidth-1:0] out_send_vc,
    input  logic     [FlitWidth-1:0] out_send_flit,
    input  logic     [ NumPorts-1:0] tok_valid,
    input  logic     [ NumTorus-1:0] tok_vc1,
    input  logic                     tok_parity,
    output logic                     link_valid,
    output logic     [  VcWidth-1:0] link_vc,
    output logic     [FlitWidth-1:0] link_flit,
    input  logic     [   NumVcs-1:0] link_credit,
    input  logic                     link_bubble,
    output logic                     link_mark_ack,
    input  logic                     link_mark_req,
    output logic                     up_mark_req,
    input  logic                     up_mark_ack,
    output err_inc_t                 err
);

  fa_out_if out ();
  fa_tok_if tok ();
  fa_link_if link ();
  fa_link_if up ();

  assign out_cred_avail   = out.cred_avail;
  assign out_cred_nonmark = out.cred_nonmark;
  assign out_mark_last    = out.mark_last;
  assign out.enter_wait   = out_enter_wait;
  assign out.send_valid   = out_send_valid;
  assign out.send_vc      = out_send_vc;
  assign out.send_flit    = out_send_flit;

  assign tok.valid        = tok_valid;
  assign tok.vc1          = tok_vc1;
  assign tok.parity       = tok_parity;

  assign link_valid       = link.valid;
  assign link_vc          = link.vc;
  assign link_flit        = link.flit;
  assign link.credit      = link_credit;
  assign link.bubble      = link_bubble;
  assign link_mark_ack    = link.mark_ack;
  assign link.mark_req    = link_mark_req;
  assign up_mark_req      = up.mark_req;
  assign up.mark_ack      = up_mark_ack;

  fa_output_port #(
      .PortId(PortId)
  ) u_output_port (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .out  (out),
      .tok  (tok),
      .link (link),
      .up   (up),
      .err  (err)
  );

endmodule
