// One input's view for the flush unit: absorbed tokens and waiting spikes

interface fa_flush_src_if;
  import fa_pkg::*;

  // Token absorbed at the route stage
  logic                          tok_valid;
  logic                          tok_vc1;
  logic                          tok_parity;

  // Routed spikes still waiting, per parity, output and output VC
  logic [1:0][NumPorts-1:0][1:0] pend_spike;
  logic                          empty;

  modport route(output tok_valid, output tok_vc1, output tok_parity);
  modport port(output pend_spike, output empty);
  // An input slice drives the whole view
  modport slice(
      output tok_valid,
      output tok_vc1,
      output tok_parity,
      output pend_spike,
      output empty
  );
  modport flush(input tok_valid, input tok_vc1, input tok_parity, input pend_spike, input empty);
endinterface
