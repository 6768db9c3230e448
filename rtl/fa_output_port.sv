// Torus output port. The link register takes a flush token ahead of a crossbar
// flit. We hold one credit counter per VC and the ring's VC2 mark, load them when
// the port is enabled and keep them at zero while it is disabled.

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
    output err_inc_t      err
);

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

  logic                                           link_valid;
  logic        [    VcWidth-1:0]                  link_vc;
  logic        [  FlitWidth-1:0]                  link_flit;

  assign enabled      = cfg.port_en[PortId];
  assign live         = enabled && enabled_q;
  assign init_credits = cfg.init_credits[PortId];
  assign dateline     = is_dateline(cfg, PortWidth'(PortId));

  // Credit state
  for (genvar v = 0; v < NumVcs; v++) begin : g_avail
    assign out.cred_avail[v] = (count[v] != '0);
  end
  assign out.cred_nonmark = (count[Vc2] != '0) && !(mark && count[Vc2] == CreditWidth'(1));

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

  assign take_mark = spend[Vc2] && !out.cred_nonmark;
  assign give_mark = refill[Vc2] && link.bubble;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_q <= 1'b0;
      count     <= '0;
      mark      <= 1'b0;
    end else begin
      enabled_q <= enabled;
      if (!enabled) begin
        count <= '0;
        mark  <= 1'b0;
      end else if (!enabled_q) begin
        count <= {NumVcs{init_credits}};
        mark  <= dateline;
      end else begin
        for (int v = 0; v < NumVcs; v++) begin
          if (refill[v] && !spend[v]) begin
            count[v] <= count[v] + 1'b1;
          end else if (spend[v] && !refill[v]) begin
            count[v] <= count[v] - 1'b1;
          end
        end
        mark <= give_mark || (mark && !take_mark);
      end
    end
  end

  // Link register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_valid <= 1'b0;
      link_vc    <= '0;
      link_flit  <= '0;
    end else begin
      link_valid <= enabled && send;
      if (send) begin
        link_vc   <= send_vc;
        link_flit <= send_flit;
      end
    end
  end

  assign link.valid = link_valid;
  assign link.vc    = link_vc;
  assign link.flit  = link_flit;

  always_comb begin
    err = '0;
    err[ErrCreditOverflow] = ErrIncWidth'(overflow[Vc0]) + ErrIncWidth'(overflow[Vc1]) +
        ErrIncWidth'(overflow[Vc2]);
  end

endmodule
