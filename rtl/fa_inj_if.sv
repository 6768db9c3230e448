// Management unit to the local port: VC2 flits for the local input

interface fa_inj_if;
  import fa_pkg::*;

  logic                 valid;
  logic [FlitWidth-1:0] flit;
  logic                 ready;

  modport mgmt(output valid, output flit, input ready);
  modport eject(input valid, input flit, output ready);
endinterface
