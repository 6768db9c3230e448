// Neuro-core model on the injection, ejection and release pins of one tile

module fa_tb_core #(
    parameter int X = 0,
    parameter int Y = 0,
    parameter int Seed = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        inj_tvalid,
    input  logic        inj_tready,
    output logic [63:0] inj_tdata,
    input  logic        ej_tvalid,
    output logic        ej_tready,
    input  logic [63:0] ej_tdata,
    input  logic        release_strobe,
    input  logic        release_parity
);

  import fa_tb_pkg::*;
  import fa_ref_pkg::*;

  int x = X;
  int y = Y;
  string name = $sformatf("core(%0d,%0d)", X, Y);

  // Knobs
  int unsigned ready_percent = 100;
  bit ready_stall = 0;
  int unsigned max_gap = 3;
  bit eager = 1;
  bit scramble_source = 1;
  bit present_in_reset = 0;

  // Step plan, filled by the test
  typedef struct {
    int    step;
    flit_t flit;
  } planned_t;
  planned_t plan[$];

  // Progress
  longint cycle = 0;
  int releases = 0;
  longint injected = 0;
  longint accepted = 0;
  longint delivered = 0;
  longint last_release_cycle = -1;
  bit running = 0;

  // Beats waiting for the injection handshake, driven by one process
  typedef struct {
    flit_t flit;
    int    step;
    int    gap;
    bit    spike;
  } beat_t;
  beat_t beats[$];
  longint queued = 0;
  int gap_left = 0;
  bit head_shown = 0;

  // Deliveries that the model cannot predict, checked here by flit and step
  int side_step[flit_t];

  logic ej_valid_held;
  logic [63:0] ej_data_held;

  bit ready_seeded = 0;

  initial begin
    inj_tvalid = 0;
    inj_tdata  = '0;
    ej_tready  = 0;
  end

  function automatic void add_spike(int step, flit_t flit);
    planned_t entry;
    entry.step = step;
    entry.flit = flit;
    plan.push_back(entry);
  endfunction

  function automatic void expect_side(flit_t flit, int step);
    side_step[flit] = step;
  endfunction

  // Continue the step count at a given step, after a reset or a parity write.
  // Beats not yet taken are dropped with their expectations.
  function automatic void restart(int first_step);
    releases = first_step;
    accepted = queued;
    beats.delete();
    side_step.delete();
  endfunction

  // Queue a beat and return its number; spike beats are reported to the model
  // when they are taken
  function automatic longint queue_beat(flit_t flit, int step, bit spike, int gap);
    beat_t beat;
    beat.flit  = flit;
    beat.step  = step;
    beat.spike = spike;
    beat.gap   = gap;
    beats.push_back(beat);
    return ++queued;
  endfunction

  task automatic wait_taken(longint number);
    while (accepted < number) @(posedge clk);
  endtask

  // Inject a beat as it stands, for error tests
  task automatic inject_raw(flit_t flit, int step);
    wait_taken(queue_beat(flit, step, 0, 0));
  endtask

  function automatic flit_t spike_beat(int step, flit_t flit);
    flit_t beat = flit;
    beat[60] = 1'(step);
    if (scramble_source) beat = with_source(beat, $urandom, $urandom);
    return beat;
  endfunction

  function automatic flit_t token_beat(int step);
    flit_t beat = make_token(step);
    if (scramble_source) beat = with_source(beat, $urandom, $urandom);
    return beat;
  endfunction

  task automatic inject_spike(int step, flit_t flit);
    wait_taken(queue_beat(spike_beat(step, flit), step, 1, 0));
  endtask

  task automatic inject_token(int step);
    wait_taken(queue_beat(token_beat(step), step, 0, 0));
  endtask

  // The planned spikes of a step in random order with random gaps, then the token
  task automatic inject_step(int step);
    flit_t  spikes[$];
    longint last;
    foreach (plan[i]) if (plan[i].step == step) spikes.push_back(plan[i].flit);
    spikes.shuffle();
    foreach (spikes[i]) void'(queue_beat(spike_beat(step, spikes[i]), step, 1, pick(0, max_gap)));
    last = queue_beat(token_beat(step), step, 0, pick(0, max_gap));
    wait_taken(last);
  endtask

  // Run steps first .. first+count-1 and wait for the last release
  task automatic run_steps(int first, int count);
    running = 1;
    for (int step = first; step < first + count; step++) begin
      if (!eager) while (releases < step) @(posedge clk);
      inject_step(step);
    end
    while (releases < first + count) @(posedge clk);
    running = 0;
  endtask

  // Injection driver and hold check: a beat of step s must not be taken
  // before the release of step s-1
  always @(posedge clk) begin
    if (!rst_n) begin
      inj_tvalid <= present_in_reset && beats.size() != 0;
      if (beats.size() != 0) inj_tdata <= beats[0].flit;
      head_shown = 0;
    end else begin
      if (inj_tvalid && inj_tready) begin
        beat_t beat;
        beat = beats.pop_front();
        if (beat.step > releases + (release_strobe ? 1 : 0))
          fail(name, $sformatf(
               "beat 0x%016h of step %0d taken after %0d releases", beat.flit, beat.step, releases
               ));
        if (beat.spike) begin
          fa_ref_inject(x, y, beat.step, with_source(beat.flit, x, y));
          injected++;
        end
        accepted++;
        head_shown = 0;
      end
      if (beats.size() != 0 && !head_shown) begin
        head_shown = 1;
        gap_left   = beats[0].gap;
      end
      if (beats.size() != 0 && gap_left == 0) begin
        inj_tvalid <= 1;
        inj_tdata  <= beats[0].flit;
      end else begin
        inj_tvalid <= 0;
        if (gap_left > 0) gap_left--;
      end
    end
  end

  // Ejection ready
  always @(posedge clk) begin
    if (!ready_seeded) begin
      seed_process(32'(Seed) * 977 + 32'(X) * 31 + 32'(Y));
      ready_seeded = 1;
    end
    if (ready_stall) ej_tready <= 0;
    else ej_tready <= chance(ready_percent);
  end

  // Deliveries and releases
  always @(posedge clk) begin
    int missing;
    cycle <= cycle + 1;
    if (!rst_n) begin
      ej_valid_held <= 0;
    end else begin
      if (ej_valid_held && !(ej_tvalid && ej_tdata == ej_data_held))
        fail(name, "ej_tdata changed or ej_tvalid fell before the handshake");
      ej_valid_held <= ej_tvalid && !ej_tready;
      ej_data_held  <= ej_tdata;

      if (ej_tvalid && ej_tready) begin
        int step;
        int parity;
        parity = fparity(ej_tdata);
        delivered++;
        if (ftype(ej_tdata) != TypeSpike)
          fail(name, $sformatf("ejected flit 0x%016h is not a spike", ej_tdata));
        step = (parity == releases % 2) ? releases : releases + 1;
        if (side_step.exists(ej_tdata)) begin
          if (side_step[ej_tdata] != step)
            fail(
                name, $sformatf(
                "delivery 0x%016h of step %0d seen in step %0d", ej_tdata, side_step[ej_tdata], step
                ));
          side_step.delete(ej_tdata);
        end else if (fa_ref_deliver(x, y, step, ej_tdata) != 0) begin
          fail(name, $sformatf(
               "delivery 0x%016h (id %0d) not expected in step %0d", ej_tdata, fid(ej_tdata), step
               ));
        end
      end

      // A strobe before the test has set up the model is a design fault, and
      // the model would stop the run before any check could report it
      if (release_strobe && fa_ref_started() == 0) begin
        fail(name, "release strobe before the test started");
      end else if (release_strobe) begin
        if (release_parity != 1'(releases))
          fail(name, $sformatf("release %0d has parity %0d", releases, release_parity));
        missing = fa_ref_release(x, y, releases);
        if (missing != 0)
          fail(name, $sformatf(
               "release of step %0d with %0d expected spikes missing", releases, missing));
        foreach (side_step[flit])
        if (side_step[flit] == releases)
          fail(name, $sformatf("release of step %0d before 0x%016h arrived", releases, flit));
        releases++;
        last_release_cycle <= cycle;
      end
    end
  end

endmodule
