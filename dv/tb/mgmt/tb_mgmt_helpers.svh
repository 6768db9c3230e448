// Torus and single-router helpers of tb_mgmt

  function automatic int tile_of(int x, int y);
    return y * width + x;
  endfunction

  function automatic string tile_name(int t);
    return $sformatf("tile(%0d,%0d)", tile_x[t], tile_y[t]);
  endfunction

  function automatic int dateline_mask(int t);
    int mask = 0;
    for (int p = 0; p < NumTorus; p++)
      if (dateline_out(p, tile_x[t], tile_y[t], width, height)) mask |= 1 << p;
    return mask;
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Waits for a condition on a tile counter with a cycle limit
  task automatic wait_releases(int t, int count, int limit, string what);
    longint start = cycle;
    while (releases_seen[t] < count && cycle - start < limit) @(posedge clk);
    if (releases_seen[t] < count)
      fail(tile_name(t), $sformatf("%s: release %0d not seen within %0d cycles", what, count - 1,
                                   limit));
  endtask

  //--------------------------------------------------------------------------
  // Tile agents
  //--------------------------------------------------------------------------

  task automatic tile_apb(int t, bit write, int word, logic [31:0] data, logic [3:0] strb,
                          output logic [31:0] rdata, output logic err);
    while (apb_lock[t]) @(posedge clk);
    apb_lock[t] = 1;
    apb_write_cmd[t] = write;
    apb_word_cmd[t] = word;
    apb_wdata_cmd[t] = data;
    apb_strobe_cmd[t] = strb;
    apb_sequence[t]++;
    do @(posedge clk); while (apb_acknowledge[t] != apb_sequence[t]);
    rdata = apb_rdata_reply[t];
    err = apb_error_reply[t];
    apb_lock[t] = 0;
  endtask

  task automatic tile_write(int t, int word, logic [31:0] data);
    logic [31:0] unused;
    logic err;
    tile_apb(t, 1, word, data, 4'hF, unused, err);
    if (err) fail(tile_name(t), $sformatf("pslverr on write of 0x%08h to word 0x%03h", data, word));
  endtask

  task automatic tile_read(int t, int word, output logic [31:0] data);
    logic err;
    tile_apb(t, 0, word, '0, '0, data, err);
    if (err) fail(tile_name(t), $sformatf("pslverr on read of word 0x%03h", word));
  endtask

  task automatic tile_expect(int t, int word, logic [31:0] expected, logic [31:0] mask, string what);
    logic [31:0] data;
    tile_read(t, word, data);
    if ((data & mask) !== (expected & mask))
      fail(tile_name(t), $sformatf("%s: word 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)",
                                   what, word, data, expected, mask));
  endtask

  task automatic core_command(int t, int kind, int step, int count, flit_t flit);
    while (core_lock[t]) @(posedge clk);
    core_lock[t] = 1;
    core_kind_cmd[t] = kind;
    core_step_cmd[t] = step;
    core_count_cmd[t] = count;
    core_flit_cmd[t] = flit;
    core_sequence[t]++;
    do @(posedge clk); while (core_acknowledge[t] != core_sequence[t]);
    core_lock[t] = 0;
  endtask

  //--------------------------------------------------------------------------
  // Torus set-up
  //--------------------------------------------------------------------------

  // Global reset with a new geometry; links get no delay and 8 credits
  task automatic prepare_torus(int new_width, int new_height);
    @(negedge clk);
    rst_n = 0;
    width = new_width;
    height = new_height;
    tile_count = width * height;
    if (tile_count > MaxTiles) fail("tb_mgmt", $sformatf("%0dx%0d does not fit", width, height));
    for (int t = 0; t < MaxTiles; t++) begin
      bit used = t < tile_count;
      tile_used[t] = used;
      tile_active[t] = used;
      tile_x[t] = used ? t % width : 0;
      tile_y[t] = used ? t / width : 0;
      port_mask[t] = used ? (width > 1 ? 'h3 : 0) | (height > 1 ? 'hC : 0) : 0;
      for (int p = 0; p < NumTorus; p++) begin
        int x = tile_x[t];
        int y = tile_y[t];
        case (p)
          East: x = (x + 1) % width;
          West: x = (x + width - 1) % width;
          North: y = (y + 1) % height;
          default: y = (y + height - 1) % height;
        endcase
        neighbour_of[t][p] = used ? tile_of(x, y) : t;
        link_enabled[t][p] = port_mask[t][p];
        link_dateline[t][p] = used && dateline_out(p, tile_x[t], tile_y[t], width, height);
        link_flit_delay[t][p] = 0;
        link_credit_delay[t][p] = 0;
        link_credits[t][p] = 8;
      end
      knob_ready[t] = 100;
      knob_stall[t] = 0;
      knob_gap[t] = 3;
      releases_seen[t] = 0;
      vc2_sent[t] = 0;
      for (int p = 0; p < NumTorus; p++) vc2_sent_port[t][p] = 0;
      tree_users[t].delete();
      for (int k = 0; k < MaxTrees; k++) table_mask[t][k] = '0;
      for (int n = 0; n < NumErrClasses; n++) extra_errors[t][n] = 0;
      dest_load[t] = 0;
    end
    fa_ref_reset(width, height);
    wait_cycles(4);
    for (int t = 0; t < tile_count; t++) core_command(t, CoreRestart, 0, 0, '0);
  endtask

  function automatic void set_all_credits(int credits);
    for (int t = 0; t < tile_count; t++)
      for (int p = 0; p < NumTorus; p++) link_credits[t][p] = credits;
  endfunction

  function automatic logic [31:0] credits_word(int t);
    logic [31:0] word = 0;
    for (int p = 0; p < NumTorus; p++) word |= 32'(link_credits[t][p]) << (4 * p);
    return word;
  endfunction

  // Registers and table of one tile, without the port enables
  task automatic program_tile(int t);
    tile_write(t, RegPosition, 32'(tile_x[t]) | 32'(tile_y[t]) << 8);
    tile_write(t, RegSize, 32'(width - 1) | 32'(height - 1) << 8);
    tile_write(t, RegCredits, credits_word(t));
    for (int w = 0; w < TableWords; w++) begin
      logic [31:0] word = 0;
      for (int k = 0; k < 4; k++) begin
        word |= 32'(table_mask[t][4*w+k]) << (8 * k);
        fa_ref_set_entry(tile_x[t], tile_y[t], 4 * w + k, int'(table_mask[t][4*w+k]));
      end
      tile_write(t, RegTable + w, word);
    end
  endtask

  // Bring-up in the specified order: registers and tables, ports, then injection
  task automatic bring_up();
    @(negedge clk);
    rst_n = 1;
    for (int t = 0; t < tile_count; t++) begin
      automatic int tt = t;
      fork
        begin
          tile_expect(tt, RegId, IdValue, '1, "bring-up");
          program_tile(tt);
        end
      join_none
    end
    wait fork;
    for (int t = 0; t < tile_count; t++) begin
      automatic int tt = t;
      fork
        tile_write(tt, RegPortEnable, 32'(port_mask[tt]));
      join_none
      fa_ref_set_port_enable(tile_x[t], tile_y[t], port_mask[t]);
    end
    wait fork;
    for (int t = 0; t < tile_count; t++) begin
      automatic int tt = t;
      fork
        tile_write(tt, RegCtrl, 1);
      join_none
    end
    wait fork;
  endtask

  //--------------------------------------------------------------------------
  // Trees and spikes
  //--------------------------------------------------------------------------

  function automatic void set_mask(int x, int y, int tree, int mask);
    table_mask[tile_of(x, y)][tree] = 5'(mask);
  endfunction

  function automatic void add_user(int t, int tree);
    foreach (tree_users[t][i]) if (tree_users[t][i] == tree) return;
    tree_users[t].push_back(tree);
  endfunction

  // Dimension-ordered tree from a source: along x in one direction, then up
  // and down every column it reaches
  function automatic void legal_tree(int tree, int source);
    int source_x = tile_x[source];
    int source_y = tile_y[source];
    int direction = chance(50) ? East : West;
    int span = width > 1 ? pick(0, width - 1) : 0;
    for (int i = 0; i <= span; i++) begin
      int x = direction == East ? (source_x + i) % width : (source_x + width - i) % width;
      int mask = i < span ? 1 << direction : 0;
      int north_span = 0;
      int south_span = 0;
      if (height > 1) begin
        north_span = pick(0, height - 1);
        south_span = pick(0, height - 1 - north_span);
      end
      if (north_span > 0) mask |= 1 << North;
      if (south_span > 0) mask |= 1 << South;
      if (mask == 0 || chance(60)) mask |= 1 << Local;
      set_mask(x, source_y, tree, mask);
      for (int j = 1; j <= north_span; j++) begin
        int branch = j < north_span ? 1 << North : 0;
        if (branch == 0 || chance(60)) branch |= 1 << Local;
        set_mask(x, (source_y + j) % height, tree, branch);
      end
      for (int j = 1; j <= south_span; j++) begin
        int branch = j < south_span ? 1 << South : 0;
        if (branch == 0 || chance(60)) branch |= 1 << Local;
        set_mask(x, (source_y + height - j) % height, tree, branch);
      end
    end
    add_user(source, tree);
  endfunction

  // Trees 0 .. count-1, each rooted at a random tile
  function automatic void legal_trees(int count);
    for (int k = 0; k < count; k++) legal_tree(k, pick(0, tile_count - 1));
  endfunction

  task automatic add_spikes(int t, int step, int tree, int count);
    repeat (count) begin
      core_command(t, CoreSpike, step, 0, make_spike(0, tree, 0, 0, next_id));
      next_id++;
    end
  endtask

  task automatic random_spikes(int first, int count, int max_spikes);
    for (int step = first; step < first + count; step++)
      for (int t = 0; t < tile_count; t++) begin
        if (tree_users[t].size() == 0) continue;
        repeat (pick(0, max_spikes))
          add_spikes(t, step, tree_users[t][pick(0, tree_users[t].size() - 1)], 1);
      end
  endtask

  // Runs steps on every tile and waits for the last release everywhere
  task automatic run_steps_all(int first, int count);
    for (int t = 0; t < tile_count; t++) begin
      automatic int tt = t;
      fork
        core_command(tt, CoreRun, first, count, '0);
      join_none
    end
    wait fork;
  endtask

  // Quiet links, every expected spike delivered, error counters as the model
  // predicts plus the errors a test provoked itself
  task automatic check_torus(int steps, string what);
    int waited = 0;
    bit quiet;
    do begin
      @(posedge clk);
      waited++;
      quiet = 1;
      for (int t = 0; t < tile_count; t++)
        for (int p = 0; p < NumTorus; p++) if (!link_quiet[t][p]) quiet = 0;
    end while (!quiet && waited < 3000);
    if (!quiet) fail(what, "credits still in flight 3000 cycles after the last release");
    wait_cycles(20);
    for (int t = 0; t < tile_count; t++) begin
      if (releases_seen[t] != steps)
        fail(tile_name(t), $sformatf("%s: %0d releases, expected %0d", what, releases_seen[t], steps));
      for (int s = 0; s < steps; s++)
        if (fa_ref_pending(tile_x[t], tile_y[t], s) != 0)
          fail(tile_name(t), $sformatf("%s: model still expects %0d spikes of step %0d", what,
                                       fa_ref_pending(tile_x[t], tile_y[t], s), s));
    end
    for (int t = 0; t < tile_count; t++) begin
      automatic int tt = t;
      fork
        check_error_counts(tt, what);
      join_none
    end
    wait fork;
  endtask

  task automatic check_error_counts(int t, string what);
    logic [31:0] data;
    logic [31:0] status = 0;
    for (int n = 0; n < NumErrClasses; n++) begin
      longint expected = fa_ref_errors(tile_x[t], tile_y[t], n) + extra_errors[t][n];
      if (expected > 65535) expected = 65535;
      if (expected != 0) status[n] = 1;
      tile_read(t, RegErrCount + n, data);
      if (data !== 32'(expected))
        fail(tile_name(t), $sformatf("%s: ERR_COUNT%0d reads %0d, expected %0d", what, n, data,
                                     expected));
    end
    tile_read(t, RegErrStatus, data);
    if (data !== status)
      fail(tile_name(t), $sformatf("%s: ERR_STATUS reads 0x%04h, expected 0x%04h", what, data,
                                   status));
  endtask

  //--------------------------------------------------------------------------
  // Remote access from a torus tile
  //--------------------------------------------------------------------------

  function automatic void dump_vc2();
    for (int t = 0; t < tile_count; t++)
      $display("  %s VC2 flits sent east %0d west %0d north %0d south %0d", tile_name(t),
               vc2_sent_port[t][East], vc2_sent_port[t][West], vc2_sent_port[t][North],
               vc2_sent_port[t][South]);
  endfunction

  // One remote command; returns the final REMOTE_STATUS and, for a read, the data
  task automatic remote_access(int t, bit read, int dest_x, int dest_y, int addr,
                               logic [31:0] wdata, output logic [31:0] rdata,
                               output logic [31:0] status, input int limit = 50000);
    logic [31:0] unused;
    logic err;
    longint start;
    tile_write(t, RegRemoteDest, 32'(dest_x) | 32'(dest_y) << 8);
    tile_write(t, RegRemoteAddr, 32'(addr));
    if (!read) tile_write(t, RegRemoteWdata, wdata);
    tile_apb(t, 1, RegRemoteCmd, read ? 32'h2 : 32'h1, 4'hF, unused, err);
    if (err) fail(tile_name(t), "pslverr on REMOTE_CMD");
    start = cycle;
    do tile_read(t, RegRemoteStatus, status);
    while (status[0] && cycle - start < limit);
    if (status[0]) begin
      string kind;
      if (read) kind = "read";
      else kind = "write";
      fail(tile_name(t), $sformatf("remote %s of (%0d,%0d) word 0x%03h still busy after %0d cycles",
                                   kind, dest_x, dest_y, addr, limit));
      dump_vc2();
    end
    rdata = '0;
    if (read) tile_read(t, RegRemoteRdata, rdata);
  endtask

  // A table word written remotely (every entry enabled), then read back
  task automatic remote_write_check(int t, int dest, int word, string what);
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] value = $urandom & 32'h1F1F1F1F | 32'h80808080;
    remote_access(t, 0, tile_x[dest], tile_y[dest], word, value, data, status);
    if (status !== StatusDone)
      fail(tile_name(t), $sformatf("%s: write to %s ends with status 0x%02h", what,
                                   tile_name(dest), status));
    remote_access(t, 1, tile_x[dest], tile_y[dest], word, '0, data, status);
    if (status !== StatusDone)
      fail(tile_name(t), $sformatf("%s: read of %s ends with status 0x%02h", what, tile_name(dest),
                                   status));
    if (data !== (value & 32'h1F1F1F1F))
      fail(tile_name(t), $sformatf("%s: word 0x%03h of %s reads 0x%08h remotely, written 0x%08h",
                                   what, word, tile_name(dest), data, value));
  endtask

  //--------------------------------------------------------------------------
  // Single router
  //--------------------------------------------------------------------------

  task automatic solo_reset(int cycles = 4);
    @(negedge clk);
    solo_rst_n = 0;
    solo_inj_tvalid = 0;
    solo_ej_tready = 1;
    foreach (drive_on[p]) drive_on[p] = 0;
    peer_east.stop();
    peer_west.stop();
    peer_north.stop();
    peer_south.stop();
    wait_cycles(cycles);
    @(negedge clk);
    solo_rst_n = 1;
    solo_ejected.delete();
    foreach (solo_out_flits[p]) begin
      solo_out_flits[p] = 0;
      for (int v = 0; v < 3; v++) solo_credit_pulses[p][v] = 0;
    end
  endtask

  task automatic solo_write(int word, logic [31:0] data, logic [3:0] strb = 4'hF,
                            bit expect_error = 0, string what = "");
    logic err;
    solo_apb.write(14'(word << 2), data, strb, err);
    if (err !== expect_error)
      fail("solo", $sformatf("%s: write of 0x%08h (strobes %b) to word 0x%03h: pslverr %b, expected %b",
                             what, data, strb, word, err, expect_error));
  endtask

  task automatic solo_read(int word, output logic [31:0] data, input bit expect_error = 0,
                           input string what = "");
    logic err;
    solo_apb.read(14'(word << 2), data, err);
    if (err !== expect_error)
      fail("solo", $sformatf("%s: read of word 0x%03h: pslverr %b, expected %b", what, word, err,
                             expect_error));
  endtask

  task automatic solo_expect(int word, logic [31:0] expected, logic [31:0] mask = '1,
                             string what = "");
    logic [31:0] data;
    solo_read(word, data, 0, what);
    if ((data & mask) !== (expected & mask))
      fail("solo", $sformatf("%s: word 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", what,
                             word, data, expected, mask));
  endtask

  // Injection from the local driver; returns whether the beat was taken
  task automatic solo_inject(flit_t flit, int limit = 200, bit expect_taken = 1);
    int waited = 0;
    @(negedge clk);
    solo_inj_tvalid = 1;
    solo_inj_tdata = flit;
    forever begin
      @(posedge clk);
      if (solo_inj_tready) break;
      waited++;
      if (waited >= limit) break;
    end
    @(negedge clk);
    solo_inj_tvalid = 0;
    if (expect_taken && waited >= limit)
      fail("solo", $sformatf("beat 0x%016h not taken within %0d cycles", flit, limit));
  endtask

  // Waits until every started peer has sent its queue and got its credits back
  task automatic solo_settle(int extra = 20);
    int waited = 0;
    while (waited < 2000 &&
           (peer_east.tx_pending() + peer_west.tx_pending() + peer_north.tx_pending() +
            peer_south.tx_pending() != 0 ||
            (peer_east.enabled && peer_east.tx_count[0] + peer_east.tx_count[1] +
             peer_east.tx_count[2] != 3 * peer_east.tx_initial) ||
            (peer_west.enabled && peer_west.tx_count[0] + peer_west.tx_count[1] +
             peer_west.tx_count[2] != 3 * peer_west.tx_initial) ||
            (peer_south.enabled && peer_south.tx_count[0] + peer_south.tx_count[1] +
             peer_south.tx_count[2] != 3 * peer_south.tx_initial))) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) fail("solo", "peers did not settle within 2000 cycles");
    wait_cycles(extra);
  endtask

  task automatic solo_check_errors(int expected[NumErrClasses], string what);
    logic [31:0] data;
    logic [31:0] status = 0;
    for (int n = 0; n < NumErrClasses; n++) begin
      if (expected[n] != 0) status[n] = 1;
      solo_read(RegErrCount + n, data, 0, what);
      if (data !== 32'(expected[n]))
        fail("solo", $sformatf("%s: ERR_COUNT%0d reads %0d, expected %0d", what, n, data,
                               expected[n]));
    end
    solo_read(RegErrStatus, data, 0, what);
    if (data !== status)
      fail("solo", $sformatf("%s: ERR_STATUS reads 0x%04h, expected 0x%04h", what, data, status));
  endtask
