// Local output stage to the management unit: requests and responses reaching the local output

interface fa_mq_if;
  import fa_pkg::*;

  logic                 room;
  logic                 push_valid;
  logic [FlitWidth-1:0] push_flit;

  modport mgmt(output room, input push_valid, input push_flit);
  modport alloc(input room, output push_valid, output push_flit);
  modport hint(input room);
endinterface
