// Tests of the single-router testbench, included inside tb_router

int step_now = 0;

// A spike sent at once from a peer or the core, with its expectation
function automatic flit_t send_spike(int port, int vc, int step, int tree);
  flit_t flit = make_spike(step, tree, pos_x + 16, pos_y + 16, next_id++);
  peer_send_now(port, vc, step, flit);
  return flit;
endfunction

task automatic inject_spike_now(int step, int tree, output flit_t flit);
  flit = make_spike(step, tree, pos_x, pos_y, next_id++);
  expect_spike(Local, 0, step, flit);
  core.inject_spike(step, flit);
endtask

// Tokens of every enabled peer and of the core for one step, then wait for it
task automatic close_step(int step);
  for (int p = 0; p < 4; p++) if (port_enable[p]) peer_tokens(p, step);
  core.inject_token(step);
  while (!(step_done(step))) @(posedge clk);
endtask

function automatic int peer_received(int port, int vc);
  longint value;
  `GET_PEER(port, value, received[vc])
  return int'(value);
endfunction

function automatic void hold_credit(int port, int vc, bit hold);
  `SET_PEER(port, credit_hold[vc], hold)
endfunction

function automatic void set_credit_delay(int port, int low, int high);
  `SET_PEER(port, credit_delay_min, low)
  `SET_PEER(port, credit_delay_max, high)
endfunction

function automatic void reset_plan();
  table_shadow.delete();
  peer_plan.delete();
  core.plan.delete();
endfunction

function automatic int remaining_mask(flit_t flit);
  return expected.exists(fid(flit)) ? expected[fid(flit)].torus_mask : 0;
endfunction

// Every input, every mask, both spike VCs, at positions with and without datelines
task automatic test_unicast_multicast();
  int phases[4][5] = '{
      '{4, 4, 1, 1, 'hF},
      '{4, 4, 0, 0, 'hF},
      '{4, 4, 3, 3, 'hF},
      '{4, 4, 1, 1, 'hB}
  };
  foreach (phases[phase]) begin
    reset_plan();
    for (int channel = 0; channel < 9; channel++)
      for (int mask = 0; mask < 32; mask++) set_entry(channel * 32 + mask, mask);
    configure(phases[phase][0], phases[phase][1], phases[phase][2], phases[phase][3],
              phases[phase][4]);
    $display("phase %0d: tile (%0d,%0d), ports 0x%x, dateline outputs 0x%x", phase, pos_x, pos_y,
             port_enable, dateline_outputs);

    for (int p = 0; p < 4; p++)
      for (int vc = 0; vc < 2; vc++)
        if (live_vc(p, vc, 1))
          for (int mask = 0; mask < 32; mask++) begin
            void'(peer_spike(p, vc, step_now, (2 * p + vc) * 32 + mask));
            void'(peer_spike(p, vc, step_now + 1, (2 * p + vc) * 32 + mask));
          end
    for (int mask = 0; mask < 32; mask++) begin
      void'(core_spike(step_now, 8 * 32 + mask));
      void'(core_spike(step_now + 1, 8 * 32 + mask));
    end
    run_steps(step_now, 2);
    step_now += 2;
    final_checks();
    $display("phase %0d: %0d torus branches checked, %0d core deliveries", phase, branches_seen,
             core.delivered);
  end
endtask

// Three cycles from every input to every output on an idle router
task automatic test_latency();
  string rows[int unsigned];
  string labels[$];
  int table_of[string][5];
  bit multicast_of[int unsigned];
  flit_t flit;
  int step = step_now;

  reset_plan();
  for (int out = 0; out < 5; out++) set_entry(out, 1 << out);
  set_entry(5, 'h1F);
  configure(4, 4, 1, 1, 'hF);
  log_latency = 1;
  core.ready_percent = 100;

  for (int p = 0; p < 5; p++)
    for (int vc = 0; vc < (p == Local ? 1 : 2); vc++) begin
      string label = p == Local ? "local" : $sformatf("%s VC%0d", port_name(p), vc);
      labels.push_back(label);
      for (int out = 0; out < 5; out++) table_of[label][out] = -1;
      for (int tree = 0; tree < 6; tree++) begin
        int vc1;
        int turns;
        int disabled;
        int no_branch;
        if (spike_branches(p, vc, table_shadow[tree], port_enable, dateline_outputs, vc1, turns,
                           disabled, no_branch) == 0)
          continue;
        if (p == Local) inject_spike_now(step, tree, flit);
        else flit = send_spike(p, vc, step, tree);
        rows[fid(flit)] = label;
        multicast_of[fid(flit)] = tree == 5;
        repeat (20) @(posedge clk);
      end
    end
  close_step(step);
  step_now++;

  foreach (latencies[i]) begin
    string label = rows[latencies[i].id];
    if (latencies[i].latency != 3)
      fail("latency", $sformatf("%s to %s: %0d cycles%s", label, port_name(latencies[i].out_port),
                                latencies[i].latency,
                                multicast_of[latencies[i].id] ? " (multicast)" : ""));
    if (!multicast_of[latencies[i].id]) table_of[label][latencies[i].out_port] = int'(latencies[i].latency);
    else if (table_of[label][latencies[i].out_port] < 0)
      table_of[label][latencies[i].out_port] = int'(latencies[i].latency);
  end

  $display("Latency in cycles (input to output, idle router)");
  $display("%-10s %6s %6s %6s %6s %6s", "input", "east", "west", "north", "south", "local");
  foreach (labels[i]) begin
    string line = $sformatf("%-10s", labels[i]);
    for (int out = 0; out < 5; out++)
      line = {line, table_of[labels[i]][out] < 0 ? "      -" :
                    $sformatf(" %6d", table_of[labels[i]][out])};
    $display("%s", line);
  end
  $display("%0d latency samples", latencies.size());
  if (latencies.size() == 0) fail("latency", "no latency sample taken");
  final_checks();
endtask

// One branch blocked for thousands of cycles, the others keep flowing
task automatic test_blocked_branch();
  flit_t multicast[$];
  flit_t others[$];
  int step = step_now;
  int waiting = 0;

  reset_plan();
  set_entry(10, 'h15);
  set_entry(11, 'h04);
  set_entry(12, 'h08);
  configure(4, 4, 1, 1, 'hF);
  hold_credit(East, 0, 1);

  for (int i = 0; i < 12; i++) multicast.push_back(send_spike(West, 0, step, 10));
  for (int i = 0; i < 20; i++) begin
    others.push_back(send_spike(West, 1, step, 11));
    others.push_back(send_spike(West, 1, step, 12));
  end
  fork
    close_step(step);
  join_none
  repeat (4000) @(posedge clk);

  foreach (multicast[i]) begin
    int left = remaining_mask(multicast[i]);
    if (left == (1 << East)) waiting++;
    else if (left != 0)
      fail("blocked_branch", $sformatf("multicast id %0d still waits on outputs 0x%x",
                                       fid(multicast[i]), left));
    if (core.side_step.exists(multicast[i]))
      fail("blocked_branch", $sformatf("multicast id %0d not ejected while east is blocked",
                                       fid(multicast[i])));
  end
  foreach (others[i])
    if (remaining_mask(others[i]) != 0)
      fail("blocked_branch", $sformatf("spike id %0d of the same input held by the blocked branch",
                                       fid(others[i])));
  if (peer_received(East, 0) != router_credits[East])
    fail("blocked_branch", $sformatf("east received %0d VC0 flits with %0d credits",
                                     peer_received(East, 0), router_credits[East]));
  if (waiting != 12 - router_credits[East])
    fail("blocked_branch", $sformatf("%0d east branches wait, expected %0d", waiting,
                                     12 - router_credits[East]));
  $display("after 4000 blocked cycles: %0d east branches wait, other branches all delivered",
           waiting);

  hold_credit(East, 0, 0);
  while (!(step_done(step))) @(posedge clk);
  step_now++;
  final_checks();
endtask

// VC0 of an output without credits while VC1 of the same output flows
task automatic test_credit_exhaustion();
  flit_t on_vc1[$];
  int step = step_now;

  reset_plan();
  set_entry(20, 'h01);
  configure(4, 4, 1, 1, 'hF);
  hold_credit(East, 0, 1);

  for (int i = 0; i < 20; i++) void'(send_spike(West, 0, step, 20));
  for (int i = 0; i < 40; i++) on_vc1.push_back(send_spike(West, 1, step, 20));
  fork
    begin
      flit_t flit;
      for (int i = 0; i < 10; i++) inject_spike_now(step, 20, flit);
    end
  join_none
  repeat (3000) @(posedge clk);

  foreach (on_vc1[i])
    if (remaining_mask(on_vc1[i]) != 0)
      fail("credit_exhaustion", $sformatf("VC1 spike id %0d held while east VC0 has no credit",
                                          fid(on_vc1[i])));
  if (peer_received(East, 0) != router_credits[East])
    fail("credit_exhaustion", $sformatf("east received %0d VC0 flits with %0d credits",
                                        peer_received(East, 0), router_credits[East]));
  $display("east VC0 stopped at %0d flits, VC1 carried %0d", peer_received(East, 0),
           peer_received(East, 1));

  hold_credit(East, 0, 0);
  while (!(core.injected >= 10)) @(posedge clk);
  close_step(step);
  step_now++;
  final_checks();
endtask

// Slot A needs a VC1 credit that is missing, slot B of the same input has its VC0 credit
task automatic test_mixed_vc_zero_credit();
  flit_t slot_a;
  flit_t slot_b;
  longint delivered_before;
  int step = step_now;

  reset_plan();
  set_entry(30, 'h01);
  set_entry(31, 'h05);
  set_entry(32, 'h10);
  set_entry(33, 'h14);
  configure(4, 4, 1, 1, 'hF);

  // Torus output: use up the east VC1 credits
  hold_credit(East, 1, 1);
  for (int i = 0; i < router_credits[East]; i++) void'(send_spike(West, 1, step, 30));
  while (!(peer_received(East, 1) == router_credits[East])) @(posedge clk);
  slot_a = send_spike(West, 1, step, 31);
  repeat (4) @(posedge clk);
  slot_b = send_spike(West, 0, step, 30);
  repeat (500) @(posedge clk);
  if (remaining_mask(slot_a) != (1 << East))
    fail("mixed_vc_zero_credit", $sformatf("slot A waits on 0x%x, expected east only",
                                           remaining_mask(slot_a)));
  if (remaining_mask(slot_b) != 0)
    fail("mixed_vc_zero_credit", "slot B did not leave on east VC0");
  if (peer_received(East, 1) != router_credits[East])
    fail("mixed_vc_zero_credit", "east VC1 flit without a credit");
  hold_credit(East, 1, 0);
  while (!(remaining_mask(slot_a) == 0)) @(posedge clk);
  $display("torus variant: slot A east branch left after the VC1 credit returned");

  // Local output: ejection queue full behind a stalled core
  core.ready_stall = 1;
  repeat (2) @(posedge clk);
  delivered_before = core.delivered;
  for (int i = 0; i < 6; i++) void'(send_spike(West, 0, step, 32));
  repeat (100) @(posedge clk);
  slot_a = send_spike(West, 0, step, 33);
  repeat (4) @(posedge clk);
  slot_b = send_spike(West, 0, step, 30);
  repeat (500) @(posedge clk);
  if (remaining_mask(slot_a) != 0)
    fail("mixed_vc_zero_credit", "slot A north branch held by the full ejection queue");
  if (remaining_mask(slot_b) != 0)
    fail("mixed_vc_zero_credit", "slot B held by the full ejection queue");
  if (!core.side_step.exists(slot_a))
    fail("mixed_vc_zero_credit", "slot A ejected while the core withheld ej_tready");
  if (core.delivered != delivered_before)
    fail("mixed_vc_zero_credit", "ejection while ej_tready was low");
  core.ready_stall = 0;
  close_step(step);
  step_now++;
  $display("local variant: slot A local branch ejected after ej_tready returned");
  final_checks();
endtask

// Every spike followed at once by its token, with 1 and with 8 credits
task automatic test_token_follows_spike();
  int credits[2] = '{1, 8};
  int masks[5] = '{'h1E, 'h1D, 'h18, 'h14, 'h1F};
  foreach (credits[phase]) begin
    reset_plan();
    for (int p = 0; p < 5; p++) set_entry(50 + p, masks[p]);
    foreach (router_credits[p]) begin
      router_credits[p] = credits[phase];
      peer_credits[p] = credits[phase];
    end
    configure(4, 4, 1, 1, 'hF);
    core.max_gap = 0;
    for (int step = step_now; step < step_now + 40; step++) begin
      for (int p = 0; p < 4; p++)
        for (int vc = 0; vc < 2; vc++) if (live_vc(p, vc, 1)) void'(peer_spike(p, vc, step, 50 + p));
      void'(core_spike(step, 54));
    end
    run_steps(step_now, 40);
    step_now += 40;
    final_checks();
    $display("credits %0d: 40 steps released, %0d branches checked", credits[phase],
             branches_seen);
  end
  foreach (router_credits[p]) begin
    router_credits[p] = 8;
    peer_credits[p] = 8;
  end
endtask

// All five inputs offered a flit every cycle
task automatic test_saturation();
  int routes[5][4] = '{
      '{West, North, South, -1},
      '{East, North, South, -1},
      '{South, Local, -1, -1},
      '{North, Local, -1, -1},
      '{East, West, -1, -1}
  };
  int weights[5][4] = '{'{2, 1, 1, 0}, '{2, 1, 1, 0}, '{1, 1, 0, 0}, '{1, 1, 0, 0}, '{1, 1, 0, 0}};
  int per_input = 4000;
  int warmup = 500;
  int window = 2500;
  int step = step_now;
  bit low = 0;

  reset_plan();
  for (int out = 0; out < 5; out++) set_entry(60 + out, 1 << out);
  configure(4, 4, 1, 1, 'hF);
  for (int p = 0; p < 4; p++) set_credit_delay(p, 3, 3);
  core.ready_percent = 100;
  core.max_gap = 0;

  for (int p = 0; p < 5; p++) begin
    int total = 0;
    foreach (weights[p][k]) total += weights[p][k];
    for (int i = 0; i < per_input; i++) begin
      int draw = $urandom % total;
      int k = 0;
      while (draw >= weights[p][k]) begin
        draw -= weights[p][k];
        k++;
      end
      if (p == Local) void'(core_spike(step, 60 + routes[p][k]));
      else void'(peer_spike(p, $urandom % 2, step, 60 + routes[p][k]));
    end
  end

  fork
    run_steps(step, 1);
    begin
      repeat (warmup) @(posedge clk);
      measuring = 1;
      repeat (window) @(posedge clk);
      measuring = 0;
    end
  join
  step_now++;

  $display("Load over %0d cycles after %0d cycles of warm-up (output target 70%%)",
           measured_cycles, warmup);
  $display("%-6s %8s %8s", "port", "output", "input");
  for (int out = 0; out < 5; out++) begin
    real share = 100.0 * real'(busy_cycles[out]) / real'(measured_cycles);
    real taken = 100.0 * real'(taken_cycles[out]) / real'(measured_cycles);
    $display("%-6s %7.1f%% %7.1f%%", port_name(out), share, taken);
    if (share < 70.0) low = 1;
  end
  $display("local injection offered in %0.1f%% of the cycles",
           100.0 * real'(offered_cycles) / real'(measured_cycles));
  final_checks();
  if (low) fail("saturation", "an output is below 70% busy");
endtask

// The throughput target's own load: all five inputs saturated, each spike to
// one output drawn uniformly among those its input may reach
task automatic test_saturation_uniform();
  int routes[5][5] = '{
      '{West, North, South, Local, -1},
      '{East, North, South, Local, -1},
      '{South, Local, -1, -1, -1},
      '{North, Local, -1, -1, -1},
      '{East, West, North, South, Local}
  };
  int legal[5] = '{4, 4, 2, 2, 5};
  int warmup = 500;
  int window = 2500;
  int step = step_now;
  longint sent_in_window[4][2];
  longint injected_in_window;
  longint fewest_left;
  string low = "";

  // An input takes at most one spike per cycle, so queues of this length
  // cannot run dry before the window ends
  int per_queue = warmup + window;

  reset_plan();
  for (int out = 0; out < 5; out++) set_entry(60 + out, 1 << out);
  configure(4, 4, 1, 1, 'hF);
  for (int p = 0; p < 4; p++) set_credit_delay(p, 3, 3);
  core.ready_percent = 100;
  core.max_gap = 0;

  for (int p = 0; p < 4; p++)
    for (int vc = 0; vc < 2; vc++)
      for (int i = 0; i < per_queue; i++)
        void'(peer_spike(p, vc, step, 60 + routes[p][$urandom % legal[p]]));
  for (int i = 0; i < per_queue; i++)
    void'(core_spike(step, 60 + routes[Local][$urandom % legal[Local]]));

  fork
    run_steps(step, 1);
    begin
      repeat (warmup) @(posedge clk);
      measuring = 1;
      repeat (window) @(posedge clk);
      measuring = 0;
      for (int p = 0; p < 4; p++)
        for (int vc = 0; vc < 2; vc++) `GET_PEER(p, sent_in_window[p][vc], sent[vc])
      injected_in_window = core.injected;
    end
  join
  step_now++;

  $display("Uniform load over %0d cycles after %0d cycles of warm-up (output target 70%%)",
           measured_cycles, warmup);
  $display("%-6s %8s %8s", "port", "output", "input");
  for (int out = 0; out < 5; out++) begin
    real busy = 100.0 * real'(busy_cycles[out]) / real'(measured_cycles);
    real taken = 100.0 * real'(taken_cycles[out]) / real'(measured_cycles);
    $display("%-6s %7.1f%% %7.1f%%", port_name(out), busy, taken);
    if (busy < 70.0) low = {low, $sformatf(" %s %0.1f%%", port_name(out), busy)};
  end

  // The load itself: every queue still held spikes when the window closed
  fewest_left = per_queue - injected_in_window;
  for (int p = 0; p < 4; p++)
    for (int vc = 0; vc < 2; vc++) begin
      if (per_queue - sent_in_window[p][vc] < fewest_left)
        fewest_left = per_queue - sent_in_window[p][vc];
      if (sent_in_window[p][vc] >= per_queue)
        fail("load", $sformatf("%s VC%0d ran out of spikes in the window", port_name(p), vc));
    end
  $display("core offered a spike in %0d of %0d cycles, fewest spikes left in a queue %0d",
           offered_cycles, measured_cycles, fewest_left);
  if (injected_in_window >= per_queue || offered_cycles != measured_cycles)
    fail("load", $sformatf("core offered a spike in %0d of %0d cycles", offered_cycles,
                           measured_cycles));

  final_checks();
  if (low != "") fail("throughput", {"below 70% busy:", low});
endtask

// Steps that carry only tokens
task automatic test_step_no_spikes();
  reset_plan();
  configure(4, 4, 1, 1, 'hF);
  run_steps(step_now, 6);
  step_now += 6;
  final_checks();
  configure(4, 4, 0, 0, 'hF);
  run_steps(step_now, 6);
  step_now += 6;
  final_checks();
  $display("%0d token-only steps released", core.releases);
  if (core.releases != 12) fail("step_no_spikes", $sformatf("%0d releases", core.releases));
endtask

// Random multicast traffic with random credit delays and ejection back-pressure
task automatic test_random_traffic();
  int positions[5][3] = '{'{1, 1, 'hF}, '{0, 0, 'hF}, '{3, 3, 'hF}, '{2, 0, 'hF}, '{1, 2, 'h7}};
  int steps = 50;
  foreach (positions[phase]) begin
    bit stop_noise = 0;
    reset_plan();
    for (int tree = 0; tree < 64; tree++) set_entry(200 + tree, $urandom % 32);
    foreach (router_credits[p]) begin
      router_credits[p] = pick(1, 8);
      peer_credits[p] = pick(1, 8);
    end
    configure(4, 4, positions[phase][0], positions[phase][1], positions[phase][2]);
    for (int p = 0; p < 4; p++) begin
      set_credit_delay(p, 1, pick(1, 16));
      `SET_PEER(p, tx_idle_percent, pick(0, 40))
    end
    core.ready_percent = pick(30, 95);
    core.max_gap = pick(0, 6);

    for (int step = step_now; step < step_now + steps; step++) begin
      for (int p = 0; p < 4; p++)
        for (int i = pick(0, 14); i > 0 && port_enable[p]; i--) begin
          int vc = $urandom % 2;
          if (!live_vc(p, vc, 1)) vc = 1 - vc;
          void'(peer_spike(p, vc, step, 200 + $urandom % 64));
        end
      for (int i = pick(0, 14); i > 0; i--) void'(core_spike(step, 200 + $urandom % 64));
    end

    fork
      run_steps(step_now, steps);
      begin
        seed_branch();
        while (!stop_noise) begin
          int port;
          int vc;
          port = $urandom % 4;
          vc = $urandom % 2;
          repeat (pick(50, 600)) @(posedge clk);
          if (stop_noise) break;
          hold_credit(port, vc, 1);
          if ($urandom % 3 == 0) core.ready_stall = 1;
          repeat (pick(20, 400)) @(posedge clk);
          hold_credit(port, vc, 0);
          core.ready_stall = 0;
        end
      end
      begin
        while (!(core.releases >= step_now + steps)) @(posedge clk);
        stop_noise = 1;
      end
    join
    for (int p = 0; p < 4; p++)
      for (int vc = 0; vc < 2; vc++) hold_credit(p, vc, 0);
    core.ready_stall = 0;
    step_now += steps;
    final_checks();
    $display("phase %0d at (%0d,%0d): %0d steps, %0d branches, %0d core deliveries", phase, pos_x,
             pos_y, steps, branches_seen, core.delivered);
  end
endtask

// One APB access with its expected pslverr and wait cycles
task automatic access(bit write_access, int word, logic [31:0] data, logic [3:0] strb,
                      bit expect_error, string what, output logic [31:0] rdata);
  logic err;
  logic [13:0] addr = 14'((word << 2) | ($urandom % 4));
  if (write_access) apb.write(addr, data, strb, err);
  else apb.read(addr, rdata, err);
  if (err !== expect_error)
    fail("apb", $sformatf("%s: pslverr %b, expected %b", what, err, expect_error));
endtask

task automatic check_word(int word, logic [31:0] expected_value, logic [31:0] mask, string what);
  logic [31:0] data;
  access(0, word, 0, 0, 0, what, data);
  if ((data & mask) !== (expected_value & mask))
    fail("apb", $sformatf("%s: word 0x%03h reads 0x%08h, expected 0x%08h", what, word, data,
                          expected_value & mask));
endtask

task automatic write_expect(int word, logic [31:0] data, logic [3:0] strb, bit expect_error,
                            string what);
  logic [31:0] unused;
  access(1, word, data, strb, expect_error, what, unused);
endtask

// Reset values, access rights, strobes, locks and table wait states
task automatic test_apb_registers();
  logic [31:0] data;
  int unmapped[] = '{'h00F, 'h011, 'h01F, 'h02D, 'h03F, 'h100, 'h3FF, 'h800, 'hFFF};

  // Reset values
  check_word(RegId, IdValue, '1, "ID");
  check_word(RegCtrl, 0, 'h1, "CTRL reset");
  check_word(RegPosition, 0, 'hFFFF, "POSITION reset");
  check_word(RegSize, 0, 'hFFFF, "SIZE reset");
  check_word(RegPortEnable, 0, 'hF, "PORT_ENABLE reset");
  check_word(RegCredits, 'h8888, 'hFFFF, "CREDITS reset");
  check_word(RegFlush, 'h4, 'h01FF_000F, "FLUSH reset");
  check_word(RegFlushFlags, 0, 'h01FF_01FF, "FLUSH_FLAGS reset");
  check_word(RegRemoteCmd, 0, '1, "REMOTE_CMD reads as 0");
  check_word(RegRemoteStatus, 0, 'hFF, "REMOTE_STATUS reset");
  check_word(RegRemoteTimeout, 'h010000, 'hFF_FFFF, "REMOTE_TIMEOUT reset");
  check_word(RegErrStatus, 0, 'h1FFF, "ERR_STATUS reset");
  for (int n = 0; n < NumErrClasses; n++) check_word(RegErrCount + n, 0, 'hFFFF, "ERR_COUNT reset");
  if (apb.last_wait_cycles != 0) fail("apb", "control register read took wait states");

  // Read-only and unmapped words
  write_expect(RegId, 0, 'hF, 1, "write to ID");
  check_word(RegId, IdValue, '1, "ID after write");
  write_expect(RegFlushFlags, '1, 'hF, 1, "write to FLUSH_FLAGS");
  write_expect(RegRemoteStatus, '1, 'hF, 1, "write to REMOTE_STATUS");
  write_expect(RegRemoteRdata, '1, 'hF, 1, "write to REMOTE_RDATA");
  foreach (unmapped[i]) begin
    access(0, unmapped[i], 0, 0, 1, $sformatf("read of unmapped 0x%03h", unmapped[i]), data);
    write_expect(unmapped[i], '1, 'hF, 1, $sformatf("write of unmapped 0x%03h", unmapped[i]));
  end
  for (int n = 0; n < NumErrClasses; n++) write_expect(RegErrCount + n, '1, 'hF, 0, "ERR_COUNT write");

  // Plain registers and byte strobes
  write_expect(RegCtrl, 1, 'hF, 0, "CTRL write");
  check_word(RegCtrl, 1, 'h1, "CTRL");
  write_expect(RegCtrl, 0, 'hF, 0, "CTRL write");
  write_expect(RegRemoteDest, 'h0000_0302, 'hF, 0, "REMOTE_DEST write");
  write_expect(RegRemoteDest, 'h0000_0A0B, 'h1, 0, "REMOTE_DEST low byte");
  check_word(RegRemoteDest, 'h0000_030B, 'hFFFF, "REMOTE_DEST strobes");
  write_expect(RegRemoteAddr, 'h0000_0ABC, 'hF, 0, "REMOTE_ADDR write");
  check_word(RegRemoteAddr, 'h0ABC, 'hFFF, "REMOTE_ADDR");
  write_expect(RegRemoteWdata, 'h1234_5678, 'hF, 0, "REMOTE_WDATA write");
  write_expect(RegRemoteWdata, 'hAA00_00BB, 'h9, 0, "REMOTE_WDATA bytes 0 and 3");
  check_word(RegRemoteWdata, 'hAA34_56BB, '1, "REMOTE_WDATA strobes");
  write_expect(RegRemoteTimeout, 'h0012_3456, 'hF, 0, "REMOTE_TIMEOUT write");
  check_word(RegRemoteTimeout, 'h12_3456, 'hFF_FFFF, "REMOTE_TIMEOUT");
  write_expect(RegRemoteTimeout, 'h0001_0000, 'hF, 0, "REMOTE_TIMEOUT restore");

  // Lock A
  write_expect(RegPosition, 'h0201, 'hF, 0, "POSITION with ports disabled");
  write_expect(RegSize, 'h0303, 'hF, 0, "SIZE with ports disabled");
  write_expect(RegPosition, 'hFF03, 'h1, 0, "POSITION low byte");
  check_word(RegPosition, 'h0203, 'hFFFF, "POSITION strobes");
  write_expect(RegPortEnable, 'h1, 'hF, 0, "enable east");
  write_expect(RegPosition, 'h0101, 'hF, 1, "POSITION with east enabled");
  write_expect(RegSize, 'h0101, 'hF, 1, "SIZE with east enabled");
  check_word(RegPosition, 'h0203, 'hFFFF, "POSITION kept under lock A");
  check_word(RegSize, 'h0303, 'hFFFF, "SIZE kept under lock A");

  // Lock B, with east still enabled
  write_expect(RegCredits, 'h8884, 'hF, 1, "CREDITS change of an enabled port");
  write_expect(RegCredits, 'h8848, 'hF, 0, "CREDITS change of a disabled port");
  check_word(RegCredits, 'h8848, 'hFFFF, "CREDITS");
  write_expect(RegCredits, 'h8808, 'hF, 1, "CREDITS field 0");
  write_expect(RegCredits, 'h8898, 'hF, 1, "CREDITS field 9");
  write_expect(RegCredits, 'h1000, 'h2, 1, "CREDITS byte 1 with a zero field");
  check_word(RegCredits, 'h8848, 'hFFFF, "CREDITS after refused writes");
  write_expect(RegCredits, 'h1148, 'h2, 0, "CREDITS byte 1");
  check_word(RegCredits, 'h1148, 'hFFFF, "CREDITS byte 1 write");

  // Lock C
  write_expect(RegFlush, 'h1, 'hF, 1, "FLUSH.PARITY with a port enabled");
  check_word(RegFlush, 'h4, 'hF, "FLUSH kept under lock C");
  write_expect(RegPortEnable, 'h0, 'hF, 0, "disable east");
  write_expect(RegFlush, 'h1, 'hF, 0, "FLUSH.PARITY with ports disabled");
  check_word(RegFlush, 'hD, 'hF, "FLUSH.PARITY and INJ_PARITY after write");
  write_expect(RegFlush, 'h0, 'hF, 0, "FLUSH.PARITY back to 0");
  check_word(RegFlush, 'h4, 'hF, "FLUSH after write");
  write_expect(RegCredits, 'h8888, 'hF, 0, "CREDITS restore");

  // Table window: strobes, zero bits 7:5 and wait states
  write_expect(RegTable + 3, 'h0403_0201, 'hF, 0, "table word write");
  if (apb.last_wait_cycles < 1)
    fail("apb", $sformatf("table write took %0d wait states", apb.last_wait_cycles));
  write_expect(RegTable + 3, 'hFFFF_FFFF, 'h5, 0, "table write bytes 0 and 2");
  check_word(RegTable + 3, 'h041F_021F, '1, "table strobes and bits 7:5");
  if (apb.last_wait_cycles < 2)
    fail("apb", $sformatf("table read took %0d wait states", apb.last_wait_cycles));
  write_expect(RegTable + 'h3FF, 'h1F10_0807, 'hF, 0, "last table word");
  check_word(RegTable + 'h3FF, 'h1F10_0807, '1, "last table word");

  // Errors so far: none
  check_word(RegErrStatus, 0, 'h1FFF, "ERR_STATUS after register tests");
  write_expect(RegErrStatus, 'h1FFF, 'hF, 0, "ERR_STATUS clear");
endtask

// Reads of table words and registers while the driver changes pwdata in
// every cycle of each read, which APB4 allows
task automatic test_apb_read_pwdata();
  logic [31:0] table_value[int];
  logic [31:0] remote_wdata = $urandom;
  int words[$] = '{RegTable + 3, RegTable, RegTable + 'h3FF};
  longint waits_changed = 0;
  longint waits_held = 0;
  bit watching = 1;

  // Table words with every strobe set
  while (words.size() < 16) words.push_back(RegTable + $urandom % 1024);
  foreach (words[i]) begin
    logic [31:0] value = $urandom;
    write_expect(words[i], value, 'hF, 0, $sformatf("table word 0x%03h", words[i]));
    table_value[words[i]] = value & 32'h1F1F_1F1F;
  end

  // Registers
  write_expect(RegPosition, 'h0201, 'hF, 0, "POSITION");
  write_expect(RegSize, 'h0303, 'hF, 0, "SIZE");
  write_expect(RegCredits, 'h5678, 'hF, 0, "CREDITS");
  write_expect(RegRemoteWdata, remote_wdata, 'hF, 0, "REMOTE_WDATA");

  fork
    begin
      foreach (table_value[word]) begin
        check_word(word, table_value[word], '1, $sformatf("table word 0x%03h", word));
        if (apb.last_wait_cycles < 2)
          fail("apb", $sformatf("read of table word 0x%03h took %0d wait states", word,
                                apb.last_wait_cycles));
      end
      check_word(RegId, IdValue, '1, "ID");
      check_word(RegPosition, 'h0201, 'hFFFF, "POSITION");
      check_word(RegSize, 'h0303, 'hFFFF, "SIZE");
      check_word(RegCredits, 'h5678, 'hFFFF, "CREDITS");
      check_word(RegRemoteWdata, remote_wdata, '1, "REMOTE_WDATA");
      check_word(RegRemoteTimeout, 'h010000, 'hFF_FFFF, "REMOTE_TIMEOUT reset");
      check_word(RegErrStatus, 0, 'h1FFF, "ERR_STATUS");
      watching = 0;
    end

    // Every wait state of a read is followed by a new pwdata
    begin
      logic [31:0] last_pwdata = 0;
      bit was_waiting = 0;
      while (watching) begin
        @(negedge clk);
        if (was_waiting) begin
          if (pwdata != last_pwdata) waits_changed++;
          else waits_held++;
        end
        was_waiting = psel && penable && !pwrite && !pready;
        last_pwdata = pwdata;
      end
    end
  join

  $display("%0d table words and 7 registers read, %0d read wait states, pwdata new after %0d",
           table_value.size(), waits_changed + waits_held, waits_changed);
  if (waits_held != 0 || waits_changed < 2 * table_value.size())
    fail("apb_read_pwdata", $sformatf("pwdata held after %0d read wait states, new after %0d",
                                      waits_held, waits_changed));
endtask

// Every error class provoked at the ports, with counters and sticky bits
task automatic test_errors();
  int step = step_now;
  logic [31:0] data;
  flit_t flit;

  // Tile (0,0): west and south inputs are dateline inputs, north is disabled
  reset_plan();
  set_entry(80, (1 << West) | (1 << Local));
  set_entry(81, (1 << North) | (1 << Local));
  set_entry(82, 0);
  set_entry(83, 1 << West);
  set_entry(84, 1 << Local);
  configure(4, 4, 0, 0, 'hB);

  // CREDIT_OVERFLOW: a credit on a full counter
  `SET_PEER(East, spurious[0], 1)
  fa_ref_add_errors(pos_x, pos_y, ErrCreditOverflow, 1);
  repeat (10) @(posedge clk);

  // TURN, DISABLED_BRANCH and NO_BRANCH at the route stage
  void'(send_spike(West, 1, step, 80));
  void'(send_spike(East, 0, step, 81));
  void'(send_spike(East, 0, step, 82));

  // BAD_VC: VC3 takes no slot
  `ON_PEER(East, force_send(3, make_spike(step, 84, 9, 9, next_id++)))
  fa_ref_add_errors(pos_x, pos_y, ErrBadVc, 1);

  // BAD_TYPE: management flit on VC0, spike on VC2, management type from the core
  `ON_PEER(East, send(0, make_mgmt(TypeWrite, 0, 0, RegCtrl, 0, 0)))
  `ON_PEER(East, send(2, make_spike(step, 84, 9, 9, next_id++)))
  core.inject_raw(make_mgmt(TypeWrite, 0, 0, RegCtrl, 0, 1), step);
  fa_ref_add_errors(pos_x, pos_y, ErrBadType, 3);

  // DEAD_CHANNEL: a flit at the disabled north port, and VC0 on the west dateline input
  `ON_PEER(North, force_send(0, make_spike(step, 84, 9, 9, next_id++)))
  fa_ref_add_errors(pos_x, pos_y, ErrDeadChannel, 1);
  `SET_PEER(West, allow_dead, 1)
  void'(send_spike(West, 0, step, 84));

  // UNDELIVERABLE: outside the torus, and through the disabled north port
  `ON_PEER(East, send(2, make_mgmt(TypeWrite, 9, 0, RegRemoteWdata, 0, 0)))
  `ON_PEER(East, send(2, make_mgmt(TypeWrite, 0, 1, RegRemoteWdata, 0, 0)))
  fa_ref_add_errors(pos_x, pos_y, ErrUndeliverable, 2);

  // STRAY_RESPONSE and REMOTE_REJECT at the local management unit
  `ON_PEER(East, send(2, make_mgmt(TypeResponse, 0, 0, RegId, 0, 0)))
  fa_ref_add_errors(pos_x, pos_y, ErrStrayResponse, 1);
  `ON_PEER(East, send(2, make_mgmt(TypeWrite, 0, 0, RegId, 0, 'h1234)))
  fa_ref_add_errors(pos_x, pos_y, ErrRemoteReject, 1);

  // INJ_PARITY: a spike of the wrong parity from the core
  flit = make_spike(step + 1, 84, 0, 0, next_id++);
  core.inject_raw(flit, step);
  fa_ref_add_errors(pos_x, pos_y, ErrInjParity, 1);

  // SLOT_OVERFLOW: west output VC1 blocked, east input VC0 filled, one more forced
  hold_credit(West, 1, 1);
  for (int i = 0; i < router_credits[West] + 8; i++) void'(send_spike(East, 0, step, 83));
  while (peer_received(West, 1) < router_credits[West]) @(posedge clk);
  repeat (200) @(posedge clk);
  begin
    int left;
    `GET_PEER(East, left, tx_count[0])
    if (left != 0) fail("errors", $sformatf("east peer still holds %0d VC0 credits", left));
  end
  `ON_PEER(East, force_send(0, make_spike(step, 83, 9, 9, next_id++)))
  fa_ref_add_errors(pos_x, pos_y, ErrSlotOverflow, 1);
  repeat (20) @(posedge clk);
  hold_credit(West, 1, 0);

  // TOKEN_REPEAT: the west token twice before the step can retire
  `ON_PEER(West, send(1, make_token(step)))
  `ON_PEER(West, send(1, make_token(step)))
  fa_ref_add_errors(pos_x, pos_y, ErrTokenRepeat, 1);
  repeat (100) @(posedge clk);
  for (int p = 0; p < 4; p++) if (port_enable[p] && p != West) peer_tokens(p, step);
  core.inject_token(step);
  while (!step_done(step)) @(posedge clk);
  step_now++;
  final_checks();

  // Sticky bits clear one at a time, counters on any write
  write_expect(RegErrStatus, 1 << ErrTurn, 'hF, 0, "ERR_STATUS clear TURN");
  check_word(RegErrStatus, 'h1FFE, 'h1FFF, "ERR_STATUS after clearing TURN");
  check_word(RegErrCount + ErrTurn, 1, 'hFFFF, "ERR_COUNT0 kept when its status bit clears");
  write_expect(RegErrCount + ErrBadVc, 0, 'hF, 0, "ERR_COUNT3 write");
  check_word(RegErrCount + ErrBadVc, 0, 'hFFFF, "ERR_COUNT3 after a write");
  check_word(RegErrStatus, 'h1FFE, 'h1FFF, "ERR_STATUS after a counter write");
  write_expect(RegErrStatus, '1, 'hF, 0, "ERR_STATUS clear all");
  check_word(RegErrStatus, 0, 'h1FFF, "ERR_STATUS after clearing");
endtask

// Reset in the middle of random traffic, then a clean restart
task automatic test_reset_mid_traffic();
  logic [31:0] word_before;
  reset_plan();
  for (int tree = 0; tree < 32; tree++) set_entry(100 + tree, $urandom % 32);
  configure(4, 4, 1, 1, 'hF);
  for (int step = step_now; step < step_now + 6; step++) begin
    for (int p = 0; p < 4; p++)
      for (int i = pick(4, 12); i > 0; i--) void'(peer_spike(p, $urandom % 2, step, 100 + $urandom % 32));
    for (int i = pick(4, 12); i > 0; i--) void'(core_spike(step, 100 + $urandom % 32));
  end
  apb.read_word(RegTable + 100 / 4, word_before);

  fork
    run_steps(step_now, 6);
    begin
      seed_branch();
      while (core.releases < step_now + 2) @(posedge clk);
      repeat (pick(5, 40)) @(posedge clk);
    end
  join_any
  disable fork;
  $display("reset at cycle %0d after %0d releases", cycle, core.releases);
  rst_n <= 0;
  repeat (8) @(posedge clk);
  for (int p = 0; p < 4; p++) `ON_PEER(p, stop())
  expected.delete();
  peer_plan.delete();
  core.plan.delete();
  core.restart(0);
  rst_n <= 1;
  step_now = 0;

  // Reset values, and the table keeps its contents
  check_word(RegCtrl, 0, 'h1, "CTRL after reset");
  check_word(RegPortEnable, 0, 'hF, "PORT_ENABLE after reset");
  check_word(RegFlush, 'h4, 'h01FF_000F, "FLUSH after reset");
  check_word(RegFlushFlags, 0, 'h01FF_01FF, "FLUSH_FLAGS after reset");
  check_word(RegErrStatus, 0, 'h1FFF, "ERR_STATUS after reset");
  check_word(RegTable + 100 / 4, word_before, '1, "table word kept through reset");

  configure(4, 4, 1, 1, 'hF);
  for (int step = 0; step < 4; step++) begin
    for (int p = 0; p < 4; p++)
      for (int i = pick(2, 8); i > 0; i--) void'(peer_spike(p, $urandom % 2, step, 100 + $urandom % 32));
    for (int i = pick(2, 8); i > 0; i--) void'(core_spike(step, 100 + $urandom % 32));
  end
  run_steps(0, 4);
  step_now = 4;
  final_checks();
endtask

// APB, an injection and a link flit in the first cycle after reset
task automatic test_first_cycle_access();
  logic [31:0] data;
  logic err;
  flit_t early;
  reset_plan();
  set_entry(70, 1 << Local);
  configure(4, 4, 1, 1, 'hF);
  for (int p = 0; p < 4; p++) `ON_PEER(p, stop())
  rst_n <= 0;
  repeat (6) @(posedge clk);

  // Stimulus set up in mid-cycle, so that it is driven from the last edge of reset
  @(negedge clk);
  early = make_spike(0, 70, 1, 1, next_id++);
  core.present_in_reset = 1;
  void'(core.queue_beat(early, 0, 1, 0));
  `SET_PEER(East, force_in_reset, 1)
  `ON_PEER(East, force_send(0, make_spike(0, 70, 5, 5, next_id++)))
  @(posedge clk);
  rst_n <= 1;
  apb.transfer(0, 14'(RegId << 2), 0, 0, data, err, 1);
  core.present_in_reset = 0;
  `SET_PEER(East, force_in_reset, 0)
  if (err || data != IdValue)
    fail("first_cycle", $sformatf("ID read in the first cycle: 0x%08h, pslverr %b", data, err));
  if (apb.last_wait_cycles != 0)
    fail("first_cycle", $sformatf("ID read waited %0d cycles", apb.last_wait_cycles));
  repeat (5) @(posedge clk);
  if (core.accepted != core.queued - 1)
    fail("first_cycle", "injection accepted before CTRL.ENABLE");
  check_word(RegErrCount + ErrDeadChannel, 1, 'hFFFF, "DEAD_CHANNEL after a flit in the first cycle");
  check_word(RegErrStatus, 1 << ErrDeadChannel, 'h1FFF, "ERR_STATUS after the first cycle");

  // The held beat goes in once the tile is up
  configure(4, 4, 1, 1, 'hF);
  step_now = 0;
  close_step(0);
  step_now = 1;
  final_checks();
  if (core.delivered != 1) fail("first_cycle", $sformatf("%0d deliveries, expected 1", core.delivered));
endtask

// Remote writes pile up behind held VC2 credits on each output until the local
// VC2 pool is full, then a remote read of this tile's own ID
task automatic wait_remote_idle(string what);
  logic [31:0] status;
  int polls = 0;
  do begin
    apb.read_word(RegRemoteStatus, status);
    if (++polls > 200) begin
      fail("remote", $sformatf("%s: REMOTE_STATUS still busy (0x%02h)", what, status[7:0]));
      return;
    end
  end while (status[0]);
endtask

task automatic test_vc2_backlog();
  int dest_x[4] = '{2, 0, 1, 1};
  int dest_y[4] = '{1, 1, 2, 0};
  logic [31:0] flush;
  reset_plan();
  configure(4, 4, 1, 1, 'hF);
  for (int p = 0; p < 4; p++) begin
    int backlog = router_credits[p] + 8;
    hold_credit(p, 2, 1);
    write_expect(RegRemoteDest, 32'(dest_y[p] << 8 | dest_x[p]), 'hF, 0, "REMOTE_DEST");
    write_expect(RegRemoteAddr, RegRemoteWdata, 'hF, 0, "REMOTE_ADDR");
    for (int n = 0; n < backlog; n++) begin
      write_expect(RegRemoteWdata, 32'(n), 'hF, 0, "REMOTE_WDATA");
      write_expect(RegRemoteCmd, 1, 'h1, 0, "remote write");
      wait_remote_idle($sformatf("remote write %0d toward %s", n, port_name(p)));
    end
    repeat (20) @(posedge clk);
    if (peer_received(p, 2) != router_credits[p])
      fail("remote", $sformatf("%s peer took %0d VC2 flits with %0d credits held back",
                               port_name(p), peer_received(p, 2), router_credits[p]));
    apb.read_word(RegFlush, flush);
    if (flush[2]) fail("remote", "FLUSH.EMPTY set with the local VC2 pool full");
    hold_credit(p, 2, 0);
    for (int wait_cycles = 0; peer_received(p, 2) < backlog && wait_cycles < 1000; wait_cycles++)
      @(posedge clk);
    if (peer_received(p, 2) != backlog)
      fail("remote", $sformatf("%s peer took %0d of %0d VC2 flits", port_name(p),
                               peer_received(p, 2), backlog));
  end

  // A read of this tile goes out of the local input and back through the local output
  write_expect(RegRemoteDest, 32'(pos_y << 8 | pos_x), 'hF, 0, "REMOTE_DEST own tile");
  write_expect(RegRemoteAddr, RegId, 'hF, 0, "REMOTE_ADDR of ID");
  write_expect(RegRemoteCmd, 2, 'h1, 0, "remote read");
  wait_remote_idle("remote read of the own tile");
  check_word(RegRemoteStatus, 'h2, 'hFF, "REMOTE_STATUS after the read");
  check_word(RegRemoteRdata, IdValue, '1, "REMOTE_RDATA of the own ID");
  final_checks();
endtask

// Table writes to the word of a tree in use, while spikes of that tree are routed.
// The writes change only a neighbouring entry, so the spikes keep their route.
task automatic test_table_write_traffic();
  int steps = 6;
  bit stop_writes = 0;
  int written = 0;
  logic [31:0] word;
  reset_plan();
  set_entry(200, (1 << East) | (1 << North) | (1 << Local));
  set_entry(201, 0);
  configure(4, 4, 1, 1, 'hF);
  for (int step = step_now; step < step_now + steps; step++) begin
    for (int p = 0; p < 4; p++)
      for (int i = pick(4, 10); i > 0; i--) void'(peer_spike(p, $urandom % 2, step, 200));
    for (int i = pick(4, 10); i > 0; i--) void'(core_spike(step, 200));
  end

  fork
    begin
      run_steps(step_now, steps);
      stop_writes = 1;
    end
    begin
      seed_branch();
      while (!stop_writes) begin
        written = pick(0, 31);
        write_expect(RegTable + 200 / 4, 32'(written << 8), 'h2, 0, "write of entry 201");
      end
    end
  join
  step_now += steps;
  final_checks();

  apb.read_word(RegTable + 200 / 4, word);
  if (word[7:0] != 8'((1 << East) | (1 << North) | (1 << Local)) || word[15:8] != 8'(written))
    fail("table", $sformatf("word of trees 200 to 203 reads 0x%08h after the writes", word));
endtask

function automatic void clear_vc2_log();
  for (int p = 0; p < 4; p++) begin
    vc2_out[p].delete();
    vc2_credit_bubble[p].delete();
  end
endfunction

// Next hop of a management flit at this tile, x first and the shorter way round
function automatic int mgmt_hop(int dest_x, int dest_y);
  int dx = (dest_x - pos_x + width) % width;
  int dy = (dest_y - pos_y + height) % height;
  if (dx != 0) return 2 * dx <= width ? East : West;
  if (dy != 0) return 2 * dy <= height ? North : South;
  return Local;
endfunction

// Wait for exactly one VC2 flit, on the given output only
task automatic expect_vc2_out(int port, flit_t flit, string what);
  int total;
  for (int wait_cycles = 0; vc2_out[port].size() == 0 && wait_cycles < 200; wait_cycles++)
    @(posedge clk);
  repeat (20) @(posedge clk);
  total = 0;
  for (int p = 0; p < 4; p++) total += vc2_out[p].size();
  if (vc2_out[port].size() == 0) begin
    fail("vc2", $sformatf("%s: no VC2 flit on the %s output", what, port_name(port)));
  end else begin
    if (vc2_out[port][0] != flit)
      fail("vc2", $sformatf("%s: %s output sent 0x%016h, expected 0x%016h", what,
                            port_name(port), vc2_out[port][0], flit));
    if (total != 1) fail("vc2", $sformatf("%s: %0d VC2 flits left, expected 1", what, total));
  end
  for (int p = 0; p < 4; p++) vc2_out[p].delete();
endtask

// Management flits from every torus input, straight, turning and to the local unit
task automatic test_vc2_paths();
  int in_ports[12] = '{East, East, East, East, West, West, West, West, North, North, South, South};
  int dest_xs[12] = '{0, 1, 1, 1, 2, 1, 1, 1, 1, 1, 1, 1};
  int dest_ys[12] = '{1, 2, 0, 1, 1, 2, 0, 1, 0, 1, 2, 1};
  int out_ports[12] = '{West, North, South, Local, East, North, South, Local, South, Local, North,
                        Local};
  reset_plan();
  configure(4, 4, 1, 1, 'hF);
  repeat (10) @(posedge clk);
  clear_vc2_log();

  for (int n = 0; n < 12; n++) begin
    string what = $sformatf("%s to %s", port_name(in_ports[n]),
                            out_ports[n] == Local ? "local" : port_name(out_ports[n]));
    if (mgmt_hop(dest_xs[n], dest_ys[n]) != out_ports[n])
      fail("tb", $sformatf("%s: destination (%0d,%0d) routes elsewhere", what, dest_xs[n],
                           dest_ys[n]));
    if (out_ports[n] == Local) begin
      // A write of REMOTE_TIMEOUT shows that the flit reached the responder
      logic [31:0] value = 32'(24'h100000 + 24'(n) * 24'h1111);
      logic [31:0] data;
      int polls = 0;
      `ON_PEER(in_ports[n], send(2, make_mgmt(TypeWrite, dest_xs[n], dest_ys[n], RegRemoteTimeout,
                                              0, value)))
      do begin
        apb.read_word(RegRemoteTimeout, data);
      end while (data[23:0] != value[23:0] && ++polls < 100);
      if (data[23:0] != value[23:0])
        fail("vc2", $sformatf("%s: REMOTE_TIMEOUT reads 0x%06h, expected 0x%06h", what,
                              data[23:0], value[23:0]));
      repeat (20) @(posedge clk);
      for (int p = 0; p < 4; p++)
        if (vc2_out[p].size() != 0)
          fail("vc2", $sformatf("%s: a VC2 flit left on the %s output", what, port_name(p)));
    end else begin
      flit_t flit = make_mgmt(TypeWrite, dest_xs[n], dest_ys[n], RegRemoteWdata, 0,
                              32'h5A00_0000 + 32'(n));
      `ON_PEER(in_ports[n], send(2, flit))
      expect_vc2_out(out_ports[n], flit, what);
    end
  end
  final_checks();

  // No output of this tile is a dateline output, so no credit may carry a bubble
  if (bubbles_without_credit != 0) fail("vc2", "bubble bit without a VC2 credit");
  for (int p = 0; p < 4; p++) begin
    if (vc2_credit_bubble[p].size() == 0)
      fail("vc2", $sformatf("no VC2 credit returned on the %s input", port_name(p)));
    foreach (vc2_credit_bubble[p][k])
      if (vc2_credit_bubble[p][k])
        fail("vc2", $sformatf("bubble bit on a VC2 credit of the %s input", port_name(p)));
  end
endtask

// Waits for the n-th VC2 credit returned on an input
task automatic wait_vc2_credits(int port, int count, string what);
  for (int wait_cycles = 0; vc2_credit_bubble[port].size() < count && wait_cycles < 200;
       wait_cycles++)
    @(posedge clk);
  if (vc2_credit_bubble[port].size() < count)
    fail("vc2", $sformatf("%s: %0d VC2 credits on the %s input, expected %0d", what,
                          vc2_credit_bubble[port].size(), port_name(port), count));
endtask

// The critical bubble at the dateline east output of (3,1): a straight flit takes
// the mark and the west input returns the bubble bit; a bubble from downstream
// gives the mark back, and an entering flit then needs a mark handoff upstream
task automatic test_vc2_mark();
  flit_t straight[3];
  flit_t entering;
  int requests;
  reset_plan();
  router_credits[East] = 2;
  configure(4, 4, 3, 1, 'hF);
  repeat (10) @(posedge clk);
  clear_vc2_log();
  for (int n = 0; n < 3; n++)
    straight[n] = make_mgmt(TypeWrite, 0, 1, RegRemoteWdata, 0, 32'hB000_0000 + 32'(n));
  entering = make_mgmt(TypeWrite, 0, 1, RegRemoteWdata, 0, 32'hC000_0000);
  if (mgmt_hop(0, 1) != East) fail("tb", "destination (0,1) does not route east");
  hold_credit(East, 2, 1);

  // The first straight flit takes the unmarked credit
  `ON_PEER(West, send(2, straight[0]))
  wait_vc2_credits(West, 1, "first straight flit");
  expect_vc2_out(East, straight[0], "first straight flit");

  // The second takes the mark, and its slot goes back as the bubble
  `ON_PEER(West, send(2, straight[1]))
  wait_vc2_credits(West, 2, "second straight flit");
  expect_vc2_out(East, straight[1], "second straight flit");
  vc2_log_check(West, 2'b10, 2, "straight flits");

  // Downstream hands the mark back with the first credit
  `SET_PEER(East, bubble_next, 1)
  hold_credit(East, 2, 0);
  repeat (20) @(posedge clk);
  hold_credit(East, 2, 1);

  // A straight flit leaves the mark on the last credit, so the entering write
  // must ask for the mark to move upstream before it can leave
  `ON_PEER(West, send(2, straight[2]))
  wait_vc2_credits(West, 1, "third straight flit");
  expect_vc2_out(East, straight[2], "third straight flit");
  vc2_log_check(West, 2'b00, 1, "third straight flit");
  `GET_PEER(West, requests, tx_mark_requests)
  if (requests != 0) fail("vc2", $sformatf("%0d mark requests before the entering flit", requests));
  write_expect(RegRemoteDest, 32'h0000_0100, 'hF, 0, "REMOTE_DEST (0,1)");
  write_expect(RegRemoteAddr, RegRemoteWdata, 'hF, 0, "REMOTE_ADDR");
  write_expect(RegRemoteWdata, entering[31:0], 'hF, 0, "REMOTE_WDATA");
  write_expect(RegRemoteCmd, 1, 'h1, 0, "remote write");
  wait_remote_idle("entering write");
  expect_vc2_out(East, entering, "entering flit");
  `GET_PEER(West, requests, tx_mark_requests)
  if (requests != 1)
    fail("vc2", $sformatf("%0d mark requests on west_in_mark_req, expected 1", requests));

  hold_credit(East, 2, 0);
  if (bubbles_without_credit != 0) fail("vc2", "bubble bit without a VC2 credit");
  final_checks();
endtask

// Bubble bits of the VC2 credits on an input since the last check, bit k for credit k
function automatic void vc2_log_check(int port, logic [7:0] expected_bits, int count,
                                      string what);
  string seen = "";
  string want = "";
  foreach (vc2_credit_bubble[port][k]) seen = {seen, $sformatf(" %0d", vc2_credit_bubble[port][k])};
  for (int k = 0; k < count; k++) want = {want, $sformatf(" %0d", expected_bits[k])};
  if (seen != want)
    fail("vc2", $sformatf("%s: bubble bits of the %s VC2 credits are%s, expected%s", what,
                          port_name(port), seen, want));
  vc2_credit_bubble[port].delete();
endfunction

task automatic test_reset_held_flits();
  logic [31:0] status;
  int backlog;
  int idle_errors = 0;
  flit_t flit;
  reset_plan();
  set_entry(120, 1 << West);
  set_entry(121, 1 << South);
  set_entry(122, 1 << North);
  configure(4, 4, 1, 1, 'hF);

  // Remote writes toward (2,1) fill the east credits and the local VC2 pool, and
  // the last one stays in the management unit
  hold_credit(East, 2, 1);
  backlog = router_credits[East] + 8;
  write_expect(RegRemoteDest, 32'h0000_0102, 'hF, 0, "REMOTE_DEST (2,1)");
  write_expect(RegRemoteAddr, RegRemoteWdata, 'hF, 0, "REMOTE_ADDR");
  for (int n = 0; n < backlog; n++) begin
    write_expect(RegRemoteCmd, 1, 'h1, 0, "remote write");
    wait_remote_idle($sformatf("remote write %0d", n));
  end
  write_expect(RegRemoteCmd, 1, 'h1, 0, "held remote write");
  repeat (50) @(posedge clk);
  apb.read_word(RegRemoteStatus, status);
  if (!status[0]) fail("reset", "the last remote write left although the VC2 pool is full");

  // A stream of spikes from east to west keeps the west output busy
  for (int n = 0; n < 300; n++) void'(send_spike(East, 0, step_now, 120));
  while (peer_received(West, 0) < 40) @(posedge clk);

  // Spikes toward the south and north outputs, whose VC0 credits are held, so
  // that every input holds flits when the reset comes
  hold_credit(South, 0, 1);
  hold_credit(North, 0, 1);
  for (int n = 0; n < router_credits[South] + 2; n++) void'(send_spike(North, 0, step_now, 121));
  for (int n = 0; n < 6; n++) void'(send_spike(West, 0, step_now, 121));
  for (int n = 0; n < router_credits[North] + 2; n++) void'(send_spike(South, 0, step_now, 122));
  for (int n = 0; n < 6; n++) inject_spike_now(step_now, 121, flit);
  repeat (60) @(posedge clk);
  reset_edge_seen = 0;
  rst_n <= 0;
  repeat (8) @(posedge clk);
  if (!reset_edge_seen || !west_busy_at_reset)
    fail("reset", "the west output was not sending in the first cycle of reset");
  for (int p = 0; p < 4; p++) begin
    `ON_PEER(p, stop())
    for (int vc = 0; vc < 3; vc++) hold_credit(p, vc, 0);
  end
  expected.delete();
  peer_plan.delete();
  core.plan.delete();
  core.restart(0);
  rst_n <= 1;
  step_now = 0;

  // Idle outputs and no credit for the flits that the reset removed
  repeat (100) begin
    @(posedge clk);
    for (int p = 0; p < 4; p++)
      if (out_valid[p] || in_credit[p] != 0 || in_bubble[p] || in_mark_req[p] || out_mark_ack[p])
        idle_errors++;
    if (ej_tvalid || release_strobe || inj_tready) idle_errors++;
  end
  if (idle_errors != 0)
    fail("reset", $sformatf("%0d output events in the 100 cycles after reset", idle_errors));
  check_word(RegRemoteStatus, 0, 'hFF, "REMOTE_STATUS after reset");
  check_word(RegFlush, 'h4, 'h01FF_000F, "FLUSH after reset");

  // A clean step afterwards, with a management flit through the same outputs
  configure(4, 4, 1, 1, 'hF);
  clear_vc2_log();
  for (int n = 0; n < 20; n++) void'(send_spike(East, 0, 0, 120));
  begin
    flit_t flit = make_mgmt(TypeWrite, 0, 1, RegRemoteWdata, 0, 32'hD000_0001);
    `ON_PEER(East, send(2, flit))
    expect_vc2_out(West, flit, "management flit after reset");
  end
  close_step(0);
  step_now = 1;
  final_checks();
endtask

// Straight streams on both rings keep every torus output sending, and the
// reset comes in a cycle in which all four link registers hold a flit and a
// stalled core leaves spikes in the ejection queue
task automatic test_reset_busy_outputs();
  int trees[4] = '{123, 120, 121, 122};
  int source[4] = '{West, East, South, North};
  int local_tree = 124;
  int local_spikes = 6;
  int idle_errors = 0;
  int waited;
  bit all_busy;
  longint delivered_before;
  reset_plan();
  for (int p = 0; p < 4; p++) set_entry(trees[p], 1 << p);
  set_entry(local_tree, 1 << Local);
  configure(4, 4, 1, 1, 'hF);

  // Spikes for the core pile up behind ej_tready held low. They come on VC1,
  // so that the VC0 streams below keep their slots.
  core.ready_stall = 1;
  repeat (2) @(posedge clk);
  delivered_before = core.delivered;
  for (int n = 0; n < local_spikes; n++) void'(send_spike(North, 1, step_now, local_tree));
  for (waited = 0; !ej_tvalid && waited < 200; waited++) @(posedge clk);
  if (!ej_tvalid) fail("reset", "no spike reached the ejection queue");

  for (int n = 0; n < 300; n++)
    for (int p = 0; p < 4; p++) void'(send_spike(source[p], 0, step_now, trees[p]));
  for (int p = 0; p < 4; p++)
    for (waited = 0; peer_received(p, 0) < 40 && waited < 5000; waited++) @(posedge clk);

  // Reset from the middle of a cycle in which every output is valid
  all_busy = 0;
  for (waited = 0; !all_busy && waited < 2000; waited++) begin
    @(negedge clk);
    all_busy = out_valid[East] && out_valid[West] && out_valid[North] && out_valid[South];
  end
  if (!all_busy) fail("reset", "no cycle with every torus output sending");
  reset_edge_seen = 0;
  rst_n <= 0;
  repeat (8) @(posedge clk);
  for (int p = 0; p < 4; p++)
    if (!reset_edge_seen || !busy_at_reset[p])
      fail("reset", $sformatf("the %s output was not sending in the first cycle of reset",
                              port_name(p)));
  if (!reset_edge_seen || !ejecting_at_reset)
    fail("reset", "no spike waited for ej_tready in the first cycle of reset");
  if (core.delivered != delivered_before)
    fail("reset", "ejection while ej_tready was low");
  for (int p = 0; p < 4; p++) `ON_PEER(p, stop())
  expected.delete();
  peer_plan.delete();
  core.plan.delete();
  core.restart(0);

  // The core is ready again before the reset ends, so that a spike left in the
  // ejection queue would be taken and reported
  core.ready_stall = 0;
  repeat (2) @(posedge clk);
  rst_n <= 1;
  step_now = 0;

  // Idle outputs and no credit for the flits that the reset removed
  repeat (100) begin
    @(posedge clk);
    for (int p = 0; p < 4; p++)
      if (out_valid[p] || in_credit[p] != 0 || in_bubble[p] || in_mark_req[p] || out_mark_ack[p])
        idle_errors++;
    if (ej_tvalid || release_strobe || inj_tready) idle_errors++;
  end
  if (idle_errors != 0)
    fail("reset", $sformatf("%0d output events in the 100 cycles after reset", idle_errors));
  check_word(RegPortEnable, 0, 'hF, "PORT_ENABLE after reset");
  check_word(RegFlush, 'h4, 'h01FF_000F, "FLUSH after reset");

  if (core.delivered != delivered_before)
    fail("reset", $sformatf("%0d spikes ejected after the reset",
                            core.delivered - delivered_before));

  // The same streams in a clean step afterwards, and only the new spikes for
  // the core are delivered
  for (int p = 0; p < 4; p++) set_entry(trees[p], 1 << p);
  set_entry(local_tree, 1 << Local);
  configure(4, 4, 1, 1, 'hF);
  delivered_before = core.delivered;
  for (int n = 0; n < 20; n++)
    for (int p = 0; p < 4; p++) void'(send_spike(source[p], 0, 0, trees[p]));
  for (int n = 0; n < local_spikes; n++) void'(send_spike(North, 1, 0, local_tree));
  close_step(0);
  step_now = 1;
  final_checks();
  if (core.delivered - delivered_before != local_spikes)
    fail("reset", $sformatf("%0d spikes ejected in the step after reset, expected %0d",
                            core.delivered - delivered_before, local_spikes));
endtask

task automatic run_test(string name);
  case (name)
    "unicast_multicast": test_unicast_multicast();
    "latency": test_latency();
    "blocked_branch": test_blocked_branch();
    "credit_exhaustion": test_credit_exhaustion();
    "mixed_vc_zero_credit": test_mixed_vc_zero_credit();
    "token_follows_spike": test_token_follows_spike();
    "saturation": test_saturation();
    "saturation_uniform": test_saturation_uniform();
    "step_no_spikes": test_step_no_spikes();
    "random_traffic": test_random_traffic();
    "apb_registers": test_apb_registers();
    "apb_read_pwdata": test_apb_read_pwdata();
    "errors": test_errors();
    "reset_mid_traffic": test_reset_mid_traffic();
    "reset_busy_outputs": test_reset_busy_outputs();
    "first_cycle_access": test_first_cycle_access();
    "vc2_backlog": test_vc2_backlog();
    "table_write_traffic": test_table_write_traffic();
    "credit_overflow_vcs": test_credit_overflow_vcs();
    "remote_access": test_remote_access();
    "vc2_slot_order": test_vc2_slot_order();
    "vc2_paths": test_vc2_paths();
    "vc2_mark": test_vc2_mark();
    "reset_held_flits": test_reset_held_flits();
    "table_write_traffic_full": test_table_write_traffic_full();
    "disable_after_nomination": test_disable_after_nomination();
    "consecutive_nominations": test_consecutive_nominations();
    "vc2_same_cycle": test_vc2_same_cycle();
    "vc2_mark_contention": test_vc2_mark_contention();
    "vc2_response_queue_full": test_vc2_response_queue_full();
    "vc2_mark_handback": test_vc2_mark_handback();
    "vc2_entry_saturated": test_vc2_entry_saturated();
    "mgmt_turn_drop": test_mgmt_turn_drop();
    "vc2_reserve_cases": test_vc2_reserve_cases();
    "lru_all_requesters": test_lru_all_requesters();
    "owed_starvation": test_owed_starvation();
    "one_credit_loop": test_one_credit_loop();
    "one_credit_cross": test_one_credit_cross();
    "one_credit_clash": test_one_credit_clash();
    default: fail("tb", {"unknown test ", name});
  endcase
endtask

// CREDIT_OVERFLOW from a spurious credit on each VC alone, then on two VCs in one cycle
task automatic test_credit_overflow_vcs();
  reset_plan();
  configure(4, 4, 1, 1, 'hF);
  for (int vc = 0; vc < 3; vc++) begin
    `SET_PEER(East, spurious[vc], 1)
    fa_ref_add_errors(pos_x, pos_y, ErrCreditOverflow, 1);
    repeat (10) @(posedge clk);
    check_errors();
  end
  `SET_PEER(East, spurious[0], 1)
  `SET_PEER(East, spurious[1], 1)
  fa_ref_add_errors(pos_x, pos_y, ErrCreditOverflow, 2);
  repeat (10) @(posedge clk);
  check_errors();
  final_checks();
endtask

// Next VC2 flit out of a torus port
task automatic wait_vc2(int port, string what, output flit_t flit);
  int waited = 0;
  flit = '0;
  while (!(out_valid[port] && out_vc[port] == 2)) begin
    @(posedge clk);
    if (++waited == 500) begin
      fail("remote", $sformatf("%s: no VC2 flit left %s", what, port_name(port)));
      return;
    end
  end
  flit = out_flit[port];
  @(posedge clk);
endtask

// Remote status once the access in flight has ended
task automatic wait_remote(string what, output logic [31:0] status);
  int polls = 0;
  do begin
    apb.read_word(RegRemoteStatus, status);
    if (++polls == 200) begin
      fail("remote", $sformatf("%s: still busy, status 0x%02h", what, status));
      return;
    end
  end while (status[0]);
endtask

// Remote access with the east neighbour at (2,1): its read answered here, a
// read from here whose address register is rewritten while the response is
// due, and a read that times out and then gets its late response
task automatic test_remote_access();
  flit_t flit;
  logic [31:0] status;
  int tag;
  reset_plan();
  configure(4, 4, 1, 1, 'hF);

  // A read from the neighbour, with tag 2
  `ON_PEER(East, send(2, make_read(pos_x, pos_y, RegPosition, pos_x + 1, pos_y, 2)))
  wait_vc2(East, "answer", flit);
  if (flit !== make_mgmt(TypeResponse + 2, pos_x + 1, pos_y, RegPosition, 0, 32'h0101))
    fail("remote", $sformatf("answer to the east read is 0x%016h", flit));

  // A read from here, answered after its address register has changed
  apb.write_word(RegRemoteDest, {16'h0, 8'(pos_y), 8'(pos_x + 1)});
  apb.write_word(RegRemoteAddr, RegId);
  apb.write_word(RegRemoteCmd, 2);
  wait_vc2(East, "read request", flit);
  if (flit[63:61] != 3'(TypeRead) || flit[44:33] != 12'(RegId) || flit[31:16] != 16'h0101)
    fail("remote", $sformatf("read request is 0x%016h", flit));
  tag = int'(flit[1:0]);
  apb.write_word(RegRemoteAddr, RegCtrl);
  `ON_PEER(East, send(2, make_mgmt(TypeResponse + tag, pos_x, pos_y, RegId, 0, 32'hCAFE_0001)))
  wait_remote("answered read", status);
  check_word(RegRemoteStatus, 32'h2, 32'hFF, "answered read");
  check_word(RegRemoteRdata, 32'hCAFE_0001, '1, "answered read");

  // A read that times out holds its tag until the late response comes back
  apb.write_word(RegRemoteTimeout, 20);
  apb.write_word(RegRemoteCmd, 2);
  wait_vc2(East, "second read request", flit);
  tag = int'(flit[1:0]);
  wait_remote("timed-out read", status);
  check_word(RegRemoteStatus, 32'hA | 32'h10 << tag, 32'hFF, "timed-out read");
  `ON_PEER(East, send(2, make_mgmt(TypeResponse + tag, pos_x, pos_y, RegCtrl, 0, 0)))
  fa_ref_add_errors(pos_x, pos_y, ErrStrayResponse, 1);
  repeat (30) @(posedge clk);
  check_word(RegRemoteStatus, 32'hA, 32'hFF, "after the late response");
  apb.write_word(RegRemoteTimeout, 32'h10000);
  final_checks();
endtask

// VC2 keeps its arrival order inside an input when its slots free out of order.
// West credits are held, so west-bound writes wait in the east input. A local
// write ahead of each pair leaves the slots of the later writes out of their order.
task automatic test_vc2_slot_order();
  flit_t sent[$];
  flit_t flit;
  int waited = 0;
  reset_plan();
  configure(4, 4, 1, 1, 'hF);
  hold_credit(West, 2, 1);
  west_vc2.delete();
  for (int i = 0; i < router_credits[West]; i++) begin
    flit = make_mgmt(TypeWrite, pos_x - 1, pos_y, RegRemoteWdata, 0, 32'h100 + i);
    `ON_PEER(East, send(2, flit))
    sent.push_back(flit);
  end
  repeat (50) @(posedge clk);
  for (int pair = 0; pair < 3; pair++) begin
    `ON_PEER(East, send(2, make_mgmt(TypeWrite, pos_x, pos_y, RegRemoteWdata, 0, 32'h300 + pair)))
    for (int i = 0; i < 2; i++) begin
      flit = make_mgmt(TypeWrite, pos_x - 1, pos_y, RegRemoteWdata, 0, 32'h200 + 2 * pair + i);
      `ON_PEER(East, send(2, flit))
      sent.push_back(flit);
      repeat (50) @(posedge clk);
    end
  end
  hold_credit(West, 2, 0);
  while (west_vc2.size() < sent.size() && waited++ < 2000) @(posedge clk);
  if (west_vc2.size() != sent.size())
    fail("vc2_slot_order", $sformatf("%0d of %0d west writes left", west_vc2.size(), sent.size()));
  foreach (west_vc2[i])
    if (i < sent.size() && west_vc2[i] != sent[i])
      fail("vc2_slot_order", $sformatf("west write %0d is 0x%016h, expected 0x%016h", i,
                                       west_vc2[i], sent[i]));
  final_checks();
endtask

// Traced traffic: every spike of the tests below is followed from its input to
// its outputs, and feeders keep the chosen inputs offered a flit in every cycle
typedef struct {
  flit_t  flit;
  int     in_port;
  int     in_vc;
  longint arrived;
  int     delivered;
  longint first_out;
} traced_t;

traced_t traced[int unsigned];
bit      tracing_started = 0;

// Activity counts of a measured window
bit      counting = 0;
longint  counted_cycles = 0;
longint  input_count[5];
longint  output_count[5];

// A disabled port under watch from the end of cycle watch_from
int      watch_port = -1;
longint  watch_from = 0;
longint  dead_arrivals = 0;
longint  late_outputs = 0;
longint  late_from_input = 0;
string   late_detail = "";
longint  credits_after = 0;

// Feeders
bit      feed_on[5];
int      feed_trees[5][$];
int      feed_step = 0;
bit      feed_union = 0;
int      union_mask[5];

function automatic int peer_queued(int port, int vc);
  int size;
  case (vc)
    0: `GET_PEER(port, size, tx_queue_0.size())
    1: `GET_PEER(port, size, tx_queue_1.size())
    default: `GET_PEER(port, size, tx_queue_2.size())
  endcase
  return size;
endfunction

function automatic int peer_credit(int port, int vc);
  int count;
  `GET_PEER(port, count, tx_count[vc])
  return count;
endfunction

// Outputs a spike from an input may take at a tile of the 4 by 4 torus
function automatic int legal_outputs(int in_port, int x, int y);
  int datelines = 0;
  int vc1;
  int turns;
  int disabled;
  int no_branch;
  for (int p = 0; p < 4; p++) if (dateline_out(p, x, y, 4, 4)) datelines |= 1 << p;
  return spike_branches(in_port, 0, 'h1F, 'hF, datelines, vc1, turns, disabled, no_branch);
endfunction

function automatic int random_mask(int legal, int min_bits);
  int mask;
  do mask = $urandom & legal; while ($countones(mask) < min_bits);
  return mask;
endfunction

// Mostly single destinations, so that the outputs are not all oversubscribed
function automatic int random_tree_mask(int legal);
  int mask;
  if (chance(40)) return random_mask(legal, 2);
  do mask = 1 << ($urandom % 5); while ((mask & legal) == 0);
  return mask;
endfunction

// Expectation of a spike as it leaves the router. With feed_union set it may
// leave on any legal output and the test settles its branches afterwards.
function automatic void trace_spike(int in_port, int in_vc, flit_t flit);
  traced_t rec;
  expect_t entry;
  int hop;
  int vc1_mask;
  int turns;
  int disabled;
  int no_branch;
  rec.flit = flit;
  rec.in_port = in_port;
  rec.in_vc = in_vc;
  rec.arrived = -1;
  rec.delivered = 0;
  rec.first_out = -1;
  if (feed_union) begin
    hop = union_mask[in_port];
    void'(spike_branches(in_port, in_vc, hop, port_enable, dateline_outputs, vc1_mask, turns,
                         disabled, no_branch));
  end else if (in_port != Local && !port_enable[in_port]) begin
    // Dropped at the disabled port, counted where it arrives
    hop = 0;
    vc1_mask = 0;
  end else begin
    hop = model_hop(in_port, in_vc, ftree(flit), vc1_mask, 1);
  end
  entry.torus_mask = hop & 'hF;
  entry.vc1_mask = vc1_mask;
  entry.flit = flit;
  entry.step = feed_step;
  entry.in_port = in_port;
  if (entry.torus_mask != 0) expected[fid(flit)] = entry;
  if (hop[Local]) core.expect_side(flit, feed_step);
  traced[fid(flit)] = rec;
endfunction

// One spike offered on an input. Core beats are not reported to the model,
// since trace_spike has already taken their hop.
function automatic flit_t offer(int port, int vc, int tree);
  flit_t flit;
  if (port == Local) begin
    flit = make_spike(feed_step, tree, pos_x, pos_y, next_id++);
    trace_spike(Local, 0, flit);
    void'(core.queue_beat(core.spike_beat(feed_step, flit), feed_step, 0, 0));
  end else begin
    flit = make_spike(feed_step, tree, pos_x + 16, pos_y + 16, next_id++);
    trace_spike(port, vc, flit);
    `ON_PEER(port, send(vc, flit))
  end
  return flit;
endfunction

function automatic bit offer_ready(int port);
  if (port == Local) return core.beats.size() == 0;
  return peer_queued(port, 0) == 0 && peer_queued(port, 1) == 0 && peer_credit(port, 0) > 0;
endfunction

function automatic int outstanding_from(int port);
  int count = 0;
  foreach (traced[id])
    if (traced[id].in_port == port && (expected.exists(id) || core.side_step.exists(traced[id].flit)))
      count++;
  return count;
endfunction

// Every flit from the input that has not left yet waits only for its VC1
// branch to the port. A flit still queued at the peer for lack of a VC1
// credit has not been sent, so it is skipped.
function automatic bit only_held_left(int source, int port);
  flit_t queued[$];
  `GET_PEER(source, queued, tx_queue_1)
  foreach (traced[id]) begin
    bit unsent = 0;
    if (traced[id].in_port != source) continue;
    foreach (queued[k]) if (queued[k] == traced[id].flit) unsent = 1;
    if (unsent) continue;
    if (core.side_step.exists(traced[id].flit)) return 0;
    if (expected.exists(id) &&
        (expected[id].torus_mask != (1 << port) || !expected[id].vc1_mask[port]))
      return 0;
  end
  return 1;
endfunction

function automatic void note_arrival(int unsigned id);
  if (traced.exists(id) && traced[id].arrived < 0) traced[id].arrived = cycle;
endfunction

function automatic void note_departure(int unsigned id, int port);
  if (!traced.exists(id)) return;
  if (watch_port >= 0 && port != Local && cycle > watch_from + 1 && traced[id].in_port == watch_port) begin
    if (late_from_input++ == 0)
      late_detail = $sformatf("spike id %0d, valid at the input in cycle %0d, left %s in cycle %0d",
                              id, traced[id].arrived, port_name(port), cycle);
  end
  traced[id].delivered |= 1 << port;
  if (traced[id].first_out < 0) traced[id].first_out = cycle;
endfunction

// Port monitor, sampling each cycle at the edge that ends it
task automatic trace_ports();
  forever begin
    @(posedge clk);
    if (counting) counted_cycles++;
    for (int p = 0; p < 4; p++) begin
      if (in_valid[p]) begin
        if (counting) input_count[p]++;
        if (p == watch_port && cycle > watch_from) dead_arrivals++;
        if (ftype(in_flit[p]) == TypeSpike) note_arrival(fid(in_flit[p]));
      end
      if (out_valid[p]) begin
        if (counting) output_count[p]++;
        if (p == watch_port && cycle > watch_from + 1) late_outputs++;
        if (out_vc[p] < 2 && ftype(out_flit[p]) == TypeSpike) note_departure(fid(out_flit[p]), p);
      end
      if (p == watch_port && cycle > watch_from + 1 && in_credit[p] != 0) credits_after++;
    end
    if (inj_tvalid && inj_tready) begin
      if (counting) input_count[Local]++;
      if (ftype(inj_tdata) == TypeSpike) note_arrival(fid(inj_tdata));
    end
    if (ej_tvalid && ej_tready) begin
      if (counting) output_count[Local]++;
      note_departure(fid(ej_tdata), Local);
    end
  end
endtask

// Feeders act at the falling edge, so that a flit queued there leaves at the
// next rising edge whenever its VC has a credit
task automatic feed_inputs();
  forever begin
    @(negedge clk);
    for (int p = 0; p < 4; p++)
      if (feed_on[p])
        for (int vc = 0; vc < 2; vc++)
          if (!(vc == 0 && dateline_in(p, pos_x, pos_y, width, height)) && peer_queued(p, vc) == 0)
            void'(offer(p, vc, feed_trees[p][$urandom % feed_trees[p].size()]));
    if (feed_on[Local] && core.beats.size() < 2)
      void'(offer(Local, 0, feed_trees[Local][$urandom % feed_trees[Local].size()]));
  end
endtask

task automatic start_tracing();
  if (tracing_started) return;
  tracing_started = 1;
  fork
    trace_ports();
    begin
      seed_branch();
      feed_inputs();
    end
  join_none
endtask

function automatic void clear_counts();
  counted_cycles = 0;
  foreach (input_count[p]) input_count[p] = 0;
  foreach (output_count[p]) output_count[p] = 0;
endfunction

function automatic void feed_all(bit on);
  foreach (feed_on[p]) feed_on[p] = on;
endfunction

function automatic real share(longint count, longint cycles);
  return cycles == 0 ? 0.0 : 100.0 * real'(count) / real'(cycles);
endfunction

// Route table writes under full load
typedef struct {
  longint at;
  int     hop[2];
} version_t;

version_t history[int][$];

// A new entry in the model and the shadow, with its hop from both spike VCs
function automatic void add_version(int tree, int in_port, int mask, longint at);
  version_t version;
  int vc1_mask;
  set_entry(tree, mask);
  fa_ref_set_entry(pos_x, pos_y, tree, mask);
  version.at = at;
  version.hop[0] = model_hop(in_port, 0, tree, vc1_mask, 1);
  version.hop[1] = in_port == Local ? version.hop[0] : model_hop(in_port, 1, tree, vc1_mask, 1);
  history[tree].push_back(version);
endfunction

// Every input offered a flit in every cycle in which it holds a credit, and
// APB writes to entries of the trees in use every 3 to 6 cycles
task automatic test_table_write_traffic_full();
  int first_tree = 1000;
  int trees_per_input = 8;
  int legal[5];
  int warmup = 300;
  int baseline = 1000;
  int window = 2500;
  int step = step_now;
  longint base_in[5];
  longint base_out[5];
  longint base_cycles;
  longint window_end;
  longint last_write = -1;
  longint gap_min = 1000;
  longint gap_max = 0;
  longint gap_sum = 0;
  int writes = 0;
  int entries_written = 0;
  int entries_changed = 0;
  int checked = 0;
  int spanning = 0;
  int took_other = 0;
  int shown = 0;

  reset_plan();
  history.delete();
  for (int i = 0; i < 5; i++) begin
    legal[i] = legal_outputs(i, 1, 1);
    union_mask[i] = legal[i];
    feed_trees[i].delete();
    for (int k = 0; k < trees_per_input; k++) begin
      set_entry(first_tree + trees_per_input * i + k, random_tree_mask(legal[i]));
      feed_trees[i].push_back(first_tree + trees_per_input * i + k);
    end
  end
  configure(4, 4, 1, 1, 'hF);
  for (int i = 0; i < 5; i++)
    foreach (feed_trees[i][k])
      add_version(feed_trees[i][k], i, table_shadow[feed_trees[i][k]], -1_000_000);

  traced.delete();
  feed_union = 1;
  feed_step = step;
  core.ready_percent = 100;
  start_tracing();
  feed_all(1);
  repeat (warmup) @(posedge clk);

  // Load without writes, for comparison
  clear_counts();
  counting = 1;
  repeat (baseline) @(posedge clk);
  counting = 0;
  base_cycles = counted_cycles;
  foreach (base_in[p]) base_in[p] = input_count[p];
  foreach (base_out[p]) base_out[p] = output_count[p];

  // Write period. A table write takes a setup, an access and at least one wait
  // cycle, so 0 to 3 idle cycles between writes give one every 3 to 6 cycles.
  clear_counts();
  counting = 1;
  window_end = cycle + window;
  while (cycle < window_end) begin
    int word;
    int in_port;
    logic [3:0] strobes;
    logic [31:0] data;
    logic [31:0] unused;
    logic err;
    longint done_at;
    repeat (pick(0, 3)) @(posedge clk);
    word = first_tree / 4 + int'($urandom % (5 * trees_per_input / 4));
    in_port = (word * 4 - first_tree) / trees_per_input;
    strobes = 4'(pick(1, 15));
    data = $urandom;
    for (int k = 0; k < 4; k++)
      if (strobes[k]) data[8*k+:5] = 5'(random_tree_mask(legal[in_port]));
    apb.transfer(1, 14'((RegTable + word) << 2), data, strobes, unused, err, 1);
    done_at = cycle;
    if (err) fail("table", $sformatf("pslverr on the write of table word 0x%03h", word));
    for (int k = 0; k < 4; k++)
      if (strobes[k]) begin
        int tree = word * 4 + k;
        entries_written++;
        if (int'(data[8*k+:5]) != table_shadow[tree]) entries_changed++;
        add_version(tree, in_port, int'(data[8*k+:5]), done_at);
      end
    if (last_write >= 0) begin
      longint gap = done_at - last_write;
      if (gap < gap_min) gap_min = gap;
      if (gap > gap_max) gap_max = gap;
      gap_sum += gap;
    end
    last_write = done_at;
    writes++;
  end
  counting = 0;
  feed_all(0);
  wait_quiet();

  // Each spike left on exactly the outputs of one version of its entry. A
  // version counts from 3 cycles before the completion of its write to 3 cycles
  // after the completion of the next one, and the spike was routed between its
  // arrival and 2 cycles before its first departure.
  foreach (traced[id]) begin
    traced_t rec = traced[id];
    int tree = ftree(rec.flit);
    int hops_allowed = 0;
    int in_effect = 0;
    int matched = -1;
    longint latest;
    checked++;
    if (rec.arrived < 0 || rec.delivered == 0) begin
      if (shown++ < 5)
        fail("table", $sformatf("spike id %0d from %s (tree %0d) arrived in cycle %0d, left on 0x%02x",
                                id, port_name(rec.in_port), tree, rec.arrived, rec.delivered));
      continue;
    end
    latest = rec.first_out - 2;
    foreach (history[tree][k]) begin
      longint opens = k == 0 ? -1_000_000 : history[tree][k].at - 3;
      longint closes = k + 1 < history[tree].size() ? history[tree][k+1].at + 3 : 64'sh7FFF_FFFF_FFFF;
      if (history[tree][k].at <= rec.arrived) in_effect = k;
      if (opens <= latest && closes >= rec.arrived) begin
        hops_allowed |= 1 << history[tree][k].hop[rec.in_vc];
        if (history[tree][k].hop[rec.in_vc] == rec.delivered) matched = k;
      end
    end
    if ($countones(hops_allowed) > 1) spanning++;
    if (matched < 0) begin
      if (shown++ < 5) begin
        string allowed = "";
        for (int m = 0; m < 32; m++) if (hops_allowed[m]) allowed = {allowed, $sformatf(" 0x%02x", m)};
        fail("table", $sformatf(
             "spike id %0d from %s VC%0d, tree %0d, arrived in cycle %0d, first out in %0d: left on 0x%02x, entry versions then give%s",
             id, port_name(rec.in_port), rec.in_vc, tree, rec.arrived, rec.first_out,
             rec.delivered, allowed));
      end
    end else if (history[tree][matched].hop[rec.in_vc] != history[tree][in_effect].hop[rec.in_vc]) begin
      took_other++;
    end
    expected.delete(id);
    core.side_step.delete(rec.flit);
  end

  $display("Table writes under full load: %0d writes, %0d entries (%0d changed), completions %0d to %0d cycles apart, mean %0.2f",
           writes, entries_written, entries_changed, gap_min, gap_max,
           writes > 1 ? real'(gap_sum) / real'(writes - 1) : 0.0);
  $display("%0d spikes checked, %0d with more than one route possible, %0d took an entry other than the one at arrival",
           checked, spanning, took_other);
  $display("Activity in %% of cycles, %0d cycles without writes, %0d cycles with writes (no figure in the specification for this load)",
           base_cycles, counted_cycles);
  $display("%-6s %10s %10s %10s %10s", "port", "in, idle", "in, writes", "out, idle", "out, writes");
  for (int p = 0; p < 5; p++)
    $display("%-6s %9.1f%% %9.1f%% %9.1f%% %9.1f%%", port_name(p), share(base_in[p], base_cycles),
             share(input_count[p], counted_cycles), share(base_out[p], base_cycles),
             share(output_count[p], counted_cycles));

  close_step(step);
  step_now++;
  final_checks();

  // The table holds the last version of every entry, with bits 7:5 clear
  for (int word = first_tree / 4; word < (first_tree + 5 * trees_per_input) / 4; word++) begin
    logic [31:0] value = '0;
    for (int k = 0; k < 4; k++) value[8*k+:8] = 8'(table_shadow[word*4+k]);
    check_word(RegTable + word, value, '1, "table word after the writes");
  end
endtask

// Port disable timed against the hop of one flit, then a rejoin. Kind 0 times
// it to a flit on the port's input among others, kind 1 to a flit alone in that
// input, kind 2 to a flit from the opposite input toward the port's output.
// Kind 3 is kind 2 with the output's VC1 credits held, so that the opposite
// input's VC1 pool is full of slots whose last branch waits for the output.
task automatic test_disable_after_nomination();
  for (int port = 0; port < 4; port++)
    for (int kind = 0; kind < 4; kind++) disable_phase(port, kind);
endtask

task automatic disable_phase(int port, int kind);
  int source = kind >= 2 ? opposite(port) : port;
  int step = step_now;
  string what;
  flit_t probe;
  traced_t probe_rec;
  longint disabled_at;
  logic [31:0] unused;
  logic err;
  int removed = 0;
  int discarded = 0;
  int lost = 0;
  int waited = 0;
  bit ready;
  longint sent_before;

  case (kind)
    0: what = {port_name(port), " input, among others"};
    1: what = {port_name(port), " input, alone"};
    2: what = {port_name(port), " output"};
    default: what = {port_name(port), " output, VC1 pool full"};
  endcase

  // Trees of at least two branches, so that no spike loses all of them
  reset_plan();
  for (int i = 0; i < 5; i++) begin
    int legal = legal_outputs(i, 1, 1);
    feed_trees[i].delete();
    for (int k = 0; k < 8; k++) begin
      set_entry(1100 + 8 * i + k, random_mask(legal, 2));
      feed_trees[i].push_back(1100 + 8 * i + k);
    end
    if (i < 4) set_entry(1140 + i, (1 << opposite(i)) | (1 << Local));
  end
  configure(4, 4, 1, 1, 'hF);
  traced.delete();
  feed_union = 0;
  feed_step = step;
  watch_port = -1;
  core.ready_percent = 100;
  start_tracing();
  if (kind == 3) hold_credit(port, 1, 1);
  feed_all(1);
  repeat (pick(200, 400)) @(posedge clk);

  // Source link idle with a VC0 credit, and for kinds 1 and 2 its input empty.
  // In kind 3 the source's VC1 pool must be full of slots whose only branch
  // left waits for the held credits, so the probe is the only flit ready to go.
  // The pool drains its other branches after the feed stops, so we top it up
  // with spikes to the port and local until the peer has no VC1 credit left.
  feed_on[source] = 0;
  do begin
    @(negedge clk);
    waited++;
    if (kind == 3 && peer_queued(source, 1) == 0 && peer_credit(source, 1) > 0)
      void'(offer(source, 1, 1140 + source));
    case (kind)
      0: ready = offer_ready(source);
      3: ready = peer_queued(source, 0) == 0 && peer_credit(source, 0) > 0 &&
                 peer_credit(source, 1) == 0 && only_held_left(source, port);
      default: ready = offer_ready(source) && outstanding_from(source) == 0;
    endcase
  end while (!ready && waited < 1000);
  if (!ready) begin
    fail("tb", $sformatf("%s: the %s input did not drain", what, port_name(source)));
    return;
  end
  probe = offer(source, 0, 1140 + source);

  // The probe is valid at the input in cycle 0, the APB setup is in that cycle
  // and the access in cycle 1, so PORT_ENABLE changes at the edge ending cycle 1
  @(posedge clk);
  feed_on[source] = 1;
  apb.transfer(1, 14'(RegPortEnable << 2), 32'('hF & ~(1 << port)), 4'hF, unused, err, 1);
  disabled_at = cycle;
  port_enable &= ~(1 << port);
  fa_ref_set_port_enable(pos_x, pos_y, port_enable);
  watch_from = disabled_at;
  dead_arrivals = 0;
  late_outputs = 0;
  late_from_input = 0;
  credits_after = 0;
  watch_port = port;
  if (source != port) feed_on[port] = 0;
  if (err || apb.last_wait_cycles != 0)
    fail("disable", $sformatf("%s: PORT_ENABLE write with pslverr %b and %0d wait cycles", what,
                              err, apb.last_wait_cycles));
  if (traced[fid(probe)].arrived != disabled_at - 1)
    fail("tb", $sformatf("%s: probe valid in cycle %0d, PORT_ENABLE written at the end of cycle %0d",
                         what, traced[fid(probe)].arrived, disabled_at));
  if (kind == 3 && peer_credit(source, 1) != 0)
    fail("tb", $sformatf("%s: the %s peer holds %0d VC1 credits at the disable, so the pool is not full",
                         what, port_name(source), peer_credit(source, 1)));

  // The neighbour takes its side down a few cycles later, dropping what it holds
  repeat (2) @(posedge clk);
  feed_on[port] = 0;
  repeat (3) @(posedge clk);
  `ON_PEER(port, stop())
  `ON_PEER(port, tx_queue_0.delete())
  `ON_PEER(port, tx_queue_1.delete())
  `ON_PEER(port, tx_queue_2.delete())
  `ON_PEER(port, rx_due_0.delete())
  `ON_PEER(port, rx_due_1.delete())
  `ON_PEER(port, rx_due_2.delete())
  hold_credit(port, 1, 0);
  repeat (pick(100, 200)) @(posedge clk);
  feed_all(0);
  wait_quiet();

  // Every freed slot of the other inputs returned its credit
  for (int p = 0; p < 4; p++) if (p != port) `ON_PEER(p, check_quiet())

  // Flits of the disabled input are discarded without a count, and no flit that
  // arrived there from the cycle before the disable on may leave. Every waiting
  // branch toward the disabled output is removed and counted.
  foreach (traced[id]) begin
    traced_t rec = traced[id];
    int torus_left = expected.exists(id) ? expected[id].torus_mask : 0;
    bit local_left = core.side_step.exists(rec.flit);
    if (rec.in_port == port) begin
      if (rec.delivered != 0 && (rec.arrived < 0 || rec.arrived >= disabled_at - 1))
        fail("disable", $sformatf(
             "%s: spike id %0d arrived in cycle %0d and left on 0x%02x after the disable at the end of cycle %0d",
             what, id, rec.arrived, rec.delivered, disabled_at));
      if (torus_left != 0 || local_left) discarded++;
      expected.delete(id);
      core.side_step.delete(rec.flit);
    end else begin
      if ((torus_left & ~(1 << port)) != 0 || local_left) begin
        if (lost++ < 5)
          fail("disable", $sformatf("%s: spike id %0d from %s never left on 0x%02x", what, id,
                                    port_name(rec.in_port),
                                    (torus_left & ~(1 << port)) | (local_left ? 'h10 : 0)));
      end
      if (torus_left[port]) begin
        expect_t entry = expected[id];
        removed++;
        fa_ref_add_errors(pos_x, pos_y, ErrDisabledBranch, 1);
        entry.torus_mask &= ~(1 << port);
        if (entry.torus_mask == 0) expected.delete(id);
        else expected[id] = entry;
      end
    end
  end
  fa_ref_add_errors(pos_x, pos_y, ErrDeadChannel, int'(dead_arrivals));

  probe_rec = traced[fid(probe)];
  if (kind < 2 && probe_rec.delivered != 0)
    fail("disable", $sformatf("%s: probe left on 0x%02x although its input was disabled in its cycle 1",
                              what, probe_rec.delivered));
  if (kind == 2 && probe_rec.delivered != (1 << Local))
    fail("disable", $sformatf("%s: probe left on 0x%02x, expected its local branch alone", what,
                              probe_rec.delivered));
  if (late_outputs != 0)
    fail("disable", $sformatf("%s: %0d flits on the output from the second cycle after the disable",
                              what, late_outputs));
  if (late_from_input != 0)
    fail("disable", $sformatf("%s: %0d flits of the disabled input left from the second cycle after the disable (first: %s)",
                              what, late_from_input, late_detail));
  $display("%s: disabled at the end of cycle %0d, %0d branches removed, %0d flits discarded, %0d dropped on arrival, %0d credit pulses from the second cycle on",
           what, disabled_at, removed, discarded, dead_arrivals, credits_after);
  close_step(step);
  step_now++;
  check_errors();

  // Rejoin at the next step with fresh credits on both sides
  watch_port = -1;
  repeat (10) @(posedge clk);
  apb.write_word(RegPortEnable, 'hF);
  port_enable = 'hF;
  fa_ref_set_port_enable(pos_x, pos_y, port_enable);
  `ON_PEER(port, start(peer_credits[port], router_credits[port],
                       dateline_in(port, pos_x, pos_y, width, height),
                       dateline_out(port, pos_x, pos_y, width, height)))
  `SET_PEER(port, rx_token_base, step_now)
  for (int vc = 0; vc < 2; vc++) tokens_seen[port][vc] = step_now - token_base;
  step = step_now;
  feed_step = step;
  feed_all(1);
  repeat (pick(200, 400)) @(posedge clk);
  feed_all(0);
  wait_quiet();

  // With its returns held the output sends exactly its initial credits
  hold_credit(port, 0, 1);
  sent_before = peer_received(port, 0);
  for (int n = 0; n < router_credits[port] + 3; n++) void'(offer(opposite(port), 0, 1140 + opposite(port)));
  repeat (100) @(posedge clk);
  if (peer_received(port, 0) - sent_before != router_credits[port])
    fail("disable", $sformatf("%s: after the rejoin the output sent %0d VC0 flits on %0d credits",
                              what, peer_received(port, 0) - sent_before, router_credits[port]));
  hold_credit(port, 0, 0);
  close_step(step);
  step_now++;
  final_checks();
endtask

// Two inputs one cycle apart toward one output VC with a single credit
task automatic test_consecutive_nominations();
  int pairs[4][3] = '{'{East, West, Local}, '{West, East, Local}, '{North, South, West},
                      '{South, North, East}};
  int rounds = 40;
  int step = step_now;
  longint started = cycle;

  reset_plan();
  for (int out = 0; out < 4; out++) set_entry(1300 + out, 1 << out);
  foreach (router_credits[p]) router_credits[p] = 1;
  configure(4, 4, 1, 1, 'hF);
  traced.delete();
  feed_union = 0;
  feed_step = step;
  feed_all(0);
  watch_port = -1;
  core.ready_percent = 100;
  start_tracing();

  foreach (pairs[n])
    for (int order = 0; order < 2; order++) begin
      int out = pairs[n][0];
      int first = pairs[n][1+order];
      int second = pairs[n][2-order];
      longint first_min = 1000;
      longint first_max = 0;
      longint second_min = 1000;
      longint second_max = 0;
      longint second_sum = 0;
      set_credit_delay(out, 1, 4);
      for (int round = 0; round < rounds; round++) begin
        flit_t early;
        flit_t late;
        int waited = 0;
        int pending;

        // Idle router and the output's credit back
        do begin
          @(posedge clk);
          `GET_PEER(out, pending, rx_outstanding())
          waited++;
        end while ((expected.size() != 0 || core.side_step.size() != 0 || pending != 0) &&
                   waited < 1000);
        repeat (2 + pick(0, 3)) @(posedge clk);
        @(negedge clk);
        if (!offer_ready(first) || !offer_ready(second)) begin
          fail("tb", $sformatf("round %0d toward %s: inputs not ready", round, port_name(out)));
          return;
        end
        early = offer(first, 0, 1300 + out);
        @(negedge clk);
        late = offer(second, 0, 1300 + out);

        waited = 0;
        while ((traced[fid(early)].delivered == 0 || traced[fid(late)].delivered == 0) &&
               waited++ < 200)
          @(posedge clk);
        if (traced[fid(late)].arrived != traced[fid(early)].arrived + 1)
          fail("tb", $sformatf("round %0d toward %s: arrivals in cycles %0d and %0d", round,
                               port_name(out), traced[fid(early)].arrived,
                               traced[fid(late)].arrived));
        if (traced[fid(early)].delivered != (1 << out) || traced[fid(late)].delivered != (1 << out)) begin
          fail("consecutive", $sformatf("round %0d toward %s: spikes left on 0x%02x and 0x%02x",
                                        round, port_name(out), traced[fid(early)].delivered,
                                        traced[fid(late)].delivered));
          return;
        end
        begin
          longint first_latency = traced[fid(early)].first_out - traced[fid(early)].arrived;
          longint second_latency = traced[fid(late)].first_out - traced[fid(late)].arrived;
          if (first_latency < first_min) first_min = first_latency;
          if (first_latency > first_max) first_max = first_latency;
          if (second_latency < second_min) second_min = second_latency;
          if (second_latency > second_max) second_max = second_latency;
          second_sum += second_latency;
        end
      end
      $display("%s then %s toward %s VC0 on 1 credit, %0d rounds: first %0d to %0d cycles, second %0d to %0d (mean %0.1f)",
               port_name(first), port_name(second), port_name(out), rounds, first_min, first_max,
               second_min, second_max, real'(second_sum) / real'(rounds));
      set_credit_delay(out, 1, 1);
    end
  $display("%0d cycles for %0d rounds", cycle - started, rounds * 8);
  close_step(step);
  step_now++;
  final_checks();
  foreach (router_credits[p]) router_credits[p] = 8;
endtask

//--------------------------------------------------------------------------
// VC2 contention
//--------------------------------------------------------------------------

function automatic void clear_vc2_events();
  for (int p = 0; p < 4; p++) begin
    vc2_arrivals[p].delete();
    vc2_departures[p].delete();
    vc2_credits[p].delete();
    mark_request_cycles[p].delete();
  end
endfunction

task automatic wait_vc2_departures(int port, int count, int limit);
  for (int waited = 0; vc2_departures[port].size() < count && waited < limit; waited++)
    @(posedge clk);
endtask

function automatic int find_flit(vc2_event_t events[$], flit_t flit);
  foreach (events[i]) if (events[i].flit == flit) return i;
  return -1;
endfunction

function automatic int find_flit_list(flit_t list[$], flit_t flit);
  foreach (list[i]) if (list[i] == flit) return i;
  return -1;
endfunction

// Every input of the list sends flits 0 to per_input-1 toward one output, flit
// k of every input in the same cycle. Checks the common arrival cycle, then
// that every flit leaves once on that output, in its input's order, and that
// no input is served twice in a row while another one has an older flit waiting.
task automatic vc2_burst(int inputs[$], int per_input, int out_port, int dest_x, int dest_y,
                         int round);
  flit_t sent[4][$];
  int total = inputs.size() * per_input;
  int left[4];
  int served_input[$];
  int served_index[$];
  longint start;
  string what = $sformatf("round %0d toward %s", round, port_name(out_port));
  string line = "";

  wait_quiet(10);
  clear_vc2_events();
  @(negedge clk);
  foreach (inputs[i]) begin
    left[inputs[i]] = per_input;
    for (int k = 0; k < per_input; k++) begin
      flit_t flit = make_mgmt(TypeWrite, dest_x, dest_y, RegRemoteWdata, 0,
                              {8'hC5, 8'(round), 8'(inputs[i]), 8'(k)});
      `ON_PEER(inputs[i], send(2, flit))
      sent[inputs[i]].push_back(flit);
    end
  end
  wait_vc2_departures(out_port, total, 300);
  repeat (20) @(posedge clk);

  // Stimulus
  start = vc2_arrivals[inputs[0]].size() != 0 ? vc2_arrivals[inputs[0]][0].cycle : -1;
  foreach (inputs[i]) begin
    int p = inputs[i];
    if (vc2_arrivals[p].size() != per_input) begin
      fail("vc2_same_cycle", $sformatf("%s: %0d VC2 flits arrived on %s, expected %0d", what,
                                       vc2_arrivals[p].size(), port_name(p), per_input));
      return;
    end
    for (int k = 0; k < per_input; k++)
      if (vc2_arrivals[p][k].flit != sent[p][k] || vc2_arrivals[p][k].cycle != start + k)
        fail("vc2_same_cycle", $sformatf(
             "%s: flit %0d on %s arrived in cycle %0d, expected cycle %0d of the burst", what, k,
             port_name(p), vc2_arrivals[p][k].cycle, start + k));
  end

  // Outcome
  for (int p = 0; p < 4; p++)
    if (p != out_port && vc2_departures[p].size() != 0)
      fail("vc2_same_cycle", $sformatf("%s: %0d VC2 flits left on %s", what,
                                       vc2_departures[p].size(), port_name(p)));
  if (vc2_departures[out_port].size() != total)
    fail("vc2_same_cycle", $sformatf("%s: %0d of %0d flits left", what,
                                     vc2_departures[out_port].size(), total));
  foreach (vc2_departures[out_port][j]) begin
    flit_t flit = vc2_departures[out_port][j].flit;
    int source = -1;
    int index = -1;
    foreach (inputs[i]) begin
      int k = find_flit_list(sent[inputs[i]], flit);
      if (k >= 0) begin
        source = inputs[i];
        index = k;
      end
    end
    if (source < 0) begin
      fail("vc2_same_cycle", $sformatf("%s: flit 0x%016h left that no input sent", what, flit));
      continue;
    end
    if (index != per_input - left[source])
      fail("vc2_same_cycle", $sformatf("%s: flit %0d of %s left as number %0d of its input",
                                       what, index, port_name(source), per_input - left[source]));
    left[source]--;
    served_input.push_back(source);
    served_index.push_back(index);
    line = {line, $sformatf(" %s%0d@+%0d", port_name(source), index,
                            vc2_departures[out_port][j].cycle - start)};
  end
  for (int j = 1; j < served_input.size(); j++) begin
    if (served_input[j] != served_input[j-1]) continue;
    foreach (inputs[i]) begin
      int other = inputs[i];
      int next = -1;
      if (other == served_input[j]) continue;
      for (int n = j; n < served_input.size(); n++)
        if (served_input[n] == other) begin
          next = served_index[n];
          break;
        end
      if (next >= 0 && next <= served_index[j])
        fail("vc2_same_cycle", $sformatf(
             "%s: %s served twice in a row while flit %0d of %s waited", what,
             port_name(served_input[j]), next, port_name(other)));
    end
  end
  $display("%s: arrivals in cycle %0d, departures (input, flit, cycles after arrival):%s", what,
           start, line);
endtask

// Two and three inputs with a VC2 head for one output in the same cycle, at
// (1,1) where no output holds a mark: north from east, west and south, south
// from east, west and north
task automatic test_vc2_same_cycle();
  int round = 0;
  int sets[4] = '{'b0011, 'b1001, 'b1010, 'b1011};
  reset_plan();
  configure(4, 4, 1, 1, 'hF);
  if (mgmt_hop(1, 2) != North || mgmt_hop(1, 0) != South)
    fail("tb", "destinations (1,2) and (1,0) do not route north and south");
  for (int per_input = 1; per_input <= 2; per_input++)
    for (int s = 0; s < 4; s++) begin
      int toward_north[$];
      int toward_south[$];
      for (int p = 0; p < 4; p++) begin
        if (sets[s][p]) toward_north.push_back(p);
        if (sets[s][p]) toward_south.push_back(p == South ? North : p);
      end
      vc2_burst(toward_north, per_input, North, 1, 2, round++);
      vc2_burst(toward_south, per_input, South, 1, 0, round++);
    end
  wait_quiet();
  for (int p = 0; p < 4; p++)
    foreach (vc2_credits[p][k])
      if (vc2_credits[p][k].bubble)
        fail("vc2_same_cycle", $sformatf("bubble bit on a VC2 credit of the %s input", port_name(p)));
  final_checks();
endtask

// Tile (1,3), whose north output is the dateline output of its column and takes
// the ring's mark when it is enabled, with one VC2 credit there. The south peer
// stands for the upstream output of the ring and holds its acknowledgements.
task automatic mark_round_setup();
  router_credits[North] = 1;
  configure(4, 4, 1, 3, 'hF);
  `SET_PEER(South, mark_ack_hold, 1)
  hold_credit(North, 2, 1);
  repeat (10) @(posedge clk);
  clear_vc2_events();
endtask

function automatic int mark_requests();
  int requests;
  `GET_PEER(South, requests, tx_mark_requests)
  return requests;
endfunction

// Waits until a given VC2 flit has left north, and returns its cycle
task automatic wait_north(flit_t flit, int limit, string what, output longint when);
  int index = -1;
  when = -1;
  for (int waited = 0; waited < limit; waited++) begin
    index = find_flit(vc2_departures[North], flit);
    if (index >= 0) break;
    @(posedge clk);
  end
  if (index < 0) fail("vc2_mark_contention", $sformatf("%s: did not leave north", what));
  else when = vc2_departures[North][index].cycle;
endtask

function automatic void expect_not_left(flit_t flit, string what);
  if (find_flit(vc2_departures[North], flit) >= 0)
    fail("vc2_mark_contention", $sformatf("%s: left north on the mark", what));
endfunction

// Bubble bit of the first VC2 credit returned on an input since the round began
task automatic expect_input_bubble(int port, bit bubble, string what);
  for (int waited = 0; vc2_credits[port].size() == 0 && waited < 100; waited++) @(posedge clk);
  if (vc2_credits[port].size() == 0)
    fail("vc2_mark_contention", $sformatf("%s: no VC2 credit on the %s input", what,
                                          port_name(port)));
  else if (vc2_credits[port][0].bubble != bubble)
    fail("vc2_mark_contention", $sformatf("%s: bubble bit %0d on the %s VC2 credit, expected %0d",
                                          what, vc2_credits[port][0].bubble, port_name(port),
                                          bubble));
endtask

// One round: entering flits from the given inputs (Local for a remote write of
// this tile) and one straight flit from the south input. With straight_first
// clear, the entering flits wait for the mark handoff before the straight flit
// is sent. Otherwise every torus flit is sent in the same cycle.
task automatic mark_round(int round, int entering[$], bit same_cycle);
  flit_t straight = make_mgmt(TypeWrite, 1, 1, RegRemoteWdata, 0, {8'hD5, 8'(round), 16'h0});
  flit_t enter_flit[$];
  longint straight_left;
  longint released;
  longint left_at[$];
  int requests_before;
  string what = $sformatf("round %0d", round);
  mark_round_setup();
  requests_before = mark_requests();
  foreach (entering[i])
    enter_flit.push_back(make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0,
                                   {8'hE5, 8'(round), 8'(entering[i]), 8'h0}));

  // Entering flits first, or together with the straight one
  @(negedge clk);
  foreach (entering[i])
    if (entering[i] != Local) `ON_PEER(entering[i], send(2, enter_flit[i]))
  if (same_cycle) `ON_PEER(South, send(2, straight))
  foreach (entering[i])
    if (entering[i] == Local) begin
      write_expect(RegRemoteDest, 32'h0000_0001, 'hF, 0, "REMOTE_DEST (1,0)");
      write_expect(RegRemoteAddr, RegRemoteWdata, 'hF, 0, "REMOTE_ADDR");
      write_expect(RegRemoteWdata, enter_flit[i][31:0], 'hF, 0, "REMOTE_WDATA");
      write_expect(RegRemoteCmd, 1, 'h1, 0, "remote write");
      wait_remote_idle("entering remote write");
    end
  if (!same_cycle) begin
    repeat (40) @(posedge clk);
    foreach (enter_flit[i]) expect_not_left(enter_flit[i], $sformatf("%s entering flit %0d", what, i));
    if (mark_requests() != requests_before + 1)
      fail("vc2_mark_contention", $sformatf("%s: %0d mark requests while the entering flit waits, expected 1",
                                            what, mark_requests() - requests_before));
    @(negedge clk);
    `ON_PEER(South, send(2, straight))
  end

  // The straight flit takes the mark and its input returns the bubble
  wait_north(straight, 100, {what, " straight flit"}, straight_left);
  begin
    string line = "";
    foreach (entering[i])
      if (entering[i] != Local && vc2_arrivals[entering[i]].size() != 0)
        line = {line, $sformatf(" %s in cycle %0d", port_name(entering[i]),
                                vc2_arrivals[entering[i]][0].cycle)};
    foreach (mark_request_cycles[South][k])
      line = {line, $sformatf(", mark request in cycle %0d", mark_request_cycles[South][k])};
    if (vc2_arrivals[South].size() != 0)
      $display("%s: entering flits arrived%s; straight flit arrived in cycle %0d and left in cycle %0d",
               what, line, vc2_arrivals[South][0].cycle, straight_left);
  end
  if (same_cycle)
    foreach (entering[i])
      if (entering[i] != Local &&
          (vc2_arrivals[entering[i]].size() == 0 || vc2_arrivals[South].size() == 0 ||
           vc2_arrivals[entering[i]][0].cycle != vc2_arrivals[South][0].cycle))
        fail("vc2_mark_contention", $sformatf("%s: the %s and south flits did not arrive in one cycle",
                                              what, port_name(entering[i])));
  expect_input_bubble(South, 1, {what, " straight flit"});
  repeat (40) @(posedge clk);
  foreach (enter_flit[i]) expect_not_left(enter_flit[i], $sformatf("%s entering flit %0d", what, i));
  if (vc2_departures[North].size() != 1)
    fail("vc2_mark_contention", $sformatf("%s: %0d VC2 flits left north before a credit came back",
                                          what, vc2_departures[North].size()));

  // Credits from downstream carry no bubble, so each entering flit leaves on one
  released = cycle;
  hold_credit(North, 2, 0);
  foreach (enter_flit[i]) begin
    longint when;
    wait_north(enter_flit[i], 200, $sformatf("%s entering flit %0d", what, i), when);
    left_at.push_back(when);
    if (when >= 0 && when <= released)
      fail("vc2_mark_contention", $sformatf("%s: entering flit %0d left before the credit came back",
                                            what, i));
  end
  foreach (entering[i])
    if (entering[i] != Local) expect_input_bubble(entering[i], 0, $sformatf("%s entering flit", what));

  // The stale acknowledgement leaves no mark to clear and asks for nothing
  requests_before = mark_requests();
  `SET_PEER(South, mark_ack_hold, 0)
  repeat (40) @(posedge clk);
  if (mark_requests() != requests_before)
    fail("vc2_mark_contention", $sformatf("%s: %0d mark requests after the stale acknowledgement",
                                          what, mark_requests() - requests_before));
  if (vc2_departures[North].size() != 1 + entering.size())
    fail("vc2_mark_contention", $sformatf("%s: %0d VC2 flits left north, expected %0d", what,
                                          vc2_departures[North].size(), 1 + entering.size()));
  begin
    string line = "";
    foreach (left_at[i]) line = {line, $sformatf(" %0d", left_at[i])};
    $display("%s: credit released in cycle %0d, entering flits left in cycles%s", what, released,
             line);
  end
  wait_quiet();
  for (int p = 0; p < 4; p++) `ON_PEER(p, check_quiet())
endtask

// The handoff completes first, the entering flit leaves on the unmarked credit,
// and a straight flit behind it waits for a credit and returns no bubble
task automatic mark_round_handoff(int round);
  flit_t straight = make_mgmt(TypeWrite, 1, 1, RegRemoteWdata, 0, {8'hD5, 8'(round), 16'h0});
  flit_t enter_flit = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, {8'hE5, 8'(round), 16'h0});
  longint when;
  int requests_before;
  string what = $sformatf("round %0d", round);
  mark_round_setup();
  requests_before = mark_requests();
  `SET_PEER(South, mark_ack_hold, 0)
  @(negedge clk);
  `ON_PEER(East, send(2, enter_flit))
  wait_north(enter_flit, 100, {what, " entering flit after the handoff"}, when);
  if (mark_requests() != requests_before + 1)
    fail("vc2_mark_contention", $sformatf("%s: %0d mark requests, expected 1", what,
                                          mark_requests() - requests_before));
  @(negedge clk);
  `ON_PEER(South, send(2, straight))
  repeat (40) @(posedge clk);
  expect_not_left(straight, {what, " straight flit with no credit"});
  hold_credit(North, 2, 0);
  wait_north(straight, 100, {what, " straight flit"}, when);
  expect_input_bubble(South, 0, {what, " straight flit on an unmarked credit"});
  wait_quiet();
  for (int p = 0; p < 4; p++) `ON_PEER(p, check_quiet())
endtask

task automatic test_vc2_mark_contention();
  int round = 0;
  reset_plan();
  if (dateline_out(North, 1, 3, 4, 4) != 1) fail("tb", "north of (1,3) is not a dateline output");
  repeat (2) begin
    mark_round(round++, '{East}, 0);
    mark_round(round++, '{West}, 0);
    mark_round(round++, '{Local}, 0);
    mark_round(round++, '{East}, 1);
    mark_round(round++, '{West}, 1);
    mark_round(round++, '{East, West}, 1);
    mark_round_handoff(round++);
  end
  final_checks();
endtask

// North of (1,3) holds the mark on its one VC2 credit while a flit waits to
// enter there. The south peer acknowledges our request at once, and the north
// peer asks for the mark in the cycle after each acknowledgement, as the other
// output of a ring of 2 does when it has a flit to enter as well. The entering
// flit must leave on the released credit before the north request is served.
task automatic handback_round(int round, int source);
  flit_t enter_flit = make_mgmt(TypeWrite, 1, 0, RegRemoteWdata, 0, {8'hB5, 8'(round), 16'h0});
  string what = $sformatf("round %0d from %s", round, port_name(source));
  bit stop = 0;
  int handbacks = 0;
  int requests_before;
  int acks_before;
  int acks_after;
  longint when;
  router_credits[North] = 1;
  configure(4, 4, 1, 3, 'hF);
  `SET_PEER(South, mark_ack_hold, 0)
  repeat (10) @(posedge clk);
  clear_vc2_events();
  requests_before = mark_requests();
  `GET_PEER(North, acks_before, rx_mark_acks)

  fork
    while (!stop) begin
      bit asked;
      @(negedge clk);
      `GET_PEER(North, asked, rx_mark_asked)
      if (in_mark_ack[South] && !asked) begin
        `ON_PEER(North, ask_mark())
        handbacks++;
      end
    end
  join_none

  if (source == Local) begin
    write_expect(RegRemoteDest, 32'h0000_0001, 'hF, 0, "REMOTE_DEST (1,0)");
    write_expect(RegRemoteAddr, RegRemoteWdata, 'hF, 0, "REMOTE_ADDR");
    write_expect(RegRemoteWdata, enter_flit[31:0], 'hF, 0, "REMOTE_WDATA");
    write_expect(RegRemoteCmd, 1, 'h1, 0, "remote write");
  end else begin
    @(negedge clk);
    `ON_PEER(source, send(2, enter_flit))
  end
  wait_north(enter_flit, 300, {what, " entering flit"}, when);
  stop = 1;
  wait_quiet();
  if (source == Local) wait_remote_idle("entering remote write");

  `GET_PEER(North, acks_after, rx_mark_acks)
  $display("%s: entering flit left in cycle %0d after %0d acknowledgements followed by a north request",
           what, when, handbacks);
  if (handbacks != 1)
    fail("vc2_mark_handback", $sformatf("%s: the mark came back %0d times, expected once", what,
                                        handbacks));
  if (mark_requests() != requests_before + handbacks)
    fail("vc2_mark_handback", $sformatf("%s: %0d mark requests on south_in_mark_req, expected %0d",
                                        what, mark_requests() - requests_before, handbacks));
  if (acks_after != acks_before + handbacks)
    fail("vc2_mark_handback", $sformatf("%s: %0d of %0d north requests acknowledged", what,
                                        acks_after - acks_before, handbacks));
  if (vc2_departures[North].size() != 1)
    fail("vc2_mark_handback", $sformatf("%s: %0d VC2 flits left north, expected 1", what,
                                        vc2_departures[North].size()));
  for (int p = 0; p < 4; p++) `ON_PEER(p, check_quiet())
endtask

task automatic test_vc2_mark_handback();
  reset_plan();
  if (dateline_out(North, 1, 3, 4, 4) != 1) fail("tb", "north of (1,3) is not a dateline output");
  handback_round(0, East);
  handback_round(1, West);
  handback_round(2, Local);
  final_checks();
endtask

// Reads from the east neighbour (2,1) fill the responder of (1,1): their
// answers wait for the single east VC2 credit, which the east peer holds, and
// then the local VC2 pool fills, the responder stops and its queue of four
// fills. Further reads wait in the east input with their credits out. A read
// of this tile then gets its response while the queue is full.
task automatic test_vc2_response_queue_full();
  logic [31:0] table_value[8];
  logic [31:0] status;
  logic [31:0] data;
  reset_plan();
  router_credits[East] = 1;
  configure(4, 4, 1, 1, 'hF);
  for (int w = 0; w < 8; w++) begin
    table_value[w] = $urandom & 32'h1F1F_1F1F;
    write_expect(RegTable + 'h30 + w, table_value[w], 'hF, 0, "table word");
  end
  write_expect(RegRemoteTimeout, 0, 'hF, 0, "no timeout");

  for (int round = 0; round < 4; round++) begin
    int our_port = round % 2 == 0 ? West : North;
    int dest_x = our_port == West ? 0 : 1;
    int dest_y = our_port == West ? 1 : 2;
    int reads = 26;
    int tag;
    int addr[$];
    flit_t expected_answers[$];
    flit_t request;
    flit_t response;
    flit_t extra;
    logic [31:0] response_data = {8'hA5, 8'(round), 16'h1234};
    longint arrived;
    longint credited = -1;
    longint quiet_since;
    int east_credits;
    string what = $sformatf("round %0d", round);
    int waited;

    wait_quiet(10);
    clear_vc2_events();
    if (mgmt_hop(dest_x, dest_y) != our_port) fail("tb", "destination routes elsewhere");

    // Our read leaves and its response is held back by the peer
    write_expect(RegRemoteDest, 32'(dest_y << 8 | dest_x), 'hF, 0, "REMOTE_DEST");
    write_expect(RegRemoteAddr, RegId, 'hF, 0, "REMOTE_ADDR");
    write_expect(RegRemoteCmd, 2, 'h1, 0, "remote read");
    wait_vc2_departures(our_port, 1, 200);
    if (vc2_departures[our_port].size() != 1) begin
      fail("vc2_response_queue_full", $sformatf("%s: our read did not leave %s", what,
                                                port_name(our_port)));
      return;
    end
    request = vc2_departures[our_port][0].flit;
    tag = int'(request[1:0]);
    if (request != make_read(dest_x, dest_y, RegId, 1, 1, tag))
      fail("vc2_response_queue_full", $sformatf("%s: read request is 0x%016h", what, request));

    // Reads from (2,1), answered over the held east credit
    hold_credit(East, 2, 1);
    @(negedge clk);
    for (int n = 0; n < reads; n++) begin
      int word = n % 9;
      int a = word == 8 ? RegId : RegTable + 'h30 + word;
      logic [31:0] value = word == 8 ? IdValue : table_value[word];
      addr.push_back(a);
      `ON_PEER(East, send(2, make_read(1, 1, a, 2, 1, n % 4)))
      expected_answers.push_back(make_mgmt(TypeResponse + n % 4, 2, 1, a, 0, value));
    end

    // The queue is full once east requests keep their credits with nothing else in the way
    quiet_since = cycle;
    east_credits = 0;
    waited = 0;
    while (cycle - quiet_since < 200 && waited < 5000) begin
      @(posedge clk);
      waited++;
      if (vc2_credits[East].size() != east_credits) begin
        east_credits = vc2_credits[East].size();
        quiet_since = cycle;
      end
    end
    begin
      int sent_east;
      int held;
      `GET_PEER(East, held, tx_count[2])
      sent_east = vc2_arrivals[East].size();
      if (sent_east - vc2_credits[East].size() == 0 || waited >= 5000)
        fail("vc2_response_queue_full", $sformatf(
             "%s: no east request waits in its input (%0d sent, %0d credits back)", what,
             sent_east, vc2_credits[East].size()));
      $display("%s: %0d reads from east taken, the last in cycle %0d, %0d wait in the east input, %0d answers left east",
               what, vc2_credits[East].size(),
               vc2_credits[East].size() != 0 ? vc2_credits[East][$].cycle : -1,
               sent_east - vc2_credits[East].size(), vc2_departures[East].size());
    end

    // The response, in odd rounds with a read from south in the same cycle
    response = make_mgmt(TypeResponse + tag, 1, 1, RegId, 0, response_data);
    extra = make_read(1, 1, RegId, 1, 0, 3);
    @(negedge clk);
    `ON_PEER(our_port, send(2, response))
    if (round % 2 == 1) `ON_PEER(South, send(2, extra))
    for (waited = 0; vc2_arrivals[our_port].size() == 0 && waited < 100; waited++) @(posedge clk);
    if (vc2_arrivals[our_port].size() == 0) begin
      fail("vc2_response_queue_full", $sformatf("%s: response not sent", what));
      return;
    end
    arrived = vc2_arrivals[our_port][0].cycle;
    repeat (10) @(posedge clk);
    if (vc2_credits[our_port].size() != 0) credited = vc2_credits[our_port][0].cycle;
    $display("%s: response arrived on %s in cycle %0d, its slot credit returned in cycle %0d",
             what, port_name(our_port), arrived, credited);
    if (credited < 0 || credited > arrived + 3)
      fail("vc2_response_queue_full", $sformatf(
           "%s: response slot credit in cycle %0d, expected by cycle %0d", what, credited,
           arrived + 3));
    if (round % 2 == 1) begin
      if (vc2_arrivals[South].size() != 1 || vc2_arrivals[South][0].cycle != arrived)
        fail("vc2_response_queue_full", $sformatf("%s: south read not in the response's cycle", what));
      if (vc2_credits[South].size() != 0)
        fail("vc2_response_queue_full", $sformatf("%s: south read taken while the queue is full",
                                                  what));
    end
    if (vc2_credits[East].size() != east_credits)
      fail("vc2_response_queue_full", $sformatf("%s: the queue took a request on the response's way",
                                                what));
    apb.read_word(RegRemoteStatus, status);
    apb.read_word(RegRemoteRdata, data);
    if (status[7:0] != 8'h02 || data != response_data)
      fail("vc2_response_queue_full", $sformatf(
           "%s: REMOTE_STATUS 0x%02h, REMOTE_RDATA 0x%08h after the response, expected 0x02 and 0x%08h",
           what, status[7:0], data, response_data));

    // Everything drains in order once east credits return
    hold_credit(East, 2, 0);
    wait_vc2_departures(East, reads, 3000);
    if (vc2_departures[East].size() != reads)
      fail("vc2_response_queue_full", $sformatf("%s: %0d of %0d answers left east", what,
                                                vc2_departures[East].size(), reads));
    foreach (vc2_departures[East][n])
      if (n < reads && vc2_departures[East][n].flit != expected_answers[n])
        fail("vc2_response_queue_full", $sformatf("%s: answer %0d is 0x%016h, expected 0x%016h",
                                                  what, n, vc2_departures[East][n].flit,
                                                  expected_answers[n]));
    if (round % 2 == 1) begin
      wait_vc2_departures(South, 1, 500);
      if (vc2_departures[South].size() != 1 ||
          vc2_departures[South][0].flit != make_mgmt(TypeResponse + 3, 1, 0, RegId, 0, IdValue))
        fail("vc2_response_queue_full", $sformatf("%s: no answer to the south read", what));
    end
  end
  final_checks();
endtask

// Management hops that would be a U-turn or a turn from y into x are dropped at
// the route stage, counted as TURN, and free their slot, and the input keeps
// routing its next VC2 flit
task automatic test_mgmt_turn_drop();
  int in_ports[6] = '{East, West, North, South, North, South};
  int dest_xs[6] = '{3, 0, 2, 0, 1, 1};
  int dest_ys[6] = '{1, 1, 1, 1, 3, 0};
  int bad_hops[6] = '{East, West, East, West, North, South};
  reset_plan();
  configure(4, 4, 1, 1, 'hF);
  repeat (10) @(posedge clk);
  clear_vc2_log();

  for (int n = 0; n < 6; n++) begin
    string what = $sformatf("%s input to (%0d,%0d)", port_name(in_ports[n]), dest_xs[n],
                            dest_ys[n]);
    int credits_before = vc2_credit_bubble[in_ports[n]].size();
    int legal_y;
    int legal_out;
    flit_t legal;
    if (mgmt_hop(dest_xs[n], dest_ys[n]) != bad_hops[n])
      fail("tb", $sformatf("%s: routes to %s, not to the turn under test", what,
                           port_name(mgmt_hop(dest_xs[n], dest_ys[n]))));
    `ON_PEER(in_ports[n], send(2, make_mgmt(TypeWrite, dest_xs[n], dest_ys[n], RegRemoteWdata, 0,
                                            32'hD000_0000 + 32'(n))))
    fa_ref_add_errors(pos_x, pos_y, ErrTurn, 1);
    wait_vc2_credits(in_ports[n], credits_before + 1, what);
    repeat (20) @(posedge clk);
    for (int p = 0; p < 4; p++)
      if (vc2_out[p].size() != 0)
        fail("vc2", $sformatf("%s: a VC2 flit left on the %s output", what, port_name(p)));
    check_errors();

    // The next flit of that input still leaves, straight on in y or turning north
    if (in_ports[n] == North || in_ports[n] == South) begin
      legal_y = in_ports[n] == North ? (pos_y + height - 1) % height : (pos_y + 1) % height;
      legal_out = in_ports[n] == North ? South : North;
    end else begin
      legal_y = (pos_y + 1) % height;
      legal_out = North;
    end
    legal = make_mgmt(TypeWrite, pos_x, legal_y, RegRemoteWdata, 0, 32'hE000_0000 + 32'(n));
    `ON_PEER(in_ports[n], send(2, legal))
    expect_vc2_out(legal_out, legal, {what, ", next flit"});
  end
  final_checks();
endtask
