// Timestep flush. We keep a token flag per input channel and parity, and send the
// token of the current parity on each live output channel once every channel it
// depends on has its flag, no spike of that parity still waits for it and it has a
// credit. The release goes to the ejection queue the same way, and once every live
// output channel and the release have sent, the flags of that parity clear and the
// parity flips.

module fa_flush_unit
  import fa_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  cfg_t                 cfg,
           fa_flush_src_if.flush flush_src[NumPorts],
           fa_out_if.flush       out      [NumTorus],
           fa_ej_if.flush        ej,
           fa_tok_if.flush       tok,
           fa_flush_csr_if.flush csr,
    output err_inc_t             err
);

  typedef logic [NumFlushChans-1:0] chan_vec_t;
  typedef logic [1:0][NumPorts-1:0][1:0] pend_t;

  localparam chan_vec_t LocalMask = chan_vec_t'(1) << FlushLocalChan;

  // Interface copies
  logic      [NumPorts-1:0]                    src_tok_valid;
  logic      [NumPorts-1:0]                    src_tok_vc1;
  logic      [NumPorts-1:0]                    src_tok_parity;
  logic      [NumPorts-1:0]                    src_empty;
  pend_t                                       src_pend       [     NumPorts];
  logic      [NumTorus-1:0][              1:0] cred_avail;
  logic                                        ej_room;
  logic                                        wr_valid;
  logic                                        wr_parity;

  logic                                        parity_q;
  logic      [         1:0][NumFlushChans-1:0] flags_q;
  chan_vec_t                                   sent_q;
  chan_vec_t                                   live_q;
  chan_vec_t                                   dep_q          [NumFlushChans];

  chan_vec_t                                   live;
  chan_vec_t                                   dep            [NumFlushChans];

  logic      [         1:0][NumFlushChans-1:0] arrive;
  logic      [         1:0][NumFlushChans-1:0] repeat_tok;
  logic      [         1:0][NumFlushChans-1:0] flags_d;
  chan_vec_t                                   flags_cur;
  // verilator lint_off UNUSEDSIGNAL
  // The local output has no VC1, so its bit of the summary is never read
  pend_t                                       pend_any;
  // verilator lint_on UNUSEDSIGNAL
  chan_vec_t                                   waiting;
  chan_vec_t                                   room;
  chan_vec_t                                   deps_met;
  chan_vec_t                                   ready;
  chan_vec_t                                   emit;
  logic                                        retire;

  for (genvar i = 0; i < NumPorts; i++) begin : g_src
    assign src_tok_valid[i]  = flush_src[i].tok_valid;
    assign src_tok_vc1[i]    = flush_src[i].tok_vc1;
    assign src_tok_parity[i] = flush_src[i].tok_parity;
    assign src_empty[i]      = flush_src[i].empty;
    assign src_pend[i]       = flush_src[i].pend_spike;
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    assign cred_avail[o] = out[o].cred_avail[Vc1:Vc0];
  end

  assign ej_room   = ej.room;
  assign wr_valid  = csr.wr_valid;
  assign wr_parity = csr.wr_parity;

  // Live channels and dependency masks
  for (genvar port = 0; port < NumTorus; port++) begin : g_live
    assign live[port*2+Vc0] = cfg.port_en[port] && !is_dateline(cfg, PortWidth'(port));
    assign live[port*2+Vc1] = cfg.port_en[port];
  end
  assign live[FlushLocalChan] = 1'b1;

  for (genvar out_port = 0; out_port < NumTorus; out_port++) begin : g_dep_out
    logic out_dateline;

    assign out_dateline = is_dateline(cfg, PortWidth'(out_port));

    for (genvar out_vc = 0; out_vc < 2; out_vc++) begin : g_dep_out_vc
      for (genvar in_port = 0; in_port < NumTorus; in_port++) begin : g_dep_in
        for (genvar in_vc = 0; in_vc < 2; in_vc++) begin : g_dep_in_vc
          // verilator lint_off UNUSEDSIGNAL
          // Only legality and the output VC matter here
          branch_t rule;
          // verilator lint_on UNUSEDSIGNAL

          assign rule = spike_branch(
              PortWidth'(in_port), in_vc == Vc1, PortWidth'(out_port), out_dateline
          );
          assign dep[out_port*2+out_vc][in_port*2+in_vc] = live[in_port*2+in_vc] &&
              rule.legal && (rule.vc1 == (out_vc == Vc1));
        end
      end
      assign dep[out_port*2+out_vc][FlushLocalChan] = 1'b1;
    end
  end
  assign dep[FlushLocalChan] = live;

  // Reset to the masks of a router with every torus port disabled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= LocalMask;
      for (int chan = 0; chan < NumFlushChans; chan++) begin
        dep_q[chan] <= LocalMask;
      end
    end else begin
      live_q <= live;
      dep_q  <= dep;
    end
  end

  // Token arrivals
  always_comb begin
    arrive = '0;
    for (int i = 0; i < NumTorus; i++) begin
      arrive[src_tok_parity[i]][i*2+int'(src_tok_vc1[i])] = src_tok_valid[i];
    end
    arrive[src_tok_parity[PortLocal]][FlushLocalChan] = src_tok_valid[PortLocal];
  end

  assign repeat_tok = arrive & flags_q;

  always_comb begin
    err                 = '0;
    err[ErrTokenRepeat] = ErrIncWidth'($countones(repeat_tok));
  end

  // Waiting spikes of the current parity
  always_comb begin
    pend_any = '0;
    for (int i = 0; i < NumPorts; i++) begin
      pend_any = pend_any | src_pend[i];
    end
  end

  always_comb begin
    for (int port = 0; port < NumTorus; port++) begin
      for (int vc = 0; vc < 2; vc++) begin
        waiting[port*2+vc] = pend_any[parity_q][port][vc];
        room[port*2+vc]    = cred_avail[port][vc];
      end
    end
    waiting[FlushLocalChan] = pend_any[parity_q][PortLocal][0];
    room[FlushLocalChan]    = ej_room;
  end

  // Emission
  assign flags_cur = flags_q[parity_q];

  always_comb begin
    for (int chan = 0; chan < NumFlushChans; chan++) begin
      deps_met[chan] = &(flags_cur | ~dep_q[chan]);
    end
  end

  // Nothing is sent while a parity write is applied, because the write clears the
  // sent marks and the token would be lost from the count.
  assign ready = live_q & ~sent_q & deps_met & ~waiting & room & {NumFlushChans{!wr_valid}};

  always_comb begin
    emit = ready;
    for (int port = 0; port < NumTorus; port++) begin
      emit[port*2+1] = ready[port*2+1] && !ready[port*2];
    end
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_tok
    assign tok.valid[o] = emit[o*2] || emit[o*2+1];
    assign tok.vc1[o]   = emit[o*2+1];
  end
  assign tok.valid[PortLocal] = emit[FlushLocalChan];
  assign tok.parity = parity_q;

  // Retire on the registered marks
  assign retire = &(sent_q | ~live_q);

  always_comb begin
    flags_d = flags_q | arrive;
    if (retire) begin
      flags_d[parity_q] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
      flags_q  <= '0;
      sent_q   <= '0;
    end else if (wr_valid) begin
      parity_q <= wr_parity;
      flags_q  <= '0;
      sent_q   <= '0;
    end else begin
      parity_q <= parity_q ^ retire;
      flags_q  <= flags_d;
      sent_q   <= retire ? '0 : (sent_q | emit);
    end
  end

  // Status
  assign csr.cur_parity   = parity_q;
  assign csr.flags        = flags_q;
  assign csr.sent         = sent_q;
  assign csr.router_empty = &src_empty;

endmodule
