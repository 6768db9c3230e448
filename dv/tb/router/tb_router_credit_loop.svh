// One-credit loops of a torus output

// Watched output VC, the spikes of the flow still in the router and the
// credit pulses they wait for
int     loop_port = East;
int     loop_inputs = 0;
bit     loop_running = 0;
longint loop_arrived[int unsigned];
longint loop_pulses[$];
longint loop_last_out = -1;
int     loop_checked = 0;
int     loop_late = 0;
string  loop_first_late = "";
string  loop_gaps = "";
int     loop_both_held = 0;
string  loop_failures[$];

// Both banks of the local input hold a slot for VC0 of the watched output
function automatic bit local_banks_hold(int port);
  return dut.router.g_input[Local].u_input_slice.u_alloc_in.hold_q[0][port][0] &&
      dut.router.g_input[Local].u_input_slice.u_alloc_in.hold_q[1][port][0];
endfunction

// Arrivals, departures and credit pulses, sampled in the middle of each cycle.
// A spike of the flow that is in the router when a pulse comes waits for that
// credit, and the rule of "Torus links" puts a flit on the link exactly three
// cycles after the pulse.
task automatic loop_watch();
  while (loop_running) begin
    @(negedge clk);
    if (loop_inputs[Local] && inj_tvalid && inj_tready && ftype(inj_tdata) == TypeSpike &&
        traced.exists(fid(inj_tdata)))
      loop_arrived[fid(inj_tdata)] = cycle;
    for (int p = 0; p < 4; p++)
      if (loop_inputs[p] && in_valid[p] && ftype(in_flit[p]) == TypeSpike &&
          traced.exists(fid(in_flit[p])))
        loop_arrived[fid(in_flit[p])] = cycle;

    if (out_valid[loop_port] && out_vc[loop_port] == 0 && ftype(out_flit[loop_port]) == TypeSpike)
    begin
      int unsigned id = fid(out_flit[loop_port]);
      if (loop_last_out >= 0) loop_gaps = {loop_gaps, $sformatf(" %0d", cycle - loop_last_out)};
      loop_last_out = cycle;
      loop_arrived.delete(id);
      if (loop_pulses.size() != 0) begin
        longint pulse = loop_pulses.pop_front();
        loop_checked++;
        if (cycle != pulse + 3 && loop_late++ == 0)
          loop_first_late = $sformatf(
              "spike id %0d left %s in cycle %0d, %0d cycles after the credit pulse of cycle %0d",
              id, port_name(loop_port), cycle, cycle - pulse, pulse);
      end
    end

    // A pulse with no spike of the flow in the router frees a credit that
    // nobody waits for
    if (out_credit[loop_port][0] && loop_arrived.size() != 0) begin
      loop_pulses.push_back(cycle);
      if (loop_inputs[Local] && local_banks_hold(loop_port)) loop_both_held++;
    end
  end
endtask

// Spikes offered back to back on each given input, all for VC0 of one output,
// with one credit on every output. The neighbour returns each credit three
// cycles after the flit, so every spike after the first waits for a credit.
task automatic loop_phase(string name, int counts[5], int out_port, int tree,
                          int min_both_held = 0);
  int step = step_now;
  int total = 0;
  int inputs = 0;

  foreach (counts[p]) if (counts[p] != 0) inputs |= 1 << p;

  reset_plan();
  set_entry(tree, 1 << out_port);
  foreach (router_credits[p]) router_credits[p] = 1;
  configure(4, 4, 1, 1, (inputs & 'hF) | 1 << out_port);
  set_credit_delay(out_port, 3, 3);
  traced.delete();
  feed_union = 0;
  feed_step = step;
  feed_all(0);
  start_tracing();

  loop_port = out_port;
  loop_inputs = inputs;
  loop_arrived.delete();
  loop_pulses.delete();
  loop_last_out = -1;
  loop_checked = 0;
  loop_late = 0;
  loop_gaps = "";
  loop_both_held = 0;
  loop_running = 1;
  fork
    loop_watch();
  join_none

  @(negedge clk);
  foreach (counts[p]) begin
    repeat (counts[p]) void'(offer(p, 0, tree));
    total += counts[p];
  end
  while (peer_received(out_port, 0) < total) @(posedge clk);
  repeat (8) @(posedge clk);
  loop_running = 0;
  @(posedge clk);

  $display("%s: %0d spikes on %s VC0, gaps%s", name, total, port_name(out_port), loop_gaps);
  if (inputs[Local])
    $display("%s: both local banks held a slot for %s at %0d credit pulses", name,
             port_name(out_port), loop_both_held);
  if (loop_checked != total - 1)
    loop_failures.push_back($sformatf("%s: %0d spikes waited for a credit, expected %0d", name,
                                      loop_checked, total - 1));
  if (loop_both_held < min_both_held)
    loop_failures.push_back($sformatf(
        "%s: both local banks held a slot at %0d credit pulses, the case needs %0d", name,
        loop_both_held, min_both_held));
  if (loop_late != 0)
    loop_failures.push_back($sformatf(
        "%s: %0d of %0d spikes not on the link three cycles after their credit, first %s", name,
        loop_late, loop_checked, loop_first_late));

  close_step(step);
  step_now++;
  final_checks();
  set_credit_delay(out_port, 1, 1);
endtask

// Every phase runs before the test fails, so the log shows all of them
task automatic test_one_credit_loop();
  loop_failures.delete();
  loop_phase("core to east", '{0, 0, 0, 0, 12}, East, 1);
  loop_phase("west to north", '{0, 12, 0, 0, 0}, North, 2);
  loop_phase("core and west to east", '{0, 12, 0, 0, 12}, East, 3, 2);
  loop_phase("core and a short west burst to east", '{0, 4, 0, 0, 12}, East, 4, 1);
  foreach (loop_failures[i]) fail("one_credit_loop", loop_failures[i]);
endtask
