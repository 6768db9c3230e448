// Output slice with flat ports, for layout on its own

module fa_output_slice_flat
  import fa_pkg::*;
#(
    parameter int unsigned PortId = PortEast
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic [NumPorts-1:0][NumBanks-1:0]                             nom_valid,
    input logic [NumPorts-1:0][NumBanks-1:0][SlotWidth-1:0]              nom_slot,
    input logic [NumPorts-1:0][NumBanks-1:0][ NumPorts-1:0]              nom_branch,
    input logic [NumPorts-1:0][NumBanks-1:0][ NumTorus-1:0][VcWidth-1:0] nom_vc,
    input logic [NumPorts-1:0][NumBanks-1:0][  VcWidth-1:0]              nom_pool,
    input logic [NumPorts-1:0][NumBanks-1:0]                             nom_resp,
    input logic [NumPorts-1:0][NumBanks-1:0][ NumPorts-1:0]              nom_held,
    input logic [NumPorts-1:0][NumBanks-1:0][FlitWidth-1:0]              nom_flit,
    input logic [NumPorts-1:0][NumPorts-1:0]                             nom_vc2_wait,

    output logic [NumPorts-1:0] grant_grant,
    output logic                grant_mark,
    output logic [NumPorts-1:0][NumBanks-1:0][Vc1:Vc0] grant_keep,
    output logic [  NumVcs-1:0] out_cred_avail,
    output logic                out_cred_nonmark,
    output logic                out_mark_last,
    input  logic [NumPorts-1:0] tok_valid,
    input  logic [NumTorus-1:0] tok_vc1,
    input  logic                tok_parity,

    output logic                 link_valid,
    output logic [  VcWidth-1:0] link_vc,
    output logic [FlitWidth-1:0] link_flit,
    input  logic [   NumVcs-1:0] link_credit,
    input  logic                 link_bubble,
    output logic                 link_mark_ack,
    input  logic                 link_mark_req,
    output logic                 up_mark_req,
    input  logic                 up_mark_ack,

    output err_inc_t err
);

  fa_nom_if nom[NumPorts] ();
  fa_grant_if grant ();
  fa_out_if out ();
  fa_tok_if tok ();
  fa_link_if link ();
  fa_link_if up ();

  for (genvar port = 0; port < NumPorts; port++) begin : g_nom
    assign nom[port].valid    = nom_valid[port];
    assign nom[port].slot     = nom_slot[port];
    assign nom[port].branch   = nom_branch[port];
    assign nom[port].vc       = nom_vc[port];
    assign nom[port].pool     = nom_pool[port];
    assign nom[port].resp     = nom_resp[port];
    assign nom[port].held     = nom_held[port];
    assign nom[port].flit     = nom_flit[port];
    assign nom[port].vc2_wait = nom_vc2_wait[port];
  end

  assign grant_grant      = grant.grant;
  assign grant_mark       = grant.mark;
  assign grant_keep       = grant.keep;
  assign out_cred_avail   = out.cred_avail;
  assign out_cred_nonmark = out.cred_nonmark;
  assign out_mark_last    = out.mark_last;
  assign tok.valid        = tok_valid;
  assign tok.vc1          = tok_vc1;
  assign tok.parity       = tok_parity;

  assign link_valid       = link.valid;
  assign link_vc          = link.vc;
  assign link_flit        = link.flit;
  assign link_mark_ack    = link.mark_ack;
  assign link.credit      = link_credit;
  assign link.bubble      = link_bubble;
  assign link.mark_req    = link_mark_req;
  assign up_mark_req      = up.mark_req;
  assign up.mark_ack      = up_mark_ack;

  fa_output_slice #(
      .PortId(PortId)
  ) u_output_slice (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .nom  (nom),
      .grant(grant),
      .out  (out),
      .tok  (tok),
      .link (link),
      .up   (up),
      .err  (err)
  );

endmodule
