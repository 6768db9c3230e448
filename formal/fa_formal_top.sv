// Formal harness of the reduced router: east, west and local ports
//
// The neighbours and the core are free inputs, held to the link and
// AXI4-Stream rules of the specification. The sby script cuts the outputs of
// the management unit, so configuration, route table commands, management
// flits toward the local input and responder room are free as well, and we
// hold the configuration at symbolic legal values. One property group is
// compiled per proof, selected by a define.

module fa_formal_top
  import fa_pkg::*;
#(
    parameter int unsigned SlotsPerVc = 2,
    parameter int unsigned TableDepth = 4,
    localparam int unsigned SymWidth = 2 * fa_pkg::CoordWidth + 2 + 4 * fa_pkg::CreditWidth + 2 +
        2 * $clog2(
        fa_pkg::NumVcs * SlotsPerVc
    )
) (
    input logic clk,

    // Neighbours on the east and west links
    input logic [1:0]                east_west_in_valid,
    input logic [1:0][  VcWidth-1:0] east_west_in_vc,
    input logic [1:0][FlitWidth-1:0] east_west_in_flit,
    input logic [1:0][   NumVcs-1:0] east_west_out_credit,
    input logic [1:0]                east_west_out_bubble,
    input logic [1:0]                east_west_in_mark_ack,
    input logic [1:0]                east_west_out_mark_req,

    // Core
    input logic                 inj_tvalid,
    input logic [FlitWidth-1:0] inj_tdata,
    input logic                 ej_tready,

    // Configuration and tracked slot, held after the first cycle
    input logic [SymWidth-1:0] sym_bits
);

  localparam int unsigned NumSlots = NumVcs * SlotsPerVc;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned Vc2Base = Vc2 * SlotsPerVc;
  localparam int unsigned NumX = 2;
  localparam int unsigned NumIn = 3;
  localparam logic [NumTorus-1:0] Present = 4'b0011;

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // Symbolic constants: free in the first cycle, then held
  typedef struct packed {
    logic [CoordWidth-1:0]                x;
    logic [CoordWidth-1:0]                width_m1;
    logic [NumX-1:0]                      port_en;
    logic [NumX-1:0][CreditWidth-1:0]     credits;
    logic [NumX-1:0][CreditWidth-1:0]     up_credits;
    logic [1:0]                           in_sel;
    logic [$clog2(NumVcs*SlotsPerVc)-1:0] slot;
    logic [$clog2(NumVcs*SlotsPerVc)-1:0] slot2;
  } sym_t;

  sym_t sym;
  sym_t sym_q;

  assign sym = sym_t'(sym_bits);

  always_ff @(posedge clk) sym_q <= sym;

  always_comb begin
    if (!init_q) assume (sym == sym_q);
  end

  logic [CoordWidth-1:0]                  sym_x;
  logic [CoordWidth-1:0]                  sym_width_m1;
  logic [      NumX-1:0]                  sym_port_en;
  logic [      NumX-1:0][CreditWidth-1:0] sym_credits;
  logic [      NumX-1:0][CreditWidth-1:0] sym_up_credits;
  logic [           1:0]                  sym_in;
  logic [ SlotWidth-1:0]                  sym_slot;
  logic [ SlotWidth-1:0]                  sym_slot2;

  assign sym_x          = sym.x;
  assign sym_width_m1   = sym.width_m1;
  assign sym_port_en    = sym.port_en;
  assign sym_credits    = sym.credits;
  assign sym_up_credits = sym.up_credits;
  assign sym_in         = sym.in_sel;
  assign sym_slot       = sym.slot;
  assign sym_slot2      = sym.slot2;

  // Legal configuration: a ring of 1 to 256 tiles in x, height 1, credits 1
  // to 8 on our outputs, and at most our own pool size on the neighbours'
  always_comb begin
    assume (sym_x <= sym_width_m1);
    assume ((sym_width_m1 != '0) || (sym_port_en == '0));
    for (int p = 0; p < NumX; p++) begin
      assume (sym_credits[p] >= CreditWidth'(1) && sym_credits[p] <= CreditWidth'(MaxCredits));
      assume (sym_up_credits[p] >= CreditWidth'(1) &&
              sym_up_credits[p] <= CreditWidth'(SlotsPerVc));
    end
    assume (sym_in < 2'd3);
    assume (sym_slot < SlotWidth'(NumSlots));
    assume (sym_slot2 < SlotWidth'(NumSlots));
  end

  // Router under proof
  logic [ NumTorus-1:0]                in_valid;
  logic [ NumTorus-1:0][  VcWidth-1:0] in_vc;
  logic [ NumTorus-1:0][FlitWidth-1:0] in_flit;
  logic [ NumTorus-1:0][   NumVcs-1:0] in_credit;
  logic [ NumTorus-1:0]                in_bubble;
  logic [ NumTorus-1:0]                out_valid;
  logic [ NumTorus-1:0][  VcWidth-1:0] out_vc;
  logic [ NumTorus-1:0][FlitWidth-1:0] out_flit;
  logic [ NumTorus-1:0][   NumVcs-1:0] out_credit;
  logic [ NumTorus-1:0]                out_bubble;
  logic [ NumTorus-1:0]                in_mark_req;
  logic [ NumTorus-1:0]                in_mark_ack;
  logic [ NumTorus-1:0]                out_mark_req;
  logic [ NumTorus-1:0]                out_mark_ack;

  logic                                inj_tready;
  logic                                ej_tvalid;
  logic [FlitWidth-1:0]                ej_tdata;
  logic                                release_strobe;
  logic                                release_parity;

  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [         13:0]                paddr;
  logic [DataWidth-1:0]                pwdata;
  logic [          3:0]                pstrb;
  logic [DataWidth-1:0]                prdata;
  logic                                pready;
  logic                                pslverr;

  logic                                env_on;
  logic                                env_live_q;

  // Neighbours send only once bring-up is over, and the absent ports stay quiet
  for (genvar p = 0; p < NumTorus; p++) begin : g_pins
    if (p < NumX) begin : g_x
      assign in_valid[p]     = env_live_q && east_west_in_valid[p];
      assign in_vc[p]        = east_west_in_vc[p];
      assign in_flit[p]      = east_west_in_flit[p];
      assign out_credit[p]   = env_live_q ? east_west_out_credit[p] : '0;
      assign out_bubble[p]   = env_live_q && east_west_out_bubble[p];
      assign in_mark_ack[p]  = env_live_q && east_west_in_mark_ack[p];
      assign out_mark_req[p] = env_live_q && east_west_out_mark_req[p];
    end else begin : g_absent
      assign in_valid[p]     = 1'b0;
      assign in_vc[p]        = '0;
      assign in_flit[p]      = '0;
      assign out_credit[p]   = '0;
      assign out_bubble[p]   = 1'b0;
      assign in_mark_ack[p]  = 1'b0;
      assign out_mark_req[p] = 1'b0;
    end
  end

  fa_router #(
      .PortsPresent(Present),
      .SlotsPerVc  (SlotsPerVc),
      .TableDepth  (TableDepth)
  ) u_router (
      .clk               (clk),
      .rst_n             (rst_n),
      .east_in_valid     (in_valid[PortEast]),
      .east_in_vc        (in_vc[PortEast]),
      .east_in_flit      (in_flit[PortEast]),
      .east_in_credit    (in_credit[PortEast]),
      .east_in_bubble    (in_bubble[PortEast]),
      .east_in_mark_req  (in_mark_req[PortEast]),
      .east_in_mark_ack  (in_mark_ack[PortEast]),
      .east_out_valid    (out_valid[PortEast]),
      .east_out_vc       (out_vc[PortEast]),
      .east_out_flit     (out_flit[PortEast]),
      .east_out_credit   (out_credit[PortEast]),
      .east_out_bubble   (out_bubble[PortEast]),
      .east_out_mark_req (out_mark_req[PortEast]),
      .east_out_mark_ack (out_mark_ack[PortEast]),
      .west_in_valid     (in_valid[PortWest]),
      .west_in_vc        (in_vc[PortWest]),
      .west_in_flit      (in_flit[PortWest]),
      .west_in_credit    (in_credit[PortWest]),
      .west_in_bubble    (in_bubble[PortWest]),
      .west_in_mark_req  (in_mark_req[PortWest]),
      .west_in_mark_ack  (in_mark_ack[PortWest]),
      .west_out_valid    (out_valid[PortWest]),
      .west_out_vc       (out_vc[PortWest]),
      .west_out_flit     (out_flit[PortWest]),
      .west_out_credit   (out_credit[PortWest]),
      .west_out_bubble   (out_bubble[PortWest]),
      .west_out_mark_req (out_mark_req[PortWest]),
      .west_out_mark_ack (out_mark_ack[PortWest]),
      .north_in_valid    (in_valid[PortNorth]),
      .north_in_vc       (in_vc[PortNorth]),
      .north_in_flit     (in_flit[PortNorth]),
      .north_in_credit   (in_credit[PortNorth]),
      .north_in_bubble   (in_bubble[PortNorth]),
      .north_in_mark_req (in_mark_req[PortNorth]),
      .north_in_mark_ack (in_mark_ack[PortNorth]),
      .north_out_valid   (out_valid[PortNorth]),
      .north_out_vc      (out_vc[PortNorth]),
      .north_out_flit    (out_flit[PortNorth]),
      .north_out_credit  (out_credit[PortNorth]),
      .north_out_bubble  (out_bubble[PortNorth]),
      .north_out_mark_req(out_mark_req[PortNorth]),
      .north_out_mark_ack(out_mark_ack[PortNorth]),
      .south_in_valid    (in_valid[PortSouth]),
      .south_in_vc       (in_vc[PortSouth]),
      .south_in_flit     (in_flit[PortSouth]),
      .south_in_credit   (in_credit[PortSouth]),
      .south_in_bubble   (in_bubble[PortSouth]),
      .south_in_mark_req (in_mark_req[PortSouth]),
      .south_in_mark_ack (in_mark_ack[PortSouth]),
      .south_out_valid   (out_valid[PortSouth]),
      .south_out_vc      (out_vc[PortSouth]),
      .south_out_flit    (out_flit[PortSouth]),
      .south_out_credit  (out_credit[PortSouth]),
      .south_out_bubble  (out_bubble[PortSouth]),
      .south_out_mark_req(out_mark_req[PortSouth]),
      .south_out_mark_ack(out_mark_ack[PortSouth]),
      .inj_tvalid        (inj_tvalid),
      .inj_tready        (inj_tready),
      .inj_tdata         (inj_tdata),
      .ej_tvalid         (ej_tvalid),
      .ej_tready         (ej_tready),
      .ej_tdata          (ej_tdata),
      .release_strobe    (release_strobe),
      .release_parity    (release_parity),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (3'b000),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr)
  );

  // APB stays idle, because the management unit is cut
  assign psel    = 1'b0;
  assign penable = 1'b0;
  assign pwrite  = 1'b0;
  assign paddr   = '0;
  assign pwdata  = '0;
  assign pstrb   = '0;

  // The neighbours start one cycle after reset
  logic [NumTorus-1:0][CreditWidth-1:0] credits_word;

  assign credits_word = {CreditWidth'(MaxCredits), CreditWidth'(MaxCredits), sym_credits};

  always_ff @(posedge clk) env_on <= rst_n;

  // Configuration
  cfg_t cfg;
  cfg_t cfg_expected;

  assign cfg = u_router.cfg;

  always_comb begin
    cfg_expected              = '0;
    cfg_expected.enable       = 1'b1;
    cfg_expected.my_x         = sym_x;
    cfg_expected.width_m1     = sym_width_m1;
    cfg_expected.port_en      = {2'b00, sym_port_en};
    cfg_expected.init_credits = credits_word;
  end

  // The configuration holds legal symbolic values from reset on, and the flush
  // parity is never written, as lock C requires while ports are enabled
  always_comb begin
    if (rst_n) begin
      assume (cfg == cfg_expected);
      assume (!u_router.flush_csr.wr_valid);
    end
  end

  // Core: a beat is held, unchanged, until it is accepted
  logic                 inj_wait_q;
  logic [FlitWidth-1:0] inj_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_wait_q <= 1'b0;
    end else begin
      inj_wait_q <= inj_tvalid && !inj_tready;
      inj_data_q <= inj_tdata;
    end
  end

  always_comb begin
    if (inj_wait_q) assume (inj_tvalid && (inj_tdata == inj_data_q));
  end

  // Neighbours' credit counters toward our inputs, and their view of our outputs.
  // A neighbour loads its counters one cycle after bring-up and sends from then on.
  always_ff @(posedge clk) env_live_q <= rst_n && env_on;

  always_ff @(posedge clk) begin
    if (rst_n && env_live_q) assert property (env_on);
  end

  logic [NumX-1:0][NumVcs-1:0][CreditWidth-1:0] up_count_q;
  logic [NumX-1:0][NumVcs-1:0][CreditWidth-1:0] down_held_q;
  logic [NumX-1:0][NumVcs-1:0]                  up_send;
  logic [NumX-1:0][NumVcs-1:0]                  down_arrive;

  for (genvar p = 0; p < NumX; p++) begin : g_link
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign up_send[p][v]     = in_valid[p] && (in_vc[p] == VcWidth'(v));
      assign down_arrive[p][v] = out_valid[p] && (out_vc[p] == VcWidth'(v));

      // A neighbour sends on a VC only with a credit, and returns a credit
      // only for a flit it has received
      always_comb begin
        if (up_send[p][v]) assume (up_count_q[p][v] != '0);
        if (out_credit[p][v]) assume (down_held_q[p][v] != '0);
      end

      always_ff @(posedge clk) begin
        if (!rst_n || !env_on || !sym_port_en[p]) begin
          up_count_q[p][v] <= '0;
        end else if (!env_live_q) begin
          up_count_q[p][v] <= sym_up_credits[p];
        end else begin
          up_count_q[p][v] <= up_count_q[p][v] - CreditWidth'(up_send[p][v]) +
              CreditWidth'(in_credit[p][v]);
        end
      end

      // The receiving end counts every flit from the enable on
      always_ff @(posedge clk) begin
        if (!rst_n || !cfg.port_en[p]) begin
          down_held_q[p][v] <= '0;
        end else begin
          down_held_q[p][v] <= down_held_q[p][v] + CreditWidth'(down_arrive[p][v]) -
              CreditWidth'(out_credit[p][v]);
        end
      end
    end
  end

  // Mark handoff: a neighbour has at most one request out toward us and
  // acknowledges only a request of ours that is still open
  logic [NumX-1:0] their_req_open_q;
  logic [NumX-1:0] our_req_open_q;

  for (genvar p = 0; p < NumX; p++) begin : g_handoff
    always_comb begin
      if (out_mark_req[p]) assume (!their_req_open_q[p]);
      if (in_mark_ack[p]) assume (our_req_open_q[p]);
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !cfg.port_en[p]) begin
        their_req_open_q[p] <= 1'b0;
        our_req_open_q[p]   <= 1'b0;
      end else begin
        their_req_open_q[p] <= (their_req_open_q[p] || out_mark_req[p]) && !out_mark_ack[p];
        our_req_open_q[p]   <= (our_req_open_q[p] || in_mark_req[p]) && !in_mark_ack[p];
      end
    end
  end

  `include "fa_formal_props.svh"

endmodule
