// Input port to route unit: next flit in arrival order, and its route result

interface fa_route_if #(
    parameter int unsigned SlotsPerVc = fa_pkg::SlotsPerVc
);
  import fa_pkg::*;

  // verilator lint_off VARHIDDEN
  localparam int unsigned SlotWidth = $clog2(NumVcs * SlotsPerVc);
  // verilator lint_on VARHIDDEN

  // Next flit to route, driven by the input port
  logic                 rq_valid;
  logic [SlotWidth-1:0] rq_slot;
  logic [FlitWidth-1:0] rq_flit;

  // Route unit takes it this cycle
  logic                 rq_take;

  // Route result, one cycle after the take
  logic                 res_valid;
  logic [SlotWidth-1:0] res_slot;
  logic                 res_free;
  logic [ NumPorts-1:0] res_branch;
  logic [ NumTorus-1:0] res_vc1;

  modport port(
      output rq_valid,
      output rq_slot,
      output rq_flit,
      input rq_take,
      input res_valid,
      input res_slot,
      input res_free,
      input res_branch,
      input res_vc1
  );

  modport route(
      input rq_valid,
      input rq_slot,
      input rq_flit,
      output rq_take,
      output res_valid,
      output res_slot,
      output res_free,
      output res_branch,
      output res_vc1
  );
endinterface
