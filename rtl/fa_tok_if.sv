// Flush unit to outputs: token emission per torus output and the release marker

interface fa_tok_if;
  import fa_pkg::*;

  logic [NumPorts-1:0] valid;
  logic [NumTorus-1:0] vc1;
  logic                parity;

  modport flush(output valid, output vc1, output parity);
  modport alloc(input valid);
  modport port(input valid, input vc1, input parity);
  modport eject(input valid, input parity);
endinterface
