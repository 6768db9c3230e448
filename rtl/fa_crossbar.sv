// Multicast crossbar from the selected slot of every input to the outputs

module fa_crossbar
  import fa_pkg::*;
(
    fa_xbar_if.xbar xbar,
    fa_slot_if.xbar slot[NumPorts],
    fa_out_if.xbar  out [NumTorus],
    fa_ej_if.xbar   ej,
    fa_mq_if.xbar   mq
);

  logic [FlitWidth-1:0] sel_flit    [NumPorts];
  logic [FlitWidth-1:0] flit        [NumPorts];
  logic                 local_spike;

  for (genvar i = 0; i < NumPorts; i++) begin : g_in
    assign sel_flit[i] = slot[i].sel_flit;
  end

  // Source select, one AND-OR tree per bit
  for (genvar o = 0; o < NumPorts; o++) begin : g_select
    logic [NumPorts-1:0] source;

    for (genvar i = 0; i < NumPorts; i++) begin : g_in
      assign source[i] = (xbar.src[o] == PortWidth'(i));
    end

    always_comb begin
      logic [NumPorts-1:0] column;
      for (int b = 0; b < FlitWidth; b++) begin
        for (int i = 0; i < NumPorts; i++) begin
          column[i] = sel_flit[i][b];
        end
        flit[o][b] = |(source & column);
      end
    end
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    assign out[o].send_valid = xbar.valid[o];
    assign out[o].send_vc    = xbar.vc[o];
    assign out[o].send_flit  = flit[o];
  end

  // Local output: spikes to the ejection queue, management flits to the management unit
  assign local_spike   = (flit[PortLocal][FlitWidth-1-:3] == FlitSpike);
  assign ej.push_valid = xbar.valid[PortLocal] && local_spike;
  assign ej.push_flit  = flit[PortLocal];
  assign mq.push_valid = xbar.valid[PortLocal] && !local_spike;
  assign mq.push_flit  = flit[PortLocal];

endmodule
