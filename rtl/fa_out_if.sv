// Torus output port and its output stage: credit state, mark handoff wait and the sent flit

interface fa_out_if;
  import fa_pkg::*;

  // Credit state, driven by the output port
  logic [   NumVcs-1:0] cred_avail;
  logic                 cred_nonmark;
  logic                 mark_last;

  // VC2 flits entering the ring here, driven by the output stage: one waits,
  // one other than the granted one waits, and the granted flit enters
  logic                 enter_wait;
  logic                 enter_wait_other;
  logic                 send_enter;

  // Granted flit, driven by the output stage
  logic                 send_valid;
  logic [  VcWidth-1:0] send_vc;
  logic [FlitWidth-1:0] send_flit;

  modport port(
      output cred_avail,
      output cred_nonmark,
      output mark_last,
      input enter_wait,
      input enter_wait_other,
      input send_enter,
      input send_valid,
      input send_vc,
      input send_flit
  );

  modport alloc(
      input cred_avail,
      input cred_nonmark,
      input mark_last,
      output enter_wait,
      output enter_wait_other,
      output send_enter,
      output send_valid,
      output send_vc,
      output send_flit
  );

  // An output slice shows its credit state
  modport slice(output cred_avail, output cred_nonmark, output mark_last);

  // Room as the input stages and the flush unit see it
  modport hint(input cred_avail, input cred_nonmark);
  modport flush(input cred_avail);
endinterface
