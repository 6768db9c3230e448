// Input port to allocator and crossbar: routed slots, the selection and departures

interface fa_slot_if #(
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
);
  import fa_pkg::*;

  // verilator lint_off VARHIDDEN
  localparam int unsigned NumSlots = NumVcs * SlotsPerVc;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  // verilator lint_on VARHIDDEN

  // Routed slots, driven by the input port
  logic [ NumSlots-1:0][NumPorts-1:0] pend;
  logic [ NumSlots-1:0][NumTorus-1:0] vc1;
  logic                               vc2_resp;

  // Selection, driven by the allocator
  logic                               sel_valid;
  logic [SlotWidth-1:0]               sel_slot;
  logic [ NumPorts-1:0]               depart;
  logic                               bubble;

  // Selected slot contents, driven by the input port
  logic [FlitWidth-1:0]               sel_flit;

  modport port(
      output pend,
      output vc1,
      output vc2_resp,
      output sel_flit,
      input sel_valid,
      input sel_slot,
      input depart,
      input bubble
  );

  modport alloc(
      input pend,
      input vc1,
      input vc2_resp,
      output sel_valid,
      output sel_slot,
      output depart,
      output bubble
  );

  modport xbar(input sel_flit);
endinterface
