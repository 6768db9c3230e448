// Allocator with flat ports, for layout on its own

module fa_mc_alloc_flat
  import fa_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic [NumPorts-1:0][ NumSlots-1:0][NumPorts-1:0] slot_pend,
    input  logic [NumPorts-1:0][ NumSlots-1:0][NumTorus-1:0] slot_vc1,
    input  logic [NumPorts-1:0]                              slot_vc2_resp,
    output logic [NumPorts-1:0]                              slot_sel_valid,
    output logic [NumPorts-1:0][SlotWidth-1:0]               slot_sel_slot,
    output logic [NumPorts-1:0][ NumPorts-1:0]               slot_depart,
    output logic [NumPorts-1:0]                              slot_bubble,
    input  logic [NumTorus-1:0][   NumVcs-1:0]               out_cred_avail,
    input  logic [NumTorus-1:0]                              out_cred_nonmark,
    input  logic [NumTorus-1:0]                              out_mark_last,
    output logic [NumTorus-1:0]                              out_enter_wait,
    input  logic                                             ej_room,
    input  logic                                             mq_room,
    input  logic [NumPorts-1:0]                              tok_valid,
    output logic [NumPorts-1:0]                              xbar_valid,
    output logic [NumPorts-1:0][PortWidth-1:0]               xbar_src,
    output logic [NumTorus-1:0][  VcWidth-1:0]               xbar_vc
);

  fa_slot_if slot[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_mq_if mq ();
  fa_tok_if tok ();
  fa_xbar_if xbar ();

  for (genvar port = 0; port < NumPorts; port++) begin : g_slot
    assign slot[port].pend      = slot_pend[port];
    assign slot[port].vc1       = slot_vc1[port];
    assign slot[port].vc2_resp  = slot_vc2_resp[port];
    assign slot_sel_valid[port] = slot[port].sel_valid;
    assign slot_sel_slot[port]  = slot[port].sel_slot;
    assign slot_depart[port]    = slot[port].depart;
    assign slot_bubble[port]    = slot[port].bubble;
  end

  for (genvar port = 0; port < NumTorus; port++) begin : g_out
    assign out[port].cred_avail   = out_cred_avail[port];
    assign out[port].cred_nonmark = out_cred_nonmark[port];
    assign out[port].mark_last    = out_mark_last[port];
    assign out_enter_wait[port]   = out[port].enter_wait;
  end

  assign ej.room    = ej_room;
  assign mq.room    = mq_room;
  assign tok.valid  = tok_valid;
  assign xbar_valid = xbar.valid;
  assign xbar_src   = xbar.src;
  assign xbar_vc    = xbar.vc;

  fa_mc_alloc u_mc_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .out  (out),
      .ej   (ej),
      .mq   (mq),
      .tok  (tok),
      .xbar (xbar)
  );

endmodule
