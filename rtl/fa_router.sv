// Fritillary-AER router top level

module fa_router
  import fa_pkg::*;
#(
    parameter logic [NumTorus-1:0] PortsPresent = '1,
    // verilator lint_off VARHIDDEN
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc,
    // verilator lint_on VARHIDDEN
    parameter int unsigned TableDepth = 2048
) (
    input logic clk,
    input logic rst_n,

    // East link
    input  logic                 east_in_valid,
    input  logic [  VcWidth-1:0] east_in_vc,
    input  logic [FlitWidth-1:0] east_in_flit,
    output logic [   NumVcs-1:0] east_in_credit,
    output logic                 east_in_bubble,
    output logic                 east_in_mark_req,
    input  logic                 east_in_mark_ack,
    output logic                 east_out_valid,
    output logic [  VcWidth-1:0] east_out_vc,
    output logic [FlitWidth-1:0] east_out_flit,
    input  logic [   NumVcs-1:0] east_out_credit,
    input  logic                 east_out_bubble,
    input  logic                 east_out_mark_req,
    output logic                 east_out_mark_ack,

    // West link
    input  logic                 west_in_valid,
    input  logic [  VcWidth-1:0] west_in_vc,
    input  logic [FlitWidth-1:0] west_in_flit,
    output logic [   NumVcs-1:0] west_in_credit,
    output logic                 west_in_bubble,
    output logic                 west_in_mark_req,
    input  logic                 west_in_mark_ack,
    output logic                 west_out_valid,
    output logic [  VcWidth-1:0] west_out_vc,
    output logic [FlitWidth-1:0] west_out_flit,
    input  logic [   NumVcs-1:0] west_out_credit,
    input  logic                 west_out_bubble,
    input  logic                 west_out_mark_req,
    output logic                 west_out_mark_ack,

    // North link
    input  logic                 north_in_valid,
    input  logic [  VcWidth-1:0] north_in_vc,
    input  logic [FlitWidth-1:0] north_in_flit,
    output logic [   NumVcs-1:0] north_in_credit,
    output logic                 north_in_bubble,
    output logic                 north_in_mark_req,
    input  logic                 north_in_mark_ack,
    output logic                 north_out_valid,
    output logic [  VcWidth-1:0] north_out_vc,
    output logic [FlitWidth-1:0] north_out_flit,
    input  logic [   NumVcs-1:0] north_out_credit,
    input  logic                 north_out_bubble,
    input  logic                 north_out_mark_req,
    output logic                 north_out_mark_ack,

    // South link
    input  logic                 south_in_valid,
    input  logic [  VcWidth-1:0] south_in_vc,
    input  logic [FlitWidth-1:0] south_in_flit,
    output logic [   NumVcs-1:0] south_in_credit,
    output logic                 south_in_bubble,
    output logic                 south_in_mark_req,
    input  logic                 south_in_mark_ack,
    output logic                 south_out_valid,
    output logic [  VcWidth-1:0] south_out_vc,
    output logic [FlitWidth-1:0] south_out_flit,
    input  logic [   NumVcs-1:0] south_out_credit,
    input  logic                 south_out_bubble,
    input  logic                 south_out_mark_req,
    output logic                 south_out_mark_ack,

    // Injection from the core
    input  logic                 inj_tvalid,
    output logic                 inj_tready,
    input  logic [FlitWidth-1:0] inj_tdata,

    // Ejection to the core
    output logic                 ej_tvalid,
    input  logic                 ej_tready,
    output logic [FlitWidth-1:0] ej_tdata,

    // Timestep release
    output logic release_strobe,
    output logic release_parity,

    // APB4 configuration
    input  logic                 psel,
    input  logic                 penable,
    input  logic                 pwrite,
    input  logic [         13:0] paddr,
    input  logic [DataWidth-1:0] pwdata,
    input  logic [          3:0] pstrb,
    input  logic [          2:0] pprot,
    output logic [DataWidth-1:0] prdata,
    output logic                 pready,
    output logic                 pslverr
);

  cfg_t     cfg;
  err_inc_t err [NumErrSrc];

  fa_link_if link_in[NumPorts] ();
  fa_link_if link_out[NumTorus] ();
  fa_flush_src_if flush_src[NumPorts] ();
  fa_table_if table_port[NumPorts] ();
  fa_nom_if #(.SlotsPerVc(SlotsPerVc)) nom[NumPorts] ();
  fa_grant_if grants[NumPorts] ();
  fa_out_if out[NumTorus] ();
  fa_tok_if tok ();
  fa_ej_if ej ();
  fa_mq_if mq ();
  fa_inj_if minj ();
  fa_flush_csr_if flush_csr ();

  // Link pins
  assign link_in[PortEast].valid    = east_in_valid;
  assign link_in[PortEast].vc       = east_in_vc;
  assign link_in[PortEast].flit     = east_in_flit;
  assign east_in_credit             = link_in[PortEast].credit;
  assign east_in_bubble             = link_in[PortEast].bubble;
  assign east_out_valid             = link_out[PortEast].valid;
  assign east_out_vc                = link_out[PortEast].vc;
  assign east_out_flit              = link_out[PortEast].flit;
  assign link_out[PortEast].credit  = east_out_credit;
  assign link_out[PortEast].bubble  = east_out_bubble;

  assign link_in[PortWest].valid    = west_in_valid;
  assign link_in[PortWest].vc       = west_in_vc;
  assign link_in[PortWest].flit     = west_in_flit;
  assign west_in_credit             = link_in[PortWest].credit;
  assign west_in_bubble             = link_in[PortWest].bubble;
  assign west_out_valid             = link_out[PortWest].valid;
  assign west_out_vc                = link_out[PortWest].vc;
  assign west_out_flit              = link_out[PortWest].flit;
  assign link_out[PortWest].credit  = west_out_credit;
  assign link_out[PortWest].bubble  = west_out_bubble;

  assign link_in[PortNorth].valid   = north_in_valid;
  assign link_in[PortNorth].vc      = north_in_vc;
  assign link_in[PortNorth].flit    = north_in_flit;
  assign north_in_credit            = link_in[PortNorth].credit;
  assign north_in_bubble            = link_in[PortNorth].bubble;
  assign north_out_valid            = link_out[PortNorth].valid;
  assign north_out_vc               = link_out[PortNorth].vc;
  assign north_out_flit             = link_out[PortNorth].flit;
  assign link_out[PortNorth].credit = north_out_credit;
  assign link_out[PortNorth].bubble = north_out_bubble;

  assign link_in[PortSouth].valid   = south_in_valid;
  assign link_in[PortSouth].vc      = south_in_vc;
  assign link_in[PortSouth].flit    = south_in_flit;
  assign south_in_credit            = link_in[PortSouth].credit;
  assign south_in_bubble            = link_in[PortSouth].bubble;
  assign south_out_valid            = link_out[PortSouth].valid;
  assign south_out_vc               = link_out[PortSouth].vc;
  assign south_out_flit             = link_out[PortSouth].flit;
  assign link_out[PortSouth].credit = south_out_credit;
  assign link_out[PortSouth].bubble = south_out_bubble;

  // Input slices
  for (genvar port = 0; port < NumPorts; port++) begin : g_input
    fa_input_slice #(
        .PortId    (port),
        .SlotsPerVc(SlotsPerVc),
        .TableDepth(TableDepth)
    ) u_input_slice (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (cfg),
        .link      (link_in[port]),
        .table_port(table_port[port]),
        .flush_src (flush_src[port]),
        .nom       (nom[port]),
        .grant     (grants),
        .out       (out),
        .ej        (ej),
        .mq        (mq),
        .err_port  (err[ErrSrcInput+port]),
        .err_route (err[ErrSrcRoute+port])
    );
  end

  // Torus output slices
  for (genvar port = 0; port < NumTorus; port++) begin : g_output
    // The ring of this output is fed from upstream through the opposite input
    localparam int unsigned Upstream = int'(opposite_port(PortWidth'(port)));

    fa_output_slice #(
        .PortId    (port),
        .SlotsPerVc(SlotsPerVc)
    ) u_output_slice (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .nom  (nom),
        .grant(grants[port]),
        .out  (out[port]),
        .tok  (tok),
        .link (link_out[port]),
        .up   (link_in[Upstream]),
        .err  (err[ErrSrcOutput+port])
    );
  end

  // Mark handoff pins
  assign east_in_mark_req = link_in[PortEast].mark_req;
  assign link_in[PortEast].mark_ack = east_in_mark_ack;
  assign east_out_mark_ack = link_out[PortEast].mark_ack;
  assign link_out[PortEast].mark_req = east_out_mark_req;
  assign west_in_mark_req = link_in[PortWest].mark_req;
  assign link_in[PortWest].mark_ack = west_in_mark_ack;
  assign west_out_mark_ack = link_out[PortWest].mark_ack;
  assign link_out[PortWest].mark_req = west_out_mark_req;
  assign north_in_mark_req = link_in[PortNorth].mark_req;
  assign link_in[PortNorth].mark_ack = north_in_mark_ack;
  assign north_out_mark_ack = link_out[PortNorth].mark_ack;
  assign link_out[PortNorth].mark_req = north_out_mark_req;
  assign south_in_mark_req = link_in[PortSouth].mark_req;
  assign link_in[PortSouth].mark_ack = south_in_mark_ack;
  assign south_out_mark_ack = link_out[PortSouth].mark_ack;
  assign link_out[PortSouth].mark_req = south_out_mark_req;

  // Timestep flush
  fa_flush_unit u_flush_unit (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .flush_src(flush_src),
      .out      (out),
      .ej       (ej),
      .tok      (tok),
      .csr      (flush_csr),
      .err      (err[ErrSrcFlush])
  );

  // Local slice
  fa_local_slice #(
      .SlotsPerVc(SlotsPerVc)
  ) u_local_slice (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .inj_tvalid    (inj_tvalid),
      .inj_tready    (inj_tready),
      .inj_tdata     (inj_tdata),
      .ej_tvalid     (ej_tvalid),
      .ej_tready     (ej_tready),
      .ej_tdata      (ej_tdata),
      .release_strobe(release_strobe),
      .release_parity(release_parity),
      .link          (link_in[PortLocal]),
      .minj          (minj),
      .nom           (nom),
      .grant         (grants[PortLocal]),
      .ej            (ej),
      .mq            (mq),
      .tok           (tok),
      .csr           (flush_csr),
      .err           (err[ErrSrcLocal])
  );

  // Management
  fa_mgmt #(
      .PortsPresent(PortsPresent)
  ) u_mgmt (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .cfg       (cfg),
      .table_port(table_port),
      .minj      (minj),
      .mq        (mq),
      .csr       (flush_csr),
      .err_in    (err)
  );

endmodule
