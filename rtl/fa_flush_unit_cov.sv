// Cover points of the flush unit: tokens and releases held back, and both parities
// in flight

module fa_flush_unit_cov
  import fa_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic [NumFlushChans-1:0]                    live,
    input logic [NumFlushChans-1:0]                    sent,
    input logic [NumFlushChans-1:0]                    deps_met,
    input logic [NumFlushChans-1:0]                    waiting,
    input logic [NumFlushChans-1:0]                    room,
    input logic                                        wr_valid,
    input logic [              1:0][NumPorts-1:0][1:0] src_pend[NumPorts]
);

  default clocking cb @(posedge clk);
  endclocking

  // A channel held back only by a waiting spike, and a release held back only by
  // a full ejection queue
  logic [NumFlushChans-1:0] pending;
  logic                     token_held;
  logic                     release_held;
  logic                     release_blocked;

  assign pending = live & ~sent & deps_met & {NumFlushChans{!wr_valid}};
  assign token_held = |(pending[NumSpikeChans-1:0] & waiting[NumSpikeChans-1:0] &
                        room[NumSpikeChans-1:0]);
  assign release_held = pending[FlushLocalChan] && waiting[FlushLocalChan] && room[FlushLocalChan];
  assign release_blocked = pending[FlushLocalChan] && !waiting[FlushLocalChan] &&
      !room[FlushLocalChan];

  // Routed spikes of both parities, anywhere in the router
  logic [1:0] parity_waiting;

  always_comb begin
    parity_waiting = '0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int par = 0; par < 2; par++) begin
        parity_waiting[par] |= (src_pend[i][par] != '0);
      end
    end
  end

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));

  `FA_COVER(c_release_waits_full_queue, release_blocked)
  `FA_COVER(c_token_held_by_spike, token_held)
  `FA_COVER(c_release_held_by_spike, release_held)
  `FA_COVER(c_both_parities, parity_waiting == 2'b11)

  `undef FA_COVER

endmodule

bind fa_flush_unit fa_flush_unit_cov u_flush_unit_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .live    (live_q),
    .sent    (sent_q),
    .deps_met(deps_met),
    .waiting (waiting),
    .room    (room),
    .wr_valid(wr_valid),
    .src_pend(src_pend)
);
