// One output stage's grant toward the input stages

interface fa_grant_if;
  import fa_pkg::*;

  // Bit i: this output takes input i's nomination in this cycle
  logic [NumPorts-1:0] grant;
  // The granted VC2 flit continues straight on the ring's mark
  logic                mark;

  modport alloc(output grant, output mark);
  modport stage(input grant, input mark);
endinterface
