// Every input backlogged toward one output in one group

// Grants of the watched output, counted per input
int lru_source[int unsigned];
int lru_grants[$];
bit lru_watching = 0;

task automatic lru_watch(int out);
  lru_grants.delete();
  lru_watching = 1;
  fork
    while (lru_watching) begin
      @(posedge clk);
      if (out == Local && ej_tvalid && ej_tready && lru_source.exists(fid(ej_tdata)))
        lru_grants.push_back(lru_source[fid(ej_tdata)]);
      if (out != Local && out_valid[out] && out_vc[out] != 2 && lru_source.exists(fid(out_flit[out])))
        lru_grants.push_back(lru_source[fid(out_flit[out])]);
    end
  join_none
endtask

// Every input feeds the output with the same number of spikes on the given
// VCs, and the output drains slowly, so both banks of every input hold spikes
// for it. The two banks of an input never name the same output in one cycle,
// so the output sees one requester per input at a time, and while all inputs
// are backlogged its arbiter must serve them in turn. We allow two grants
// either way for a window edge that splits a round.
task automatic lru_phase(int out, int tree, int per_input, int inputs_vcs[5]);
  int step = step_now;
  int inputs = 0;
  int total;
  int skip;
  int window;
  int share[5];
  int expected_share;

  reset_plan();
  lru_source.delete();
  set_entry(tree, 1 << out);
  configure(4, 4, 1, 1, 'hF);

  for (int p = 0; p < 5; p++) begin
    int vcs = inputs_vcs[p];
    int vc = 0;
    if (vcs == 0) continue;
    for (int i = 0; i < per_input; i++) begin
      flit_t flit;
      while (!vcs[vc]) vc = (vc + 1) % 2;
      if (p == Local) flit = core_spike(step, tree);
      else flit = peer_spike(p, vc, step, tree);
      lru_source[fid(flit)] = p;
      vc = (vc + 1) % 2;
    end
  end

  // Skip the filling of the pools and stop well before the first input can run dry
  foreach (inputs_vcs[p]) if (inputs_vcs[p] != 0) inputs++;
  total = inputs * per_input;
  skip = total / 10;
  window = total * 6 / 10;

  lru_watch(out);
  run_steps(step, 1);
  lru_watching = 0;
  step_now++;
  final_checks();

  // Share of every input in the backlogged window
  foreach (share[p]) share[p] = 0;
  if (lru_grants.size() < skip + window)
    fail("lru_all_requesters", $sformatf("%s output carried %0d spikes, expected %0d",
                                         port_name(out), lru_grants.size(), skip + window));
  for (int k = skip; k < skip + window && k < lru_grants.size(); k++) share[lru_grants[k]]++;

  expected_share = window / inputs;
  for (int p = 0; p < 5; p++) begin
    if (inputs_vcs[p] == 0) continue;
    $display("%s output: %0d of %0d grants to %s", port_name(out), share[p], window, port_name(p));
    if (share[p] < expected_share - 2 || share[p] > expected_share + 2)
      fail("lru_all_requesters", $sformatf("%s output gave %s %0d of %0d grants, expected %0d",
                                           port_name(out), port_name(p), share[p], window,
                                           expected_share));
  end
endtask

task automatic test_lru_all_requesters();
  int to_local[5] = '{3, 3, 3, 3, 1};
  int to_north[5] = '{3, 3, 0, 1, 1};

  // Local output, every input on every spike VC, slow ejection
  core.ready_percent = 25;
  core.max_gap = 0;
  lru_phase(Local, 70, 200, to_local);

  // North output of (1,1): east and west turn into y on VC0, south goes
  // straight on VC0 only, so that every requester asks in VC0
  core.ready_percent = 100;
  set_credit_delay(North, 12, 16);
  lru_phase(North, 71, 200, to_north);
  set_credit_delay(North, 1, 1);
endtask
