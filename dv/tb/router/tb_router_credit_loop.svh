// One-credit loops of torus outputs

// Watched output VCs, the spikes still in the router that need each of them
// and the credit pulses they wait for
int     loop_ports = 0;
int     loop_inputs = 0;
bit     loop_running = 0;
longint loop_arrived[4][int unsigned];
longint loop_pulses[4][$];
int     loop_pulse_count[4];
longint loop_last_out[4];
int     loop_departed[4];
int     loop_checked[4];
int     loop_late[4];
string  loop_first_late[4];
string  loop_gaps[4];
int     loop_both_held = 0;
string  loop_crossed[$];
string  loop_failures[$];

// Both banks of the local input hold a slot for VC0 of the watched output
function automatic bit local_banks_hold(int port);
  return dut.router.g_input[Local].u_input_slice.u_alloc_in.hold_q[0][port][0] &&
      dut.router.g_input[Local].u_input_slice.u_alloc_in.hold_q[1][port][0];
endfunction

// One local bank owed in VC0 at east or north while the other holds a slot
// for VC0 of the other output
function automatic bit local_owed_crossed();
  logic [1:0] east_owed = dut.router.g_output[East].u_output_slice.u_alloc_out.u_grant.owed_q[0][2*Local+:2];
  logic [1:0] north_owed = dut.router.g_output[North].u_output_slice.u_alloc_out.u_grant.owed_q[0][2*Local+:2];
  logic [1:0] east_held, north_held;
  for (int b = 0; b < 2; b++) begin
    east_held[b] = dut.router.g_input[Local].u_input_slice.u_alloc_in.hold_q[b][East][0];
    north_held[b] = dut.router.g_input[Local].u_input_slice.u_alloc_in.hold_q[b][North][0];
  end
  return (east_owed[0] && north_held[1]) || (east_owed[1] && north_held[0]) ||
      (north_owed[0] && east_held[1]) || (north_owed[1] && east_held[0]);
endfunction

function automatic void loop_arrival(int unsigned id);
  if (!traced.exists(id) || !expected.exists(id)) return;
  for (int p = 0; p < 4; p++)
    if (loop_ports[p] && expected[id].torus_mask[p]) loop_arrived[p][id] = cycle;
endfunction

function automatic void loop_departure(int port, int unsigned id);
  if (loop_last_out[port] >= 0)
    loop_gaps[port] = {loop_gaps[port], $sformatf(" %0d", cycle - loop_last_out[port])};
  loop_last_out[port] = cycle;
  loop_departed[port]++;
  loop_arrived[port].delete(id);
  if (loop_pulses[port].size() != 0) begin
    longint pulse = loop_pulses[port].pop_front();
    loop_checked[port]++;
    if (cycle != pulse + 3 && loop_late[port]++ == 0)
      loop_first_late[port] = $sformatf(
          "spike id %0d left %s in cycle %0d, %0d cycles after the credit pulse of cycle %0d",
          id, port_name(port), cycle, cycle - pulse, pulse);
  end
endfunction

// Arrivals, departures and credit pulses, sampled in the middle of each cycle.
// A spike that is in the router and still needs an output when a pulse comes
// there waits for that credit. In the cases of one_credit_loop the condition
// of "Torus links" holds, so a flit must be on the link exactly three cycles
// after the pulse. The cases of one_credit_cross and one_credit_clash send
// slots to two outputs, outside that condition, and hold the allocator to the
// same cycle.
task automatic loop_watch();
  while (loop_running) begin
    @(negedge clk);
    if (loop_inputs[Local] && inj_tvalid && inj_tready && ftype(inj_tdata) == TypeSpike)
      loop_arrival(fid(inj_tdata));
    for (int p = 0; p < 4; p++)
      if (loop_inputs[p] && in_valid[p] && ftype(in_flit[p]) == TypeSpike)
        loop_arrival(fid(in_flit[p]));

    for (int p = 0; p < 4; p++) begin
      if (!loop_ports[p]) continue;
      if (out_valid[p] && out_vc[p] == 0 && ftype(out_flit[p]) == TypeSpike)
        loop_departure(p, fid(out_flit[p]));

      // A pulse with no spike for the output in the router frees a credit
      // that nobody waits for
      if (out_credit[p][0] && loop_arrived[p].size() != 0) begin
        loop_pulses[p].push_back(cycle);
        loop_pulse_count[p]++;
        if (loop_inputs[Local] && local_banks_hold(p)) loop_both_held++;
        if (loop_ports[East] && loop_ports[North] && local_owed_crossed())
          loop_crossed.push_back($sformatf("%s pulse %0d (cycle %0d)", port_name(p),
                                           loop_pulse_count[p], cycle));
      end
    end
  end
endtask

// Tile (1,1) of a 4x4 torus with one credit per VC on every output. The
// neighbours at the watched outputs return each credit three cycles after
// the flit, so every spike after the first on an output waits for a credit.
task automatic loop_configure(int enables, int ports, int step);
  foreach (router_credits[p]) router_credits[p] = 1;
  configure(4, 4, 1, 1, enables);
  for (int p = 0; p < 4; p++) if (ports[p]) set_credit_delay(p, 3, 3);
  traced.delete();
  feed_union = 0;
  feed_step = step;
  feed_all(0);
  start_tracing();
endtask

task automatic loop_start(int inputs, int ports);
  loop_ports = ports;
  loop_inputs = inputs;
  for (int p = 0; p < 4; p++) begin
    loop_arrived[p].delete();
    loop_pulses[p].delete();
    loop_pulse_count[p] = 0;
    loop_last_out[p] = -1;
    loop_departed[p] = 0;
    loop_checked[p] = 0;
    loop_late[p] = 0;
    loop_first_late[p] = "";
    loop_gaps[p] = "";
  end
  loop_both_held = 0;
  loop_crossed.delete();
  loop_running = 1;
  fork
    loop_watch();
  join_none
endtask

task automatic loop_stop();
  repeat (8) @(posedge clk);
  loop_running = 0;
  @(posedge clk);
endtask

// Gaps of one watched output, and its failures kept for the end of the test
function automatic void loop_report(string name, int port, int waits);
  $display("%s: %0d spikes on %s VC0, gaps%s", name, loop_departed[port], port_name(port),
           loop_gaps[port]);
  if (loop_checked[port] != waits)
    loop_failures.push_back($sformatf("%s: %0d spikes waited for a credit at %s, expected %0d",
                                      name, loop_checked[port], port_name(port), waits));
  if (loop_late[port] != 0)
    loop_failures.push_back($sformatf(
        "%s: %0d of %0d spikes not on the link three cycles after their credit, first %s", name,
        loop_late[port], loop_checked[port], loop_first_late[port]));
endfunction

task automatic loop_close(int step);
  close_step(step);
  step_now++;
  final_checks();
  for (int p = 0; p < 4; p++) if (loop_ports[p]) set_credit_delay(p, 1, 1);
endtask

// Spikes offered back to back on each given input, all for VC0 of one output
task automatic loop_phase(string name, int counts[5], int out_port, int tree,
                          int min_both_held = 0);
  int step = step_now;
  int total = 0;
  int inputs = 0;

  foreach (counts[p]) if (counts[p] != 0) inputs |= 1 << p;

  reset_plan();
  set_entry(tree, 1 << out_port);
  loop_configure((inputs & 'hF) | 1 << out_port, 1 << out_port, step);
  loop_start(inputs, 1 << out_port);

  @(negedge clk);
  foreach (counts[p]) begin
    repeat (counts[p]) void'(offer(p, 0, tree));
    total += counts[p];
  end
  while (peer_received(out_port, 0) < total) @(posedge clk);
  loop_stop();

  loop_report(name, out_port, total - 1);
  if (inputs[Local])
    $display("%s: both local banks held a slot for %s at %0d credit pulses", name,
             port_name(out_port), loop_both_held);
  if (loop_both_held < min_both_held)
    loop_failures.push_back($sformatf(
        "%s: both local banks held a slot at %0d credit pulses, the case needs %0d", name,
        loop_both_held, min_both_held));

  loop_close(step);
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
