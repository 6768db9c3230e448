// Management unit to flush unit and local port: flush parity register and status

interface fa_flush_csr_if;
  import fa_pkg::*;

  logic                                        wr_valid;
  logic                                        wr_parity;
  logic                                        cur_parity;
  logic [              1:0][NumFlushChans-1:0] flags;
  logic [NumFlushChans-1:0]                    sent;
  logic                                        router_empty;
  logic                                        inj_hold;
  logic                                        inj_parity;

  modport mgmt(
      output wr_valid,
      output wr_parity,
      input cur_parity,
      input flags,
      input sent,
      input router_empty,
      input inj_hold,
      input inj_parity
  );

  modport flush(
      input wr_valid,
      input wr_parity,
      output cur_parity,
      output flags,
      output sent,
      output router_empty
  );

  modport eject(input wr_valid, input wr_parity, output inj_hold, output inj_parity);
endinterface
