// One input's registered nomination toward the output stages, with its flit

interface fa_nom_if;
  import fa_pkg::*;

  // Registered nomination, driven by the input stage. Valid is already cleared
  // while the input is disabled.
  logic                              valid;
  logic [NumPorts-1:0]               branch;
  logic [NumTorus-1:0][VcWidth-1:0]  vc;
  logic [ VcWidth-1:0]               pool;
  logic                              resp;

  // Nominated flit from the slot memory read port, and the pending branches of
  // the VC2 head before any room check. Driven by the input port.
  logic [FlitWidth-1:0]              flit;
  logic [NumPorts-1:0]               vc2_wait;

  modport stage(
      output valid,
      output branch,
      output vc,
      output pool,
      output resp
  );

  modport mem(output flit, output vc2_wait);

  modport alloc(
      input valid,
      input branch,
      input vc,
      input pool,
      input resp,
      input flit,
      input vc2_wait
  );
endinterface
