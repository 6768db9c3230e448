// One input's registered nominations toward the output stages, one per slot
// memory bank, with their flits. The two nominations of a cycle name disjoint
// sets of outputs, so an output sees at most one nomination per input.

interface fa_nom_if #(
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
);
  import fa_pkg::*;

  // verilator lint_off VARHIDDEN
  localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc);
  // verilator lint_on VARHIDDEN

  // Registered nominations, driven by the input stage. Valid is already cleared
  // while the input is disabled. Held names the output for which the bank
  // holds the nominated slot, if any.
  logic [NumBanks-1:0]                             valid;
  logic [NumBanks-1:0][SlotWidth-1:0]              slot;
  logic [NumBanks-1:0][ NumPorts-1:0]              branch;
  logic [NumBanks-1:0][ NumTorus-1:0][VcWidth-1:0] vc;
  logic [NumBanks-1:0][  VcWidth-1:0]              pool;
  logic [NumBanks-1:0]                             resp;
  logic [NumBanks-1:0][ NumPorts-1:0]              held;

  // Nominated flits from the slot memory read ports, and the pending branches
  // of the VC2 head before any room check. Driven by the input port.
  logic [NumBanks-1:0][FlitWidth-1:0]              flit;
  logic [NumPorts-1:0]                             vc2_wait;

  modport stage(
      output valid,
      output slot,
      output branch,
      output vc,
      output pool,
      output resp,
      output held
  );

  modport mem(output flit, output vc2_wait);

  // An input slice drives the whole interface
  modport slice(
      output valid,
      output slot,
      output branch,
      output vc,
      output pool,
      output resp,
      output held,
      output flit,
      output vc2_wait
  );

  modport alloc(
      input valid,
      input slot,
      input branch,
      input vc,
      input pool,
      input resp,
      input held,
      input flit,
      input vc2_wait
  );
endinterface
