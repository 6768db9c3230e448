// Torus link, or the local port's side of the local input

interface fa_link_if;
  import fa_pkg::*;

  logic                 valid;
  logic [  VcWidth-1:0] vc;
  logic [FlitWidth-1:0] flit;
  logic [   NumVcs-1:0] credit;
  logic                 bubble;

  // VC2 mark handoff: the request travels with the credits, the
  // acknowledgement with the flits
  logic                 mark_req;
  logic                 mark_ack;

  modport tx(
      output valid,
      output vc,
      output flit,
      output mark_ack,
      input credit,
      input bubble,
      input mark_req
  );
  modport rx(input valid, input vc, input flit, output credit, output bubble);

  // An output port's side of the link that feeds its ring from upstream
  modport up(output mark_req, input mark_ack);
endinterface
