// Assertions for fa_flush_unit. We keep our own copy of the flags and sent marks,

// verilator coverage_off
// and derive the channel rules from the branch table rather than from the unit's masks.

module fa_flush_unit_chk
  import fa_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input cfg_t                                             cfg,
    input logic [     NumPorts-1:0]                         src_tok_valid,
    input logic [     NumPorts-1:0]                         src_tok_vc1,
    input logic [     NumPorts-1:0]                         src_tok_parity,
    input logic [     NumPorts-1:0]                         src_empty,
    input logic [              1:0][     NumPorts-1:0][1:0] src_pend      [NumPorts],
    input logic [     NumTorus-1:0][              1:0]      cred_avail,
    input logic                                             ej_room,
    input logic                                             wr_valid,
    input logic                                             wr_parity,
    input logic                                             parity_q,
    input logic [              1:0][NumFlushChans-1:0]      flags_q,
    input logic [NumFlushChans-1:0]                         sent_q,
    input logic [NumFlushChans-1:0]                         emit,
    input logic [     NumPorts-1:0]                         tok_valid,
    input logic [     NumTorus-1:0]                         tok_vc1,
    input logic                                             tok_parity,
    input logic                                             router_empty,
    input logic [  ErrIncWidth-1:0]                         repeat_count
);

  typedef logic [NumFlushChans-1:0] chan_vec_t;

  default clocking cb @(posedge clk);
  endclocking

  // Rules follow the configuration of the previous cycle, as in the unit
  cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg;
    end
  end

  // Branch table, written out per case
  function automatic logic feeds(input int in_port, input int in_vc, input int out_port,
                                 input int out_vc);
    logic dateline;
    logic straight;
    logic vc1;
    dateline = is_dateline(cfg_q, PortWidth'(out_port));
    straight = (out_port == int'(opposite_port(PortWidth'(in_port))));
    if (in_port == out_port) return 1'b0;
    if (is_y_port(PortWidth'(in_port)) && is_x_port(PortWidth'(out_port))) return 1'b0;
    if (straight && (in_vc == 1) && dateline) return 1'b0;
    vc1 = dateline || (straight && (in_vc == 1));
    return vc1 == (out_vc == 1);
  endfunction

  chan_vec_t live;
  chan_vec_t need [NumFlushChans];

  always_comb begin
    live = '0;
    live[FlushLocalChan] = 1'b1;
    for (int port = 0; port < NumTorus; port++) begin
      live[2*port+1] = cfg_q.port_en[port];
      live[2*port]   = cfg_q.port_en[port] && !is_dateline(cfg_q, PortWidth'(port));
    end
    for (int out_chan = 0; out_chan < NumSpikeChans; out_chan++) begin
      need[out_chan] = '0;
      need[out_chan][FlushLocalChan] = 1'b1;
      for (int in_chan = 0; in_chan < NumSpikeChans; in_chan++) begin
        need[out_chan][in_chan] = live[in_chan] &&
            feeds(in_chan / 2, in_chan % 2, out_chan / 2, out_chan % 2);
      end
    end
    need[FlushLocalChan] = live;
  end

  // Reference flags and sent marks
  logic      [1:0][NumFlushChans-1:0] arrive;
  logic      [1:0][NumFlushChans-1:0] flags_m;
  chan_vec_t                          sent_m;
  logic                               all_sent;

  always_comb begin
    arrive = '0;
    for (int port = 0; port < NumTorus; port++) begin
      if (src_tok_valid[port]) begin
        arrive[src_tok_parity[port]][2*port+(src_tok_vc1[port]?1 : 0)] = 1'b1;
      end
    end
    if (src_tok_valid[PortLocal]) begin
      arrive[src_tok_parity[PortLocal]][FlushLocalChan] = 1'b1;
    end
  end

  assign all_sent = ((sent_m | ~live) == '1);

  always_ff @(posedge clk) begin
    if (!rst_n || wr_valid) begin
      flags_m <= '0;
      sent_m  <= '0;
    end else begin
      flags_m <= flags_m | arrive;
      sent_m  <= sent_m | emit;
      if (all_sent) begin
        flags_m[parity_q] <= '0;
        sent_m            <= '0;
      end
    end
  end

  // Channels that must send in this cycle
  logic      [1:0][NumPorts-1:0][1:0] waiting;
  chan_vec_t                          room;
  chan_vec_t                          met;
  chan_vec_t                          ready;

  always_comb begin
    waiting = '0;
    for (int i = 0; i < NumPorts; i++) begin
      waiting = waiting | src_pend[i];
    end
    for (int chan = 0; chan < NumSpikeChans; chan++) begin
      room[chan] = cred_avail[chan/2][chan%2];
    end
    room[FlushLocalChan] = ej_room;
    for (int chan = 0; chan < NumFlushChans; chan++) begin
      met[chan] = ((flags_m[parity_q] | ~need[chan]) == '1);
    end
    for (int chan = 0; chan < NumSpikeChans; chan++) begin
      ready[chan] = live[chan] && !sent_m[chan] && met[chan] &&
          !waiting[parity_q][chan/2][chan%2] && room[chan] && !wr_valid;
    end
    ready[FlushLocalChan] = !sent_m[FlushLocalChan] && met[FlushLocalChan] &&
        !waiting[parity_q][PortLocal][0] && ej_room && !wr_valid;
  end

  // State against the reference
  a_flags :
  assert property (disable iff (!rst_n) flags_q == flags_m);

  a_sent :
  assert property (disable iff (!rst_n) sent_q == sent_m);

  a_repeat_count :
  assert property (disable iff (!rst_n) 32'(repeat_count) == $countones(arrive & flags_m));

  a_empty :
  assert property (disable iff (!rst_n) router_empty == (src_empty == '1));

  a_reset_state :
  assert property (!rst_n |=> !parity_q && (flags_q == '0) && (sent_q == '0));

  // Parity
  a_token_parity :
  assert property (disable iff (!rst_n) (tok_valid != '0) |-> tok_parity == parity_q);

  a_parity_hold :
  assert property (disable iff (!rst_n) !wr_valid && !all_sent |=> $stable(parity_q));

  a_parity_retire :
  assert property (disable iff (!rst_n) !wr_valid && all_sent |=> parity_q != $past(parity_q));

  a_parity_load :
  assert property (disable iff (!rst_n) wr_valid |=> parity_q == $past(wr_parity));

  a_write_quiet :
  assert property (disable iff (!rst_n) wr_valid |-> tok_valid == '0);

  // Torus tokens
  for (genvar o = 0; o < NumTorus; o++) begin : g_port
    logic [1:0] port_ready;
    logic       vc;

    assign port_ready = ready[2*o+:2];
    assign vc         = tok_vc1[o];

    a_one_per_port :
    assert property (disable iff (!rst_n) !(emit[2*o] && emit[2*o+1]));

    a_valid_matches :
    assert property (disable iff (!rst_n) tok_valid[o] == (emit[2*o] || emit[2*o+1]));

    a_credit :
    assert property (disable iff (!rst_n) tok_valid[o] |-> cred_avail[o][vc]);

    a_live :
    assert property (disable iff (!rst_n) tok_valid[o] |-> live[2*o+int'(vc)]);

    a_once :
    assert property (disable iff (!rst_n) tok_valid[o] |-> !sent_m[2*o+int'(vc)]);

    a_no_waiting_spike :
    assert property (disable iff (!rst_n) tok_valid[o] |-> !waiting[tok_parity][o][vc]);

    a_deps :
    assert property (disable iff (!rst_n)
        tok_valid[o] |-> ((flags_m[tok_parity] | ~need[2*o+int'(vc)]) == '1));

    a_vc0_first :
    assert property (disable iff (!rst_n) tok_valid[o] && vc |-> !port_ready[0]);

    a_sends_when_ready :
    assert property (disable iff (!rst_n) (port_ready != '0) |-> tok_valid[o]);
  end

  // Release
  a_release_room :
  assert property (disable iff (!rst_n) tok_valid[PortLocal] |-> ej_room);

  a_release_once :
  assert property (disable iff (!rst_n) tok_valid[PortLocal] |-> !sent_m[FlushLocalChan]);

  a_release_no_waiting_spike :
  assert property (disable iff (!rst_n)
      tok_valid[PortLocal] |-> !waiting[tok_parity][PortLocal][0]);

  a_release_deps :
  assert property (disable iff (!rst_n)
      tok_valid[PortLocal] |-> ((flags_m[tok_parity] | ~need[FlushLocalChan]) == '1));

  a_release_when_ready :
  assert property (disable iff (!rst_n) ready[FlushLocalChan] |-> tok_valid[PortLocal]);

endmodule

bind fa_flush_unit fa_flush_unit_chk u_flush_unit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg           (cfg),
    .src_tok_valid (src_tok_valid),
    .src_tok_vc1   (src_tok_vc1),
    .src_tok_parity(src_tok_parity),
    .src_empty     (src_empty),
    .src_pend      (src_pend),
    .cred_avail    (cred_avail),
    .ej_room       (ej_room),
    .wr_valid      (wr_valid),
    .wr_parity     (wr_parity),
    .parity_q      (parity_q),
    .flags_q       (flags_q),
    .sent_q        (sent_q),
    .emit          (emit),
    .tok_valid     (tok.valid),
    .tok_vc1       (tok.vc1),
    .tok_parity    (tok.parity),
    .router_empty  (csr.router_empty),
    .repeat_count  (err[ErrTokenRepeat])
);

// verilator coverage_on
