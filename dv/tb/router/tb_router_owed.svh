// Owed requesters at the north output of (1,1)

// South departures on north when each south spike arrived, by spike id
longint owed_south_out = 0;
longint owed_arrived_at[int unsigned];
longint owed_longest = 0;
int unsigned owed_longest_id = 0;
int owed_over_bound = 0;
string owed_detail = "";
bit owed_running = 0;

// South VC1 spikes in and out, sampled in the middle of each cycle. Only
// south sends VC1 spikes to north here, so every VC1 spike on north is one.
task automatic owed_watch(int bound);
  while (owed_running) begin
    @(negedge clk);
    if (in_valid[South] && ftype(in_flit[South]) == TypeSpike)
      owed_arrived_at[fid(in_flit[South])] = owed_south_out;
    if (out_valid[North] && out_vc[North] == 1 && ftype(out_flit[North]) == TypeSpike) begin
      int unsigned id = fid(out_flit[North]);
      longint waited;
      owed_south_out++;
      if (!owed_arrived_at.exists(id)) begin
        fail("owed_starvation", $sformatf("spike id %0d left north on VC1 but never came from south",
                                          id));
        continue;
      end
      waited = owed_south_out - owed_arrived_at[id];
      owed_arrived_at.delete(id);
      if (waited > owed_longest) begin
        owed_longest = waited;
        owed_longest_id = id;
      end
      if (waited > bound && owed_over_bound++ == 0)
        owed_detail = $sformatf("spike id %0d left north after %0d south departures", id, waited);
    end
  end
endtask

// North takes VC0 spikes that turn from east and west and VC1 spikes straight
// from south, each input offered a spike in every cycle. Eight credits that
// come back after three cycles keep room on both VCs at north. One south bank
// nominates north per cycle, the two in turn, and the group arbiter alternates
// VC0 and VC1 while both ask, so the south bank whose turns fall on the VC0
// cycles always loses at the group level. Its held slot is then owed and keeps
// the other bank out of VC1 for one cycle, which moves it onto the VC1 cycles.
//
// By our count a south spike leaves within 21 south departures of its
// arrival. Its bank's slot pointer serves each of the other 3 slots of the
// bank at most twice before it, and the owed rule lets the other bank take at
// most two grants between two grants to ours. We check 32, which leaves room
// for the arbiter order at the start of the load.
task automatic test_owed_starvation();
  int tree = 1400;
  int load = 3000;
  int bound = 32;
  int step = step_now;

  reset_plan();
  set_entry(tree, 1 << North);
  configure(4, 4, 1, 1, 'hF);
  set_credit_delay(North, 3, 3);
  traced.delete();
  feed_union = 0;
  feed_step = step;
  feed_all(0);
  watch_port = -1;
  start_tracing();
  owed_arrived_at.delete();
  owed_south_out = 0;
  owed_longest = 0;
  owed_over_bound = 0;
  owed_running = 1;

  fork
    owed_watch(bound);
  join_none
  repeat (load) begin
    @(negedge clk);
    if (peer_queued(East, 0) == 0) void'(offer(East, 0, tree));
    if (peer_queued(West, 0) == 0) void'(offer(West, 0, tree));
    if (peer_queued(South, 1) == 0) void'(offer(South, 1, tree));
  end

  // Spikes still waiting at the end of the load
  foreach (owed_arrived_at[id]) begin
    longint waited = owed_south_out - owed_arrived_at[id];
    if (waited > owed_longest) begin
      owed_longest = waited;
      owed_longest_id = id;
    end
    if (waited > bound && owed_over_bound++ == 0)
      owed_detail = $sformatf("spike id %0d still waits after %0d south departures", id, waited);
  end
  $display("%0d south spikes left north in %0d cycles, longest wait %0d south departures (spike id %0d, bound %0d)",
           owed_south_out, load, owed_longest, owed_longest_id, bound);
  if (owed_over_bound != 0)
    fail("owed_starvation", $sformatf("%0d south spikes over the bound, first %s", owed_over_bound,
                                      owed_detail));

  close_step(step);
  owed_running = 0;
  step_now++;
  final_checks();
endtask
