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
    output err_inc_t                 err
);

  fa_out_if out ();
  fa_tok_if tok ();
  fa_link_if link ();

  assign out_cred_avail   = out.cred_avail;
  assign out_cred_nonmark = out.cred_nonmark;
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

  fa_output_port #(
      .PortId(PortId)
  ) u_output_port (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .out  (out),
      .tok  (tok),
      .link (link),
      .err  (err)
  );

endmodule
