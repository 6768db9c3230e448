// Torus output port. The link register takes a flush token ahead of a crossbar
// flit. We hold one credit counter per VC and the ring's VC2 mark, load them when
// the port is enabled and keep them at zero while it is disabled. When the mark
// is our only VC2 credit and a flit waits to enter, we ask the upstream output of
// the ring to mark a credit of its own and drop ours on its acknowledgement.
// While entering flits still wait, the credit it frees stays reserved for them.

module fa_output_port
  import fa_pkg::*;
#(
    parameter int unsigned PortId = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    input  cfg_t          cfg,
           fa_out_if.port out,
           fa_tok_if.port tok,
           fa_link_if.tx  link,
           fa_link_if.up  up,
    output err_inc_t      err
);

  localparam int unsigned Upstream = int'(opposite_port(PortWidth'(PortId)));

  logic                                           enabled;
  logic                                           enabled_q;
  logic                                           live;
  logic        [CreditWidth-1:0]                  init_credits;
  logic                                           dateline;

  logic        [     NumVcs-1:0][CreditWidth-1:0] count;
  logic                                           mark;

  logic                                           token;
  spike_flit_t                                    token_flit;
  logic                                           send;
  logic        [    VcWidth-1:0]                  send_vc;
  logic        [  FlitWidth-1:0]                  send_flit;
  logic        [     NumVcs-1:0]                  spend;
  logic        [     NumVcs-1:0]                  overflow;
  logic        [     NumVcs-1:0]                  refill;
  logic                                           take_mark;
  logic                                           give_mark;
  logic        [CreditWidth-1:0]                  vc2_next;

  logic                                           up_live;
  logic                                           asking_q;
  logic                                           stale_q;
  logic                                           serving_q;
  logic                                           serving;
  logic                                           serve;
  logic                                           ask;
  logic                                           ack_due;
  logic                                           release_mark;
  logic                                           reserved_q;
  logic                                           hold;
  logic                                           ask_req_q;
  logic                                           link_ack;

  logic                                           link_valid;
  logic        [    VcWidth-1:0]                  link_vc;
  logic        [  FlitWidth-1:0]                  link_flit;

  assign enabled      = cfg.port_en[PortId];
  assign live         = enabled && enabled_q;
  assign init_credits = cfg.init_credits[PortId];
  assign dateline     = is_dateline(cfg, PortWidth'(PortId));
  assign up_live      = live && cfg.port_en[Upstream];

  // Credit state. A reserved credit is open to entering flits only, and a
  // credit promised to a request we serve is kept from them like the mark.
  for (genvar v = 0; v < NumVcs; v++) begin : g_avail
    if (v == Vc2) begin : g_vc2
      assign out.cred_avail[v] = count[v] > CreditWidth'(reserved_q);
    end else begin : g_spike
      assign out.cred_avail[v] = (count[v] != '0);
    end
  end
  assign out.cred_nonmark = reserved_q || ((count[Vc2] != '0) &&
      !((mark || serving_q) && count[Vc2] == CreditWidth'(1)));
  assign out.mark_last = mark && count[Vc2] == CreditWidth'(1) + CreditWidth'(reserved_q);

  // Link register source
  always_comb begin
    token_flit        = '0;
    token_flit.ftype  = FlitToken;
    token_flit.parity = tok.parity;
  end

  assign token = tok.valid[PortId];
  assign send  = token || out.send_valid;

  always_comb begin
    if (token) begin
      send_vc   = tok.vc1[PortId] ? VcWidth'(Vc1) : VcWidth'(Vc0);
      send_flit = token_flit;
    end else begin
      send_vc   = out.send_vc;
      send_flit = out.send_flit;
    end
  end

  // Credits spent and returned. A pulse that would exceed the initial credits is
  // dropped together with its bubble bit, so the mark never sits on an empty counter.
  always_comb begin
    for (int v = 0; v < NumVcs; v++) begin
      spend[v]    = send && (send_vc == VcWidth'(v));
      overflow[v] = live && link.credit[v] && (count[v] == init_credits);
      refill[v]   = live && link.credit[v] && !overflow[v];
    end
  end

  assign take_mark = spend[Vc2] && out.mark_last && !out.send_enter;
  assign give_mark = refill[Vc2] && link.bubble;
  assign vc2_next = count[Vc2] + CreditWidth'(refill[Vc2]) - CreditWidth'(spend[Vc2]);

  // Our own request stays out until the acknowledgement. If our mark was taken,
  // joined by a bubble or reused to serve meanwhile (stale), the acknowledgement
  // must not drop it, because in a ring of 2 the mark can come back to us.
  assign ask = up_live && out.enter_wait && mark && count[Vc2] == CreditWidth'(1) &&
      !asking_q && !serving && !take_mark;
  assign ack_due = up_live && up.mark_ack && asking_q && !stale_q;
  assign release_mark = ack_due && !take_mark && !give_mark;

  // Reservation for the entering flits other than the one granted now
  assign hold = live && out.enter_wait_other && (release_mark || (reserved_q && !out.send_enter));

  // Mark handoff. A request from downstream is served as soon as a VC2 credit
  // besides a reserved one is left after this cycle: we keep the mark if we
  // hold it, or mark that credit.
  assign serving = serving_q || (live && link.mark_req);
  assign serve = serving && vc2_next > CreditWidth'(hold);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_q  <= 1'b0;
      count      <= '0;
      mark       <= 1'b0;
      asking_q   <= 1'b0;
      stale_q    <= 1'b0;
      serving_q  <= 1'b0;
      reserved_q <= 1'b0;
    end else begin
      enabled_q <= enabled;
      if (!enabled) begin
        count      <= '0;
        mark       <= 1'b0;
        asking_q   <= 1'b0;
        stale_q    <= 1'b0;
        serving_q  <= 1'b0;
        reserved_q <= 1'b0;
      end else if (!enabled_q) begin
        count      <= {NumVcs{init_credits}};
        mark       <= dateline;
        asking_q   <= 1'b0;
        stale_q    <= 1'b0;
        serving_q  <= 1'b0;
        reserved_q <= 1'b0;
      end else begin
        for (int v = 0; v < NumVcs; v++) begin
          if (refill[v] && !spend[v]) begin
            count[v] <= count[v] + 1'b1;
          end else if (spend[v] && !refill[v]) begin
            count[v] <= count[v] - 1'b1;
          end
        end
        mark       <= give_mark || serve || (mark && !take_mark && !release_mark);
        serving_q  <= serving && !serve;
        reserved_q <= hold;
        asking_q   <= ask || (asking_q && up_live && !up.mark_ack);
        if (ask) begin
          stale_q <= give_mark;
        end else if (asking_q) begin
          stale_q <= stale_q || take_mark || give_mark || serve;
        end
      end
    end
  end

  // Link register, with the acknowledgement and the request upstream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
      link_vc    <= '0;
      link_flit  <= '0;
      link_ack   <= 1'b0;
      ask_req_q  <= 1'b0;
    end else begin
      link_valid <= enabled && send;
      link_ack   <= live && serve;
      ask_req_q  <= ask;
      if (send) begin
        link_vc   <= send_vc;
        link_flit <= send_flit;
      end
    end
  end

  assign link.valid = link_valid;
  assign link.vc    = link_vc;
  assign link.flit  = link_flit;
  assign link.mark_ack = link_ack;
  assign up.mark_req = ask_req_q;

  always_comb begin
    err = '0;
    err[ErrCreditOverflow] = ErrIncWidth'(overflow[Vc0]) + ErrIncWidth'(overflow[Vc1]) +
        ErrIncWidth'(overflow[Vc2]);
  end

endmodule
