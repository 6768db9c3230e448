// Local output stage to the ejection queue of the local port

interface fa_ej_if;
  import fa_pkg::*;

  logic                 room;
  logic                 push_valid;
  logic [FlitWidth-1:0] push_flit;

  modport eject(output room, input push_valid, input push_flit);
  modport alloc(input room, output push_valid, output push_flit);
  modport slice(output room);
  modport hint(input room);
  modport flush(input room);
endinterface
