// Single-router testbench: one router between four link peers and a core model

module tb_router;

  import fa_tb_pkg::*;
  import fa_ref_pkg::*;

  // Clock and reset
  logic   clk = 0;
  logic   rst_n = 0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Torus links, indexed by port
  logic        in_valid       [4];
  logic [ 1:0] in_vc          [4];
  logic [63:0] in_flit        [4];
  logic [ 2:0] in_credit      [4];
  logic        in_bubble      [4];
  logic        out_valid      [4];
  logic [ 1:0] out_vc         [4];
  logic [63:0] out_flit       [4];
  logic [ 2:0] out_credit     [4];
  logic        out_bubble     [4];
  logic        in_mark_req    [4];
  logic        in_mark_ack    [4];
  logic        out_mark_req   [4];
  logic        out_mark_ack   [4];

  // Local port and APB
  logic        inj_tvalid;
  logic        inj_tready;
  logic [63:0] inj_tdata;
  logic        ej_tvalid;
  logic        ej_tready;
  logic [63:0] ej_tdata;
  logic        release_strobe;
  logic        release_parity;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [13:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  fa_tb_router_block dut (
      .credit_count(),
      .*
  );

  fa_tb_apb #(
      .Name("apb")
  ) apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  fa_tb_core #(
      .X(1),
      .Y(1),
      .Seed(11)
  ) core (
      .clk           (clk),
      .rst_n         (rst_n),
      .inj_tvalid    (inj_tvalid),
      .inj_tready    (inj_tready),
      .inj_tdata     (inj_tdata),
      .ej_tvalid     (ej_tvalid),
      .ej_tready     (ej_tready),
      .ej_tdata      (ej_tdata),
      .release_strobe(release_strobe),
      .release_parity(release_parity)
  );

  for (genvar p = 0; p < 4; p++) begin : g_peer
    fa_tb_link_peer #(
        .Name(port_name(p)),
        .Seed(101 + p)
    ) peer (
        .clk        (clk),
        .rst_n      (rst_n),
        .tx_valid   (in_valid[p]),
        .tx_vc      (in_vc[p]),
        .tx_flit    (in_flit[p]),
        .tx_credit  (in_credit[p]),
        .tx_bubble  (in_bubble[p]),
        .tx_mark_req(in_mark_req[p]),
        .tx_mark_ack(in_mark_ack[p]),
        .rx_valid   (out_valid[p]),
        .rx_vc      (out_vc[p]),
        .rx_flit    (out_flit[p]),
        .rx_credit  (out_credit[p]),
        .rx_bubble  (out_bubble[p]),
        .rx_mark_req(out_mark_req[p]),
        .rx_mark_ack(out_mark_ack[p])
    );

    always @(posedge clk)
      while (peer.arrivals.size() != 0)
        handle_arrival(p, peer.arrivals.pop_front());
  end

  // Peers by variable index
  `define ON_PEER(p, call) \
    case (p) \
      0: g_peer[0].peer.call; \
      1: g_peer[1].peer.call; \
      2: g_peer[2].peer.call; \
      default: g_peer[3].peer.call; \
    endcase

  `define GET_PEER(p, target, field) \
    case (p) \
      0: target = g_peer[0].peer.field; \
      1: target = g_peer[1].peer.field; \
      2: target = g_peer[2].peer.field; \
      default: target = g_peer[3].peer.field; \
    endcase

  `define SET_PEER(p, field, value) \
    case (p) \
      0: g_peer[0].peer.field = value; \
      1: g_peer[1].peer.field = value; \
      2: g_peer[2].peer.field = value; \
      default: g_peer[3].peer.field = value; \
    endcase

  // Configuration of the tile
  int width = 4;
  int height = 4;
  int pos_x = 1;
  int pos_y = 1;
  int port_enable = 0;
  int router_credits[4] = '{8, 8, 8, 8};
  int peer_credits[4] = '{8, 8, 8, 8};
  int table_shadow[int];
  int dateline_outputs = 0;

  // Expected torus branches, by spike id
  typedef struct {
    int    torus_mask;
    int    vc1_mask;
    flit_t flit;
    int    step;
    int    in_port;
  } expect_t;
  expect_t expected[int unsigned];
  int token_base = 0;
  int tokens_seen[4][2];
  longint branches_seen = 0;

  // Latency log
  bit log_latency = 0;
  longint in_cycle_of[int unsigned];
  typedef struct {
    int unsigned id;
    int in_port;
    int in_vc;
    int out_port;
    longint latency;
  } latency_t;
  latency_t latencies[$];

  // Output activity, counted while measuring
  bit measuring = 0;
  longint busy_cycles[5];
  longint taken_cycles[5];
  longint offered_cycles = 0;
  longint measured_cycles = 0;

  // Peer traffic plan
  typedef struct {
    int    port;
    int    vc;
    int    step;
    flit_t flit;
  } peer_plan_t;
  peer_plan_t peer_plan[$];

  int unsigned next_id = 1;
  int unsigned branch_count = 0;
  string test_name = "";
  longint watchdog_limit = 400_000;
  bit test_done = 0;

  function automatic bit live_vc(int port, int vc, bit input_side);
    if (!port_enable[port]) return 0;
    if (vc == 0)
      return input_side ? !dateline_in(
          port, pos_x, pos_y, width, height
      ) : !dateline_out(
          port, pos_x, pos_y, width, height
      );
    return 1;
  endfunction

  // Result line and exit
  task automatic end_test(bit passed, string reason = "");
    if (test_done) return;
    test_done = 1;
    if (passed && fail_count == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %s", test_name, fail_count != 0 ? first_failure : reason);
      $fatal(1);
    end
  endtask

  function automatic void show_state();
    string line = $sformatf(
        "state: step base %0d, %0d releases, %0d spikes injected, tokens seen",
        token_base,
        core.releases,
        core.injected
    );
    for (int p = 0; p < 4; p++)
    line = {line, $sformatf(" %s %0d/%0d", port_name(p), tokens_seen[p][0], tokens_seen[p][1])};
    $display("%s", line);
    for (int p = 0; p < 4; p++) begin
      int queued;
      int returns;
      `GET_PEER(p, queued, tx_pending())
      `GET_PEER(p, returns, rx_outstanding())
      $display("  %s peer: %0d flits queued, %0d credits to return", port_name(p), queued, returns);
    end
    $display("  %0d spikes with torus branches outstanding, %0d local", expected.size(),
             core.side_step.size());
  endfunction

  always @(posedge clk) begin
    if (fail_count != 0 && !test_done) end_test(0);
    if (cycle > watchdog_limit && !test_done) begin
      show_state();
      fail("watchdog", $sformatf("no end after %0d cycles", watchdog_limit));
      end_test(0);
    end
  end

  // Route table, model and design
  function automatic void set_entry(int tree, int mask);
    table_shadow[tree] = mask;
  endfunction

  task automatic write_table();
    int words[int];
    foreach (table_shadow[tree]) words[tree/4] = 1;
    foreach (words[word]) begin
      logic [31:0] data = '0;
      for (int k = 0; k < 4; k++)
      if (table_shadow.exists(word * 4 + k)) data[8*k+:8] = 8'(table_shadow[word*4+k]);
      apb.write_word(RegTable + word, data);
    end
  endtask

  function automatic void load_model();
    fa_ref_reset(width, height);
    for (int tile_x = 0; tile_x < width; tile_x++)
    for (int tile_y = 0; tile_y < height; tile_y++) begin
      int ring_mask = (width > 1 ? 'h3 : 0) | (height > 1 ? 'hC : 0);
      bit here = tile_x == pos_x && tile_y == pos_y;
      fa_ref_set_port_enable(tile_x, tile_y, here ? port_enable : ring_mask);
      foreach (table_shadow[tree])
      fa_ref_set_entry(tile_x, tile_y, tree, here ? table_shadow[tree] : 0);
    end
  endfunction

  // Bring the tile up at a position with the given port enables
  task automatic configure(int new_width, int new_height, int new_x, int new_y, int enables);
    logic [31:0] credits = '0;
    apb.write_word(RegCtrl, 0);
    apb.write_word(RegPortEnable, 0);
    for (int p = 0; p < 4; p++) `ON_PEER(p, stop())

    width = new_width;
    height = new_height;
    pos_x = new_x;
    pos_y = new_y;
    port_enable = enables;
    core.x = new_x;
    core.y = new_y;
    dateline_outputs = 0;
    for (int p = 0; p < 4; p++)
      if (dateline_out(p, pos_x, pos_y, width, height)) dateline_outputs |= 1 << p;
    load_model();

    for (int p = 0; p < 4; p++) credits[4*p+:4] = 4'(router_credits[p]);
    apb.write_word(RegPosition, {16'h0, 8'(pos_y), 8'(pos_x)});
    apb.write_word(RegSize, {16'h0, 8'(height - 1), 8'(width - 1)});
    apb.write_word(RegCredits, credits);
    write_table();
    clear_errors();

    token_base = core.releases;
    foreach (tokens_seen[p, v]) tokens_seen[p][v] = 0;
    apb.write_word(RegPortEnable, enables);
    for (int p = 0; p < 4; p++)
      if (enables[p])
        `ON_PEER(p, start(
                 peer_credits[p],
                 router_credits[p],
                 dateline_in(
                     p, pos_x, pos_y, width, height
                 ),
                 dateline_out(
                     p, pos_x, pos_y, width, height)
                 ))
    for (int p = 0; p < 4; p++) `SET_PEER(p, rx_token_base, token_base)
    apb.write_word(RegCtrl, 1);
  endtask

  task automatic clear_errors();
    for (int n = 0; n < NumErrClasses; n++) apb.write_word(RegErrCount + n, 0);
    apb.write_word(RegErrStatus, '1);
  endtask

  task automatic reset_router(int cycles = 5);
    rst_n <= 0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1;
  endtask

  // Expectations. The model's hop counts the branches it removes. That is
  // what a spike from a torus port needs, because the model has no other entry
  // point at a torus input. A core spike is counted again when the core reports
  // it to the model, so its hop counts are taken back here.
  // With keep_counts set the counts stay, for core beats that are not reported
  // to the model.
  function automatic int model_hop(int in_port, int in_vc, int tree, output int vc1_mask,
                                   input bit keep_counts = 0);
    int own_vc1;
    int turns;
    int disabled;
    int no_branch;
    int own;
    int hop;
    longint counted[NumErrClasses];
    for (int n = 0; n < NumErrClasses; n++) counted[n] = fa_ref_errors(pos_x, pos_y, n);
    hop = fa_ref_hop(pos_x, pos_y, in_port, in_vc, tree, vc1_mask);
    if (in_port == Local && !keep_counts)
      for (int n = 0; n < NumErrClasses; n++)
      fa_ref_add_errors(pos_x, pos_y, n, int'(counted[n] - fa_ref_errors(pos_x, pos_y, n)));

    own = spike_branches(
        in_port,
        in_vc,
        table_shadow[tree],
        port_enable,
        dateline_outputs,
        own_vc1,
        turns,
        disabled,
        no_branch
    );
    if (in_port != Local && !live_vc(in_port, in_vc, 1)) own = 0;
    if (own != hop || ((own_vc1 ^ vc1_mask) & hop & 'hF) != 0)
      fail("model", $sformatf(
           "hop of tree %0d (mask 0x%02h) from %s VC%0d: model 0x%02h vc1 0x%x, spec 0x%02h vc1 0x%x",
           tree,
           table_shadow[tree],
           port_name(
               in_port
           ),
           in_vc,
           hop,
           vc1_mask,
           own,
           own_vc1
           ));
    return hop;
  endfunction

  function automatic void expect_spike(int in_port, int in_vc, int step, flit_t flit);
    expect_t entry;
    int vc1_mask;
    int hop = model_hop(in_port, in_vc, ftree(flit), vc1_mask);
    entry.torus_mask = hop & 'hF;
    entry.vc1_mask = vc1_mask;
    entry.flit = flit;
    entry.step = step;
    entry.in_port = in_port;
    if (entry.torus_mask != 0) expected[fid(flit)] = entry;
    if (in_port != Local && hop[Local]) core.expect_side(flit, step);
  endfunction

  // A peer spike of a step on a tree, registered now and sent at the step
  function automatic flit_t peer_spike(int port, int vc, int step, int tree);
    peer_plan_t entry;
    entry.port = port;
    entry.vc   = vc;
    entry.step = step;
    entry.flit = make_spike(step, tree, pos_x + 16, pos_y + 16, next_id++);
    peer_plan.push_back(entry);
    return entry.flit;
  endfunction

  function automatic flit_t core_spike(int step, int tree);
    flit_t flit = make_spike(step, tree, pos_x, pos_y, next_id++);
    core.add_spike(step, flit);
    expect_spike(Local, 0, step, flit);
    return flit;
  endfunction

  // Send a flit at once, outside the plan
  function automatic void peer_send_now(int port, int vc, int step, flit_t flit);
    if (ftype(flit) == TypeSpike) expect_spike(port, vc, step, flit);
    `ON_PEER(port, send(vc, flit))
  endfunction

  function automatic void peer_tokens(int port, int step);
    for (int vc = 0; vc < 2; vc++)
    if (live_vc(port, vc, 1)) `ON_PEER(port, send(vc, make_token(step)))
  endfunction

  // Queue one step of every enabled peer: spikes in random order, then tokens
  function automatic void peers_step(int step);
    for (int p = 0; p < 4; p++) begin
      peer_plan_t mine[$];
      if (!port_enable[p]) continue;
      foreach (peer_plan[i])
      if (peer_plan[i].port == p && peer_plan[i].step == step) mine.push_back(peer_plan[i]);
      mine.shuffle();
      foreach (mine[i]) peer_send_now(p, mine[i].vc, step, mine[i].flit);
      peer_tokens(p, step);
    end
  endfunction

  function automatic bit step_done(int step);
    if (core.releases <= step) return 0;
    for (int p = 0; p < 4; p++)
    for (int vc = 0; vc < 2; vc++)
    if (live_vc(p, vc, 0) && token_base + tokens_seen[p][vc] <= step) return 0;
    return 1;
  endfunction

  task automatic peers_run(int first, int count);
    for (int step = first; step < first + count; step++) begin
      peers_step(step);
      while (!(step_done(step))) @(posedge clk);
    end
  endtask

  // Forked branches draw from their own generators
  function automatic void seed_branch();
    seed_process(1000 + branch_count++);
  endfunction

  task automatic run_steps(int first, int count);
    fork
      begin
        seed_branch();
        core.run_steps(first, count);
      end
      begin
        seed_branch();
        peers_run(first, count);
      end
    join
  endtask

  // Arrivals at the peers
  function automatic void token_arrived(int port, int vc);
    int step = token_base + tokens_seen[port][vc];
    foreach (expected[id])
    if (expected[id].torus_mask[port] && expected[id].vc1_mask[port] == vc[0] &&
          expected[id].step <= step)
      fail(port_name(port), $sformatf(
           "token of step %0d on VC%0d ahead of spike id %0d", step, vc, id));
    tokens_seen[port][vc]++;
  endfunction

  function automatic void handle_arrival(int port, arrival_t arrival);
    int unsigned id = fid(arrival.flit);
    expect_t entry;
    if (arrival.vc > 1) return;
    if (ftype(arrival.flit) == TypeToken) begin
      token_arrived(port, arrival.vc);
      return;
    end
    if (!expected.exists(id) || !expected[id].torus_mask[port]) begin
      fail(port_name(port), $sformatf(
           "unexpected spike 0x%016h (id %0d) on VC%0d", arrival.flit, id, arrival.vc));
      return;
    end
    entry = expected[id];
    if (arrival.vc != int'(entry.vc1_mask[port]))
      fail(port_name(port), $sformatf(
           "spike id %0d on VC%0d, expected VC%0d", id, arrival.vc, entry.vc1_mask[port]));
    if (arrival.flit != entry.flit)
      fail(port_name(port), $sformatf(
           "spike id %0d is 0x%016h, expected 0x%016h", id, arrival.flit, entry.flit));
    if (token_base + tokens_seen[port][arrival.vc] > entry.step)
      fail(port_name(port), $sformatf("spike id %0d of step %0d after its token", id, entry.step));
    if (log_latency && in_cycle_of.exists(id))
      latencies.push_back('{id, entry.in_port, 0, port, arrival.cycle - in_cycle_of[id]});
    entry.torus_mask &= ~(1 << port);
    branches_seen++;
    if (entry.torus_mask == 0) expected.delete(id);
    else expected[id] = entry;
  endfunction

  // Input and local output monitor
  logic ej_was_valid = 0;
  always @(posedge clk) begin
    if (log_latency) begin
      for (int p = 0; p < 4; p++)
      if (in_valid[p] && ftype(in_flit[p]) == TypeSpike && !in_cycle_of.exists(fid(in_flit[p])))
        in_cycle_of[fid(in_flit[p])] = cycle;
      if (inj_tvalid && inj_tready && ftype(inj_tdata) == TypeSpike)
        in_cycle_of[fid(inj_tdata)] = cycle;
      if (ej_tvalid && !ej_was_valid && in_cycle_of.exists(fid(ej_tdata)))
        latencies.push_back('{fid(ej_tdata), -1, 0, Local, cycle - in_cycle_of[fid(ej_tdata)]});
    end
    ej_was_valid <= ej_tvalid && !ej_tready;
    if (measuring) begin
      measured_cycles++;
      for (int p = 0; p < 4; p++) if (out_valid[p]) busy_cycles[p]++;
      if (ej_tvalid && ej_tready) busy_cycles[Local]++;
      for (int p = 0; p < 4; p++) if (in_valid[p]) taken_cycles[p]++;
      if (inj_tvalid && inj_tready) taken_cycles[Local]++;
      if (inj_tvalid) offered_cycles++;
    end
  end

  // Every valid, ready, credit, bubble and strobe output low from the second
  // cycle of reset on; data outputs carry no meaning while their valid is low
  logic reset_seen = 0;
  always @(posedge clk) begin
    reset_seen <= !rst_n;
    if (!rst_n && reset_seen) begin
      string high;
      high = "";
      if (inj_tready) high = {high, " inj_tready"};
      if (ej_tvalid) high = {high, " ej_tvalid"};
      if (release_strobe) high = {high, " release_strobe"};
      if (pready) high = {high, " pready"};
      for (int p = 0; p < 4; p++) begin
        if (out_valid[p]) high = {high, " ", port_name(p), "_out_valid"};
        if ((|in_credit[p]) || in_bubble[p]) high = {high, " ", port_name(p), "_in_credit/bubble"};
      end
      if (high != "") fail("reset", {"outputs high while rst_n is low:", high});
    end
  end

  // Quiescence and end checks
  function automatic bit peers_idle();
    int pending = 0;
    int value;
    for (int p = 0; p < 4; p++) begin
      `GET_PEER(p, value, tx_pending())
      pending += value;
      `GET_PEER(p, value, rx_outstanding())
      pending += value;
    end
    return pending == 0 && !inj_tvalid && !ej_tvalid;
  endfunction

  task automatic wait_quiet(int settle = 40);
    int idle = 0;
    while (idle < settle) begin
      @(posedge clk);
      idle = peers_idle() ? idle + 1 : 0;
    end
  endtask

  task automatic check_errors();
    logic [31:0] status;
    logic [31:0] expected_status = 0;
    for (int n = 0; n < NumErrClasses; n++) begin
      logic [31:0] count;
      longint model = fa_ref_errors(pos_x, pos_y, n);
      if (model > 'hFFFF) model = 'hFFFF;
      if (model != 0) expected_status[n] = 1;
      apb.read_word(RegErrCount + n, count);
      if (count[15:0] != 16'(model))
        fail("errors", $sformatf("ERR_COUNT%0d is %0d, model says %0d", n, count[15:0], model));
    end
    apb.read_word(RegErrStatus, status);
    if (status[NumErrClasses-1:0] != expected_status[NumErrClasses-1:0])
      fail("errors", $sformatf(
           "ERR_STATUS is 0x%04h, expected 0x%04h", status[12:0], expected_status[12:0]));
  endtask

  task automatic final_checks();
    logic [31:0] flush;
    int shown = 0;
    wait_quiet();
    for (int p = 0; p < 4; p++) `ON_PEER(p, check_quiet())
    foreach (expected[id]) begin
      if (shown++ < 5)
        fail("scoreboard", $sformatf(
             "spike id %0d from %s never left on outputs 0x%x",
             id,
             port_name(
                 expected[id].in_port
             ),
             expected[id].torus_mask
             ));
    end
    foreach (core.side_step[flit])
      fail("scoreboard", $sformatf("spike 0x%016h never reached the core", flit));
    apb.read_word(RegFlush, flush);
    if (!flush[2]) fail("flush", $sformatf("FLUSH.EMPTY clear at quiescence (0x%08h)", flush));
    check_errors();
  endtask

  // VC2 flits and credit bubbles seen at the torus ports
  flit_t vc2_out[4][$];
  bit vc2_credit_bubble[4][$];
  int bubbles_without_credit = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 4; p++) begin
        if (out_valid[p] && out_vc[p] == 2) vc2_out[p].push_back(out_flit[p]);
        if (in_credit[p][2]) vc2_credit_bubble[p].push_back(in_bubble[p]);
        else if (in_bubble[p]) bubbles_without_credit++;
      end
    end
  end

  // VC2 arrivals, departures and credit returns per torus port, with their cycles
  typedef struct {
    flit_t  flit;
    longint cycle;
    bit     bubble;
  } vc2_event_t;
  vc2_event_t vc2_arrivals[4][$];
  vc2_event_t vc2_departures[4][$];
  vc2_event_t vc2_credits[4][$];
  longint mark_request_cycles[4][$];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < 4; p++) begin
        if (in_valid[p] && in_vc[p] == 2)
          vc2_arrivals[p].push_back('{flit: in_flit[p], cycle: cycle, bubble: 0});
        if (out_valid[p] && out_vc[p] == 2)
          vc2_departures[p].push_back('{flit: out_flit[p], cycle: cycle, bubble: 0});
        if (in_credit[p][2]) vc2_credits[p].push_back('{flit: '0, cycle: cycle, bubble: in_bubble[p]});
        if (in_mark_req[p]) mark_request_cycles[p].push_back(cycle);
      end
    end
  end

  // Reset while the management unit holds a remote write and the west output is
  // sending, then every output stays idle and no credit comes back
  logic reset_was_high = 1;
  bit   west_busy_at_reset = 0;
  bit   busy_at_reset[4];
  bit   ejecting_at_reset = 0;
  bit   reset_edge_seen = 0;
  always @(posedge clk) begin
    reset_was_high <= rst_n;
    if (reset_was_high && !rst_n) begin
      reset_edge_seen = 1;
      west_busy_at_reset = out_valid[West];
      for (int p = 0; p < 4; p++) busy_at_reset[p] = out_valid[p];
      ejecting_at_reset = ej_tvalid && !ej_tready;
    end
  end

  // VC2 flits leaving west, in their order
  flit_t west_vc2[$];
  always @(posedge clk)
    if (out_valid[West] && out_vc[West] == 2)
      west_vc2.push_back(out_flit[West]);

  // Tests, in a class so that each compiles as its own function
  class router_env;
    `include "tb_router_tests.svh"
    `include "tb_router_vc2_entry.svh"
    `include "tb_router_vc2_reserve.svh"
    `include "tb_router_lru.svh"
    `include "tb_router_owed.svh"
    `include "tb_router_credit_loop.svh"
    `include "tb_router_credit_cross.svh"
  endclass

  router_env env = new;

  initial begin
    int seed;
    seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "unicast_multicast";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog_limit));
    run_seed = seed;
    seed_process(0);
    $display("test %s seed %0d", test_name, seed);
    rst_n <= 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    env.run_test(test_name);
    end_test(1);
  end

endmodule
