// Output slice: the allocator's output stage for one torus output, its
// crossbar column and the output port. Cycle 2 of the hop enters it from the
// input slices' nomination registers and slot memory read ports.

module fa_output_slice
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input  logic             clk,
    input  logic             rst_n,
    input  cfg_t             cfg,
           fa_nom_if.alloc   nom  [NumPorts],
           fa_grant_if.alloc grant,
           fa_out_if.slice   out,
           fa_tok_if.port    tok,
           fa_link_if.tx     link,
           fa_link_if.up     up,
    output err_inc_t         err
);

  // The output port and the output stage share these, and a kept slice
  // boundary takes only a modport, so they are local instances
  fa_out_if out_local ();
  fa_tok_if tok_local ();

  assign out.cred_avail   = out_local.cred_avail;
  assign out.cred_nonmark = out_local.cred_nonmark;
  assign out.mark_last    = out_local.mark_last;

  assign tok_local.valid  = tok.valid;
  assign tok_local.vc1    = tok.vc1;
  assign tok_local.parity = tok.parity;

  fa_alloc_out #(
      .PortId    (PortId),
      .SlotsPerVc(SlotsPerVc)
  ) u_alloc_out (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .nom  (nom),
      .grant(grant),
      .out  (out_local),
      .tok  (tok_local)
  );

  fa_output_port #(
      .PortId(PortId)
  ) u_output_port (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .out  (out_local),
      .tok  (tok_local),
      .link (link),
      .up   (up),
      .err  (err)
  );

endmodule
