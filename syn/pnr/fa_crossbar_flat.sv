// Crossbar with flat ports, for layout on its own

module fa_crossbar_flat
  import fa_pkg::*;
(
    input  logic [ NumPorts-1:0]                xbar_valid,
    input  logic [ NumPorts-1:0][PortWidth-1:0] xbar_src,
    input  logic [ NumTorus-1:0][  VcWidth-1:0] xbar_vc,
    input  logic [ NumPorts-1:0][FlitWidth-1:0] slot_sel_flit,
    output logic [ NumTorus-1:0]                out_send_valid,
    output logic [ NumTorus-1:0][  VcWidth-1:0] out_send_vc,
    output logic [ NumTorus-1:0][FlitWidth-1:0] out_send_flit,
    output logic                                ej_push_valid,
    output logic [FlitWidth-1:0]                ej_push_flit,
    output logic                                mq_push_valid,
    output logic [FlitWidth-1:0]                mq_push_flit
);

  fa_xbar_if xbar ();
  fa_slot_if slot[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_ej_if ej ();
  fa_mq_if mq ();

  assign xbar.valid = xbar_valid;
  assign xbar.src   = xbar_src;
  assign xbar.vc    = xbar_vc;

  for (genvar port = 0; port < NumPorts; port++) begin : g_slot
    assign slot[port].sel_flit = slot_sel_flit[port];
  end

  for (genvar port = 0; port < NumTorus; port++) begin : g_out
    assign out_send_valid[port] = out[port].send_valid;
    assign out_send_vc[port]    = out[port].send_vc;
    assign out_send_flit[port]  = out[port].send_flit;
  end

  assign ej_push_valid = ej.push_valid;
  assign ej_push_flit  = ej.push_flit;
  assign mq_push_valid = mq.push_valid;
  assign mq_push_flit  = mq.push_flit;

  fa_crossbar u_crossbar (
      .xbar(xbar),
      .slot(slot),
      .out (out),
      .ej  (ej),
      .mq  (mq)
  );

endmodule
