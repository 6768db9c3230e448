// Input port with flat ports, for layout on its own

module fa_input_port_flat
  import fa_pkg::*;
#(
    parameter int unsigned PortId = PortEast
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  cfg_t                                        cfg,
    input  logic                                        link_valid,
    input  logic     [  VcWidth-1:0]                    link_vc,
    input  logic     [FlitWidth-1:0]                    link_flit,
    output logic     [   NumVcs-1:0]                    link_credit,
    output logic                                        link_bubble,
    output logic                                        route_rq_valid,
    output logic     [SlotWidth-1:0]                    route_rq_slot,
    output logic     [FlitWidth-1:0]                    route_rq_flit,
    input  logic                                        route_rq_take,
    input  logic                                        route_res_valid,
    input  logic     [SlotWidth-1:0]                    route_res_slot,
    input  logic                                        route_res_free,
    input  logic     [ NumPorts-1:0]                    route_res_branch,
    input  logic     [ NumTorus-1:0]                    route_res_vc1,
    output logic     [ NumSlots-1:0][NumPorts-1:0]      slot_pend,
    output logic     [ NumSlots-1:0][NumTorus-1:0]      slot_vc1,
    output logic                                        slot_vc2_resp,
    output logic     [FlitWidth-1:0]                    slot_sel_flit,
    input  logic                                        slot_sel_valid,
    input  logic     [SlotWidth-1:0]                    slot_sel_slot,
    input  logic     [ NumPorts-1:0]                    slot_depart,
    input  logic                                        slot_bubble,
    output logic     [          1:0][NumPorts-1:0][1:0] flush_pend_spike,
    output logic                                        flush_empty,
    output err_inc_t                                    err
);

  fa_link_if link ();
  fa_route_if route ();
  fa_slot_if slot ();
  fa_flush_src_if flush_src ();

  assign link.valid       = link_valid;
  assign link.vc          = link_vc;
  assign link.flit        = link_flit;
  assign link_credit      = link.credit;
  assign link_bubble      = link.bubble;

  assign route_rq_valid   = route.rq_valid;
  assign route_rq_slot    = route.rq_slot;
  assign route_rq_flit    = route.rq_flit;
  assign route.rq_take    = route_rq_take;
  assign route.res_valid  = route_res_valid;
  assign route.res_slot   = route_res_slot;
  assign route.res_free   = route_res_free;
  assign route.res_branch = route_res_branch;
  assign route.res_vc1    = route_res_vc1;

  assign slot_pend        = slot.pend;
  assign slot_vc1         = slot.vc1;
  assign slot_vc2_resp    = slot.vc2_resp;
  assign slot_sel_flit    = slot.sel_flit;
  assign slot.sel_valid   = slot_sel_valid;
  assign slot.sel_slot    = slot_sel_slot;
  assign slot.depart      = slot_depart;
  assign slot.bubble      = slot_bubble;

  assign flush_pend_spike = flush_src.pend_spike;
  assign flush_empty      = flush_src.empty;

  fa_input_port #(
      .PortId(PortId)
  ) u_input_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .link     (link),
      .route    (route),
      .slot     (slot),
      .flush_src(flush_src),
      .err      (err)
  );

endmodule
