// Allocator to crossbar: per output, the granted input and the VC it leaves on

interface fa_xbar_if;
  import fa_pkg::*;

  logic [NumPorts-1:0]                valid;
  logic [NumPorts-1:0][PortWidth-1:0] src;
  logic [NumTorus-1:0][  VcWidth-1:0] vc;

  modport alloc(output valid, output src, output vc);
  modport xbar(input valid, input src, input vc);
endinterface
