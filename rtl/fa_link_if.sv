// Torus link, or the local port's side of the local input

interface fa_link_if;
  import fa_pkg::*;

  logic                 valid;
  logic [  VcWidth-1:0] vc;
  logic [FlitWidth-1:0] flit;
  logic [   NumVcs-1:0] credit;
  logic                 bubble;

  modport tx(output valid, output vc, output flit, input credit, input bubble);
  modport rx(input valid, input vc, input flit, output credit, output bubble);
endinterface
