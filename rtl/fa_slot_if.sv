// Input port to the allocator's input stage: slot state, slot memory reads and departures

interface fa_slot_if #(
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
);
  import fa_pkg::*;

  // verilator lint_off VARHIDDEN
  localparam int unsigned NumSlots = NumVcs * SlotsPerVc;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  // verilator lint_on VARHIDDEN

  // Pending branches and their VCs, with this cycle's route result merged in.
  // Only the VC2 head shows its branches. Driven by the input port.
  logic [NumSlots-1:0][NumPorts-1:0]  pend;
  logic [NumSlots-1:0][NumTorus-1:0]  vc1;
  logic                               vc2_resp;
  logic                               port_on;

  // Nominations of this cycle, one per bank: the slot memory read addresses.
  // Driven by the input stage.
  logic [NumBanks-1:0]                rd_valid;
  logic [NumBanks-1:0][SlotWidth-1:0] rd_slot;

  // Departures of last cycle's nominations, one slot per bank. Driven by the
  // input stage.
  logic [NumBanks-1:0]                sel_valid;
  logic [NumBanks-1:0][SlotWidth-1:0] sel_slot;
  logic [NumBanks-1:0][NumPorts-1:0]  depart;
  logic                               bubble;

  modport port(
      output pend,
      output vc1,
      output vc2_resp,
      output port_on,
      input rd_valid,
      input rd_slot,
      input sel_valid,
      input sel_slot,
      input depart,
      input bubble
  );

  modport alloc(
      input pend,
      input vc1,
      input vc2_resp,
      input port_on,
      output rd_valid,
      output rd_slot,
      output sel_valid,
      output sel_slot,
      output depart,
      output bubble
  );
endinterface
