// Local port of the router
//
// Accepted core beats are stamped, checked and written straight into the local
// input on VC0. Management flits take the slot write of a cycle that we
// reserve one cycle ahead, and inj_tready is low in that cycle. Spikes for this
// tile and release markers share a 4-entry ejection queue whose head drives
// the AXI4-Stream master or, for a marker, the release strobe.

module fa_local_port
  import fa_pkg::*;
#(
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
    // verilator lint_on VARHIDDEN
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The local port uses the enable and the tile coordinates only
    input  cfg_t                                 cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                 inj_tvalid,
    output logic                                 inj_tready,
    input  logic                 [FlitWidth-1:0] inj_tdata,
    output logic                                 ej_tvalid,
    input  logic                                 ej_tready,
    output logic                 [FlitWidth-1:0] ej_tdata,
    output logic                                 release_strobe,
    output logic                                 release_parity,
           fa_link_if.tx                         link,
           fa_inj_if.eject                       minj,
           fa_ej_if.eject                        ej,
           fa_tok_if.eject                       tok,
           fa_flush_csr_if.eject                 csr,
    output err_inc_t                             err
);

  localparam int unsigned EjDepth = 4;
  localparam int unsigned EjCntWidth = $clog2(EjDepth + 1);

  // Injection checks
  spike_flit_t beat;
  spike_flit_t beat_stamped;
  logic        inj_tready_q;
  logic        inj_parity_q;
  logic        inj_fire;
  logic        beat_type_ok;
  logic        beat_parity_ok;
  logic        beat_write;
  logic        token_fire;

  assign beat           = spike_flit_t'(inj_tdata);
  assign inj_fire       = inj_tvalid && inj_tready_q;
  assign beat_type_ok   = (beat.ftype == FlitSpike) || (beat.ftype == FlitToken);
  assign beat_parity_ok = (beat.parity == inj_parity_q);
  assign beat_write     = inj_fire && beat_type_ok && beat_parity_ok;
  assign token_fire     = beat_write && (beat.ftype == FlitToken);

  always_comb begin
    beat_stamped       = beat;
    beat_stamped.src_x = cfg.my_x;
    beat_stamped.src_y = cfg.my_y;
  end

  // Slot write toward the local input
  logic mgmt_slot_q;
  logic mgmt_slot_d;
  logic vc0_write;
  logic vc2_write;

  assign vc0_write = beat_write && !mgmt_slot_q;
  assign vc2_write = mgmt_slot_q && minj.valid;

  assign link.valid = vc0_write || vc2_write;
  assign link.vc    = mgmt_slot_q ? VcWidth'(Vc2) : VcWidth'(Vc0);
  assign link.flit  = mgmt_slot_q ? minj.flit : beat_stamped;

  assign minj.ready = mgmt_slot_q;

  // Credits of the local input
  logic [CreditWidth-1:0] vc0_credits_q;
  logic [CreditWidth-1:0] vc2_credits_q;
  logic [CreditWidth-1:0] vc0_credits_d;
  logic [CreditWidth-1:0] vc2_credits_d;

  assign vc0_credits_d = vc0_credits_q - CreditWidth'(vc0_write) + CreditWidth'(link.credit[Vc0]);
  assign vc2_credits_d = vc2_credits_q - CreditWidth'(vc2_write) + CreditWidth'(link.credit[Vc2]);

  // The cycle right after a management write is never reserved, because fa_mgmt
  // still shows the written flit on minj.valid in the handshake cycle.
  assign mgmt_slot_d   = minj.valid && !mgmt_slot_q && (vc2_credits_d != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vc0_credits_q <= CreditWidth'(SlotsPerVc);
      vc2_credits_q <= CreditWidth'(SlotsPerVc);
      mgmt_slot_q   <= 1'b0;
    end else begin
      vc0_credits_q <= vc0_credits_d;
      vc2_credits_q <= vc2_credits_d;
      mgmt_slot_q   <= mgmt_slot_d;
    end
  end

  // Injection parity and release hold
  logic hold_q;
  logic hold_d;
  logic hold_parity_q;
  logic hold_parity_d;
  logic inj_parity_d;
  logic release_strobe_q;
  logic release_parity_q;

  always_comb begin
    inj_parity_d  = inj_parity_q;
    hold_d        = hold_q;
    hold_parity_d = hold_parity_q;
    if (csr.wr_valid) begin
      inj_parity_d = csr.wr_parity;
      hold_d       = 1'b0;
    end else if (token_fire) begin
      inj_parity_d  = !inj_parity_q;
      hold_d        = 1'b1;
      hold_parity_d = beat.parity;
    end else if (release_strobe_q && (release_parity_q == hold_parity_q)) begin
      hold_d = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_parity_q  <= 1'b0;
      hold_q        <= 1'b0;
      hold_parity_q <= 1'b0;
      inj_tready_q  <= 1'b0;
    end else begin
      inj_parity_q  <= inj_parity_d;
      hold_q        <= hold_d;
      hold_parity_q <= hold_parity_d;
      inj_tready_q  <= cfg.enable && (vc0_credits_d != '0) && !mgmt_slot_d && !hold_d;
    end
  end

  assign inj_tready     = inj_tready_q;
  assign csr.inj_hold   = hold_q;
  assign csr.inj_parity = inj_parity_q;

  // Ejection queue, entry 0 is the head
  logic        [EjCntWidth-1:0] ej_cnt_q;
  logic        [EjCntWidth-1:0] ej_cnt_d;
  logic        [   EjDepth-1:0] ej_marker_q;
  logic        [   EjDepth-1:0] ej_marker_d;
  spike_flit_t                  ej_flit_q   [EjDepth];
  spike_flit_t                  ej_flit_d   [EjDepth];
  logic                         ej_tvalid_q;
  logic                         ej_push;
  logic                         ej_pop;
  logic                         head_marker;
  logic        [EjCntWidth-1:0] ej_wr_pos;
  spike_flit_t                  push_flit;

  assign ej.room = (ej_cnt_q < EjCntWidth'(EjDepth));

  // A marker carries its parity in the spike parity field
  always_comb begin
    push_flit = spike_flit_t'(ej.push_flit);
    if (tok.valid[PortLocal]) begin
      push_flit        = '0;
      push_flit.ftype  = FlitToken;
      push_flit.parity = tok.parity;
    end
  end

  // Two markers in a row are spaced by a cycle, so every strobe is a pulse
  assign ej_push     = ej.push_valid || tok.valid[PortLocal];
  assign head_marker = (ej_cnt_q != '0) && ej_marker_q[0] && !release_strobe_q;
  assign ej_pop      = (ej_tvalid_q && ej_tready) || head_marker;
  assign ej_wr_pos   = ej_cnt_q - EjCntWidth'(ej_pop);
  assign ej_cnt_d    = ej_cnt_q + EjCntWidth'(ej_push) - EjCntWidth'(ej_pop);

  always_comb begin
    for (int pos = 0; pos < EjDepth; pos++) begin
      ej_marker_d[pos] = ej_marker_q[pos];
      ej_flit_d[pos]   = ej_flit_q[pos];
      if (ej_pop && (pos < EjDepth - 1)) begin
        ej_marker_d[pos] = ej_marker_q[pos+1];
        ej_flit_d[pos]   = ej_flit_q[pos+1];
      end
      if (ej_push && (ej_wr_pos == EjCntWidth'(pos))) begin
        ej_marker_d[pos] = tok.valid[PortLocal];
        ej_flit_d[pos]   = push_flit;
      end
    end
  end

  always_ff @(posedge clk) begin
    ej_flit_q <= ej_flit_d;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ej_cnt_q         <= '0;
      ej_marker_q      <= '0;
      ej_tvalid_q      <= 1'b0;
      release_strobe_q <= 1'b0;
      release_parity_q <= 1'b0;
    end else begin
      ej_cnt_q         <= ej_cnt_d;
      ej_marker_q      <= ej_marker_d;
      ej_tvalid_q      <= (ej_cnt_d != '0) && !ej_marker_d[0];
      release_strobe_q <= head_marker;
      if (head_marker) release_parity_q <= ej_flit_q[0].parity;
    end
  end

  assign ej_tvalid      = ej_tvalid_q;
  assign ej_tdata       = ej_flit_q[0];
  assign release_strobe = release_strobe_q;
  assign release_parity = release_parity_q;

  // Error counts
  err_inc_t err_d;
  err_inc_t err_q;

  always_comb begin
    err_d               = '0;
    err_d[ErrBadType]   = ErrIncWidth'(inj_fire && !beat_type_ok);
    err_d[ErrInjParity] = ErrIncWidth'(inj_fire && beat_type_ok && !beat_parity_ok);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q <= err_d;
    end
  end

  assign err = err_q;

endmodule
