// One output stage's grant toward the input stages

interface fa_grant_if;
  import fa_pkg::*;

  // Bit i: this output takes input i's nomination in this cycle
  logic [NumPorts-1:0] grant;
  // The granted VC2 flit continues straight on the ring's mark
  logic                mark;
  // Per input, bank and spike VC: the input's other bank is owed in the group
  // and above this bank, so a nomination of this bank there is kept out
  logic [NumPorts-1:0][NumBanks-1:0][Vc1:Vc0] keep;

  modport alloc(output grant, output mark, output keep);
  modport stage(input grant, input mark, input keep);
endinterface
