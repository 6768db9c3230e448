// Torus of Fritillary-AER routers with core models, die links and a global flush scoreboard

module tb_torus;

  import fa_tb_pkg::*;
  import fa_ref_pkg::*;

  parameter int MaxWidth = 8;
  parameter int MaxHeight = 8;
  localparam int MaxTiles = MaxWidth * MaxHeight;
  localparam int MaxTrees = 64;
  localparam int TableWords = MaxTrees / 4;

  // Clock, reset and run control
  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;
  always #1 clk = ~clk;

  string test_name = "";
  int unsigned seed = 1;
  longint watchdog_cycles = 20000;
  bit gate_clocks = 1;
  bit finished = 0;
  bit trace = 0;

  // Geometry of the current run
  int grid_width = MaxWidth;
  int width = 1;
  int height = 1;
  bit tile_active[MaxTiles];
  int neighbour_of[MaxTiles][4];
  int port_mask[MaxTiles];
  int tiles[$];

  // Links, indexed by sending tile and output port
  int link_flit_delay[MaxTiles][4];
  int link_credit_delay[MaxTiles][4];
  int link_credits[MaxTiles][4];
  bit link_enabled[MaxTiles][4];
  bit link_dateline[MaxTiles][4];
  bit link_quiet[MaxTiles][4];
  longint link_spike_count[MaxTiles][4];
  longint link_spike_first[MaxTiles][4];
  longint link_spike_last[MaxTiles][4];
  int link_tokens[MaxTiles][4][2];
  int link_outstanding[MaxTiles][4][3];
  bit link_exhausted[MaxTiles][4];
  longint link_watch_cycle[MaxTiles][4];
  logic [31:0] watch_id = '1;

  // Core knobs, copied into the core models every cycle
  int knob_ready[MaxTiles];
  bit knob_stall[MaxTiles];
  int knob_gap[MaxTiles];

  // Route tables of the current run
  logic [4:0] table_mask[MaxTiles][MaxTrees];
  int tree_users[MaxTiles][$];
  int unsigned next_id = 1;

  // Fabric nets
  logic out_valid[MaxTiles][4];
  logic [1:0] out_vc[MaxTiles][4];
  logic [63:0] out_flit[MaxTiles][4];
  logic [2:0] out_credit[MaxTiles][4];
  logic out_bubble[MaxTiles][4];
  logic [2:0] in_credit[MaxTiles][4];
  logic in_bubble[MaxTiles][4];
  logic link_valid[MaxTiles][4];
  logic [1:0] link_vc[MaxTiles][4];
  logic [63:0] link_flit[MaxTiles][4];
  logic out_mark_req[MaxTiles][4];
  logic out_mark_ack[MaxTiles][4];
  logic in_mark_req[MaxTiles][4];
  logic link_mark_ack[MaxTiles][4];

  // Credit counters of every output, from inside the router blocks
  logic [fa_pkg::NumVcs-1:0][fa_pkg::CreditWidth-1:0] credit_count[MaxTiles][4];

  // Commands to the tile agents, numbered as in the tile
  typedef enum int {
    CmdSpike = 0,
    CmdRun = 1,
    CmdRaw = 2,
    CmdRestart = 3,
    CmdWrite = 4,
    CmdRead = 5
  } command_kind_t;

  typedef struct {
    command_kind_t kind;
    int word;
    logic [31:0] data;
    logic [3:0] strb;
    int step;
    int count;
    flit_t flit;
  } command_t;

  typedef struct {
    logic [31:0] data;
    logic err;
  } reply_t;

  command_t apb_commands[MaxTiles][$];
  command_t core_commands[MaxTiles][$];
  reply_t apb_replies[MaxTiles][$];

  // Scoreboard state
  int releases_seen[MaxTiles];
  int tokens_taken[MaxTiles];
  bit hold_pending[MaxTiles];
  int wrong_parity_beats[MaxTiles];
  longint last_token_cycle[MaxTiles];
  longint last_release_cycle[MaxTiles];
  longint release_cycles[longint];
  int live_step[int unsigned];
  int live_left[int unsigned];
  flit_t live_flit[int unsigned];
  int expect_left[longint];
  int pending_at[longint];
  int live_per_step[int];
  longint injections = 0;
  longint deliveries = 0;
  int unsigned delivery_cache[int][$];
  int walk_counts[MaxTiles];
  int walk_links[MaxTiles];

  typedef struct {
    int tile;
    int port;
    int vc;
    int hops;
  } hop_t;

  // Test and scoreboard code lives in one class so that Verilator compiles it
  // once instead of inlining it into every caller
  class torus_env;

    // Geometry helpers
    function int tile_of(int x, int y);
      return y * MaxWidth + x;
    endfunction

    function int tile_x(int tile);
      return tile % MaxWidth;
    endfunction

    function int tile_y(int tile);
      return tile / MaxWidth;
    endfunction

    function string tile_name(int tile);
      return $sformatf("tile(%0d,%0d)", tile_x(tile), tile_y(tile));
    endfunction

    function int dateline_mask(int tile);
      int mask = 0;
      for (int p = 0; p < NumTorus; p++)
        if (dateline_out(p, tile_x(tile), tile_y(tile), width, height)) mask |= 1 << p;
      return mask;
    endfunction

    function longint pair_key(int high, int low);
      return {32'(high), 32'(low)};
    endfunction

    // Verdict
    task end_test(bit passed, string reason);
      if (finished) return;
      finished = 1;
      if (passed) begin
        $display("TEST PASSED: %s", test_name);
        $finish;
      end else begin
        $display("TEST FAILED: %s: %s", test_name, reason);
        $stop;
      end
    endtask

    task dump_state();
      foreach (tiles[i])
        $display("  %s releases %0d tokens %0d hold %0d commands %0d", tile_name(tiles[i]),
                 releases_seen[tiles[i]], tokens_taken[tiles[i]], hold_pending[tiles[i]],
                 core_commands[tiles[i]].size());
      $display("  %0d spikes still expected, %0d injected, %0d delivered", live_step.num(),
               injections, deliveries);
    endtask

    // Tree walk from the branch rules, independent of the reference model
    function void walk(int tree, int source);
      hop_t pending[$];
      foreach (walk_counts[t]) begin
        walk_counts[t] = 0;
        walk_links[t] = 0;
      end
      pending.push_back('{tile: source, port: Local, vc: 0, hops: 0});
      while (pending.size() != 0) begin
        hop_t item;
        int keep;
        int vc1;
        int turns;
        int disabled;
        int none;
        item = pending.pop_back();
        keep = spike_branches(item.port, item.vc, int'(table_mask[item.tile][tree]),
                              port_mask[item.tile], dateline_mask(item.tile), vc1, turns, disabled,
                              none);
        if (keep[Local]) walk_counts[item.tile]++;
        for (int p = 0; p < NumTorus; p++) begin
          if (!keep[p]) continue;
          if (item.hops + 1 > 2 * (width + height)) begin
            fail("walk", $sformatf("tree %0d from %s does not end", tree, tile_name(source)));
            return;
          end
          walk_links[item.tile] |= 1 << p;
          pending.push_back('{tile: neighbour_of[item.tile][p], port: opposite(p),
                              vc: (vc1 >> p) & 1, hops: item.hops + 1});
        end
      end
    endfunction

    function void deliveries_of(int tree, int source, ref int unsigned entries[$]);
      int key = tree * MaxTiles + source;
      if (!delivery_cache.exists(key)) begin
        int unsigned list[$];
        walk(tree, source);
        foreach (walk_counts[t])
          if (walk_counts[t] != 0) list.push_back((t << 16) | walk_counts[t]);
        delivery_cache[key] = list;
      end
      entries = delivery_cache[key];
    endfunction

    // Scoreboard events
    function void note_injection(int tile, flit_t flit);
      int step = tokens_taken[tile];
      int unsigned id = fid(flit);
      int unsigned entries[$];
      int total = 0;
      flit_t stamped = with_source(flit, tile_x(tile), tile_y(tile));
      injections++;
      if (live_step.exists(id)) begin
        fail(tile_name(tile), $sformatf("spike id %0d injected twice", id));
        return;
      end
      foreach (live_per_step[k])
        if (live_per_step[k] > 0 && k < step - 1)
          fail(tile_name(tile), $sformatf(
               "step %0d spike injected while %0d spikes of step %0d are still in the network",
               step, live_per_step[k], k));
      deliveries_of(ftree(flit), tile, entries);
      foreach (entries[i]) total += int'(entries[i] & 16'hFFFF);
      if (total == 0) return;
      live_step[id] = step;
      live_left[id] = total;
      live_flit[id] = stamped;
      if (!live_per_step.exists(step)) live_per_step[step] = 0;
      live_per_step[step]++;
      foreach (entries[i]) begin
        int target = int'(entries[i] >> 16);
        int count = int'(entries[i] & 16'hFFFF);
        longint key = pair_key(target, step);
        expect_left[pair_key(int'(id), target)] = count;
        if (!pending_at.exists(key)) pending_at[key] = 0;
        pending_at[key] += count;
      end
    endfunction

    function void note_delivery(int tile, flit_t flit);
      int unsigned id = fid(flit);
      int step;
      longint key = pair_key(int'(id), tile);
      deliveries++;
      if (!live_step.exists(id)) begin
        fail(tile_name(tile), $sformatf("delivery 0x%016h of a spike not in the network", flit));
        return;
      end
      step = live_step[id];
      if (flit != live_flit[id])
        fail(tile_name(tile), $sformatf("delivered 0x%016h, injected as 0x%016h", flit,
                                        live_flit[id]));
      if (releases_seen[tile] > step)
        fail(tile_name(tile), $sformatf("spike id %0d of step %0d delivered after release %0d", id,
                                        step, releases_seen[tile] - 1));
      if (step > releases_seen[tile] + 1)
        fail(tile_name(tile), $sformatf(
             "spike id %0d of step %0d delivered after only %0d releases", id, step,
             releases_seen[tile]));
      if (!expect_left.exists(key)) begin
        fail(tile_name(tile), $sformatf("spike id %0d of step %0d delivered more often than routed",
                                        id, step));
        return;
      end
      expect_left[key] = expect_left[key] - 1;
      if (expect_left[key] == 0) expect_left.delete(key);
      pending_at[pair_key(tile, step)] = pending_at[pair_key(tile, step)] - 1;
      live_left[id] = live_left[id] - 1;
      if (live_left[id] == 0) begin
        live_step.delete(id);
        live_left.delete(id);
        live_flit.delete(id);
        live_per_step[step] = live_per_step[step] - 1;
      end
    endfunction

    function void note_release(int tile, int parity);
      int step = releases_seen[tile];
      longint key = pair_key(tile, step);
      if (parity != step % 2)
        fail(tile_name(tile), $sformatf("release %0d has parity %0d", step, parity));
      if (pending_at.exists(key) && pending_at[key] != 0)
        fail(tile_name(tile), $sformatf("release of step %0d with %0d spikes still on their way",
                                        step, pending_at[key]));
      releases_seen[tile]++;
      last_release_cycle[tile] = cycle;
      release_cycles[key] = cycle;
    endfunction

    // Places of the tiles and links, from names like tb_torus.row[2].col[5].port[1].link
    function void place_numbers(string path, ref int numbers[$]);
      for (int i = 0; i < path.len(); i++) begin
        if (path[i] == "[") begin
          int value = 0;
          for (int j = i + 1; j < path.len() && path[j] != "]"; j++)
            value = value * 10 + (path[j] - "0");
          numbers.push_back(value);
        end
      end
    endfunction

    function void place_tile(string path, output int index, output int x, output int y);
      int numbers[$];
      place_numbers(path, numbers);
      y = numbers[0];
      x = numbers[1];
      index = tile_of(x, y);
    endfunction

    function void place_link(string path, output int tile, output int port);
      int numbers[$];
      place_numbers(path, numbers);
      tile = tile_of(numbers[1], numbers[0]);
      port = numbers[2];
    endfunction

    function string link_name(int tile, int port);
      return $sformatf("link(%0d,%0d).%s", tile_x(tile), tile_y(tile), port_name(port));
    endfunction

    // APB agent results
    function void apb_done(int tile, logic err, logic [31:0] data);
      if (apb_commands[tile][0].kind == CmdWrite) begin
        if (err)
          fail(tile_name(tile), $sformatf("pslverr on write of 0x%08h to word 0x%03h",
                                          apb_commands[tile][0].data, apb_commands[tile][0].word));
      end else begin
        apb_replies[tile].push_back('{data: data, err: err});
      end
    endfunction

    // Link checks at the sending end, once per link and cycle
    function void link_cycle(int tile, int port, logic [2:0] credit);
      if (!rst_n) begin
        for (int v = 0; v < 3; v++) link_outstanding[tile][port][v] = 0;
        link_tokens[tile][port] = '{0, 0};
        link_spike_count[tile][port] = 0;
        link_spike_first[tile][port] = -1;
        link_spike_last[tile][port] = -1;
        link_watch_cycle[tile][port] = -1;
        link_quiet[tile][port] = 1;
        link_exhausted[tile][port] = 0;
        return;
      end
      if (link_flit_delay[tile][port] > 63 || link_credit_delay[tile][port] > 63)
        fail(link_name(tile, port), "delay does not fit the 64-entry delay line");

      if (out_valid[tile][port]) begin
        int vc = int'(out_vc[tile][port]);
        flit_t flit = out_flit[tile][port];
        int kind = ftype(flit);
        if (trace)
          $display("%0d %s sends VC%0d 0x%016h", cycle, link_name(tile, port), vc, flit);
        if (!link_enabled[tile][port])
          fail(link_name(tile, port), "flit sent on a link whose ports stay disabled");
        if (vc == 3) begin
          fail(link_name(tile, port), "flit sent on VC3");
        end else begin
          if (vc == 0 && link_dateline[tile][port])
            fail(link_name(tile, port), "flit sent on VC0 of a dateline link");
          if (vc < 2 && kind > TypeToken)
            fail(link_name(tile, port), $sformatf("management flit 0x%016h on VC%0d", flit, vc));
          if (vc == 2 && kind <= TypeToken)
            fail(link_name(tile, port), $sformatf("spike or token 0x%016h on VC2", flit));
          if (link_outstanding[tile][port][vc] >= link_credits[tile][port])
            fail(link_name(tile, port), $sformatf(
                 "VC%0d flit sent with no credit left (%0d of %0d in the loop)", vc,
                 link_outstanding[tile][port][vc], link_credits[tile][port]));
          link_outstanding[tile][port][vc]++;
          if (link_outstanding[tile][port][vc] == link_credits[tile][port])
            link_exhausted[tile][port] = 1;
          if (vc < 2 && kind == TypeToken) begin
            if (fparity(flit) != link_tokens[tile][port][vc] % 2)
              fail(link_name(tile, port), $sformatf("token %0d on VC%0d has parity %0d",
                                                    link_tokens[tile][port][vc], vc,
                                                    fparity(flit)));
            link_tokens[tile][port][vc]++;
          end
          if (vc < 2 && kind == TypeSpike) begin
            link_spike_count[tile][port]++;
            if (link_spike_first[tile][port] < 0) link_spike_first[tile][port] = cycle;
            link_spike_last[tile][port] = cycle;
            if (fid(flit) == watch_id) link_watch_cycle[tile][port] = cycle;
          end
        end
      end

      // A credit seen in this cycle is usable from the next one
      for (int v = 0; v < 3; v++) begin
        if (credit[v]) begin
          if (link_outstanding[tile][port][v] == 0)
            fail(link_name(tile, port), $sformatf("VC%0d credit with no flit in the loop", v));
          else link_outstanding[tile][port][v]--;
        end
      end
      link_quiet[tile][port] = link_outstanding[tile][port][0] == 0 &&
          link_outstanding[tile][port][1] == 0 && link_outstanding[tile][port][2] == 0;
    endfunction

    // Local port monitor, one call per tile and cycle
    function void monitor_local(int tile, bit inj_fire, bit inj_ready, flit_t inj_data,
                                          bit ej_fire, flit_t ej_data, bit strobe, bit parity);
      bit held = hold_pending[tile] && !(strobe && parity == 1'(tokens_taken[tile] - 1));
    if (trace) begin
      if (inj_fire) $display("%0d %s inject 0x%016h", cycle, tile_name(tile), inj_data);
      if (ej_fire) $display("%0d %s eject 0x%016h", cycle, tile_name(tile), ej_data);
      if (strobe) $display("%0d %s release parity %0d", cycle, tile_name(tile), parity);
    end
      if (inj_fire) begin
        if (held) fail(tile_name(tile), "beat accepted while the core is held for a release");
        if (fparity(inj_data) != tokens_taken[tile] % 2) begin
          wrong_parity_beats[tile]++;
        end else if (ftype(inj_data) == TypeSpike) begin
          note_injection(tile, inj_data);
        end else if (ftype(inj_data) == TypeToken) begin
          tokens_taken[tile]++;
          hold_pending[tile] = 1;
          last_token_cycle[tile] = cycle;
        end
      end else if (held && inj_ready) begin
        fail(tile_name(tile), $sformatf("inj_tready high before the release of step %0d",
                                        tokens_taken[tile] - 1));
      end
      if (ej_fire) note_delivery(tile, ej_data);
      if (strobe) begin
        note_release(tile, int'(parity));
        if (hold_pending[tile] && parity == 1'(tokens_taken[tile] - 1)) hold_pending[tile] = 0;
      end
    endfunction

    // Run set-up
    task wait_cycles(int count);
      repeat (count) @(posedge clk);
    endtask

    task prepare_run(int new_width, int new_height);
      if (new_width > MaxWidth || new_height > MaxHeight) begin
        fail("tb_torus", $sformatf("a %0dx%0d torus does not fit the %0dx%0d build", new_width,
                                   new_height, MaxWidth, MaxHeight));
        wait_cycles(100);
      end
      @(negedge clk);
      rst_n = 0;
      wait_cycles(2);
      @(negedge clk);
      width = new_width;
      height = new_height;
      tiles.delete();
      for (int t = 0; t < MaxTiles; t++) begin
        bit active = tile_x(t) < width && tile_y(t) < height;
        tile_active[t] = active;
        if (active) tiles.push_back(t);
        port_mask[t] = active ? (width > 1 ? 'h3 : 0) | (height > 1 ? 'hC : 0) : 0;
        for (int p = 0; p < NumTorus; p++) begin
          int x = tile_x(t);
          int y = tile_y(t);
          case (p)
            East: x = (x + 1) % width;
            West: x = (x + width - 1) % width;
            North: y = (y + 1) % height;
            default: y = (y + height - 1) % height;
          endcase
          neighbour_of[t][p] = active ? tile_of(x, y) : t;
          link_enabled[t][p] = port_mask[t][p];
          link_dateline[t][p] = active && dateline_out(p, tile_x(t), tile_y(t), width, height);
          link_flit_delay[t][p] = 0;
          link_credit_delay[t][p] = 0;
          link_credits[t][p] = 8;
        end
        knob_ready[t] = 100;
        knob_stall[t] = 0;
        knob_gap[t] = 3;
        releases_seen[t] = 0;
        tokens_taken[t] = 0;
        hold_pending[t] = 0;
        wrong_parity_beats[t] = 0;
        last_token_cycle[t] = -1;
        last_release_cycle[t] = -1;
        tree_users[t].delete();
        for (int k = 0; k < MaxTrees; k++) table_mask[t][k] = '0;
      end
      live_step.delete();
      live_left.delete();
      live_flit.delete();
      expect_left.delete();
      pending_at.delete();
      live_per_step.delete();
      release_cycles.delete();
      delivery_cache.delete();
      fa_ref_reset(width, height);
      foreach (tiles[i])
        core_commands[tiles[i]].push_back('{kind: CmdRestart, step: 0, default: 0});
      wait_cycles(4);
    endtask

    task wait_apb();
      bit busy;
      do begin
        @(posedge clk);
        busy = 0;
        foreach (tiles[i]) if (apb_commands[tiles[i]].size() != 0) busy = 1;
      end while (busy);
    endtask

    task wait_cores();
      bit busy;
      do begin
        @(posedge clk);
        busy = 0;
        foreach (tiles[i]) if (core_commands[tiles[i]].size() != 0) busy = 1;
      end while (busy);
    endtask

    function void apb_write(int tile, int word, logic [31:0] data);
      apb_commands[tile].push_back('{kind: CmdWrite, word: word, data: data, strb: 4'hF,
                                     default: 0});
    endfunction

    function void apb_read(int tile, int word);
      apb_commands[tile].push_back('{kind: CmdRead, word: word, default: 0});
    endfunction

    task read_word(int tile, int word, output logic [31:0] data);
      apb_replies[tile].delete();
      apb_read(tile, word);
      while (apb_commands[tile].size() != 0) @(posedge clk);
      data = apb_replies[tile][0].data;
      if (apb_replies[tile][0].err)
        fail(tile_name(tile), $sformatf("pslverr on read of word 0x%03h", word));
    endtask

    // Bring-up in the order of the specification, with the model kept in step
    task bring_up();
      wait_cores();
      @(negedge clk);
      rst_n = 1;
      foreach (tiles[i]) begin
        int t = tiles[i];
        logic [31:0] credits = 0;
        apb_replies[t].delete();
        apb_read(t, RegId);
        apb_write(t, RegPosition, 32'(tile_x(t)) | 32'(tile_y(t)) << 8);
        apb_write(t, RegSize, 32'(width - 1) | 32'(height - 1) << 8);
        for (int p = 0; p < NumTorus; p++) credits |= 32'(link_credits[t][p]) << (4 * p);
        apb_write(t, RegCredits, credits);
        for (int w = 0; w < TableWords; w++) begin
          logic [31:0] word = 0;
          for (int k = 0; k < 4; k++) begin
            word |= 32'(table_mask[t][4*w+k]) << (8 * k);
            fa_ref_set_entry(tile_x(t), tile_y(t), 4 * w + k, int'(table_mask[t][4*w+k]));
          end
          apb_write(t, RegTable + w, word);
        end
      end
      wait_apb();
      foreach (tiles[i])
        if (apb_replies[tiles[i]][0].data !== IdValue || apb_replies[tiles[i]][0].err)
          fail(tile_name(tiles[i]), $sformatf("ID reads 0x%08h", apb_replies[tiles[i]][0].data));

      foreach (tiles[i]) begin
        apb_write(tiles[i], RegPortEnable, 32'(port_mask[tiles[i]]));
        fa_ref_set_port_enable(tile_x(tiles[i]), tile_y(tiles[i]), port_mask[tiles[i]]);
      end
      wait_apb();
      foreach (tiles[i]) apb_write(tiles[i], RegCtrl, 1);
      wait_apb();
      delivery_cache.delete();
      if (trace) begin
        foreach (tiles[i])
          for (int k = 0; k < MaxTrees; k++)
            if (table_mask[tiles[i]][k] != 0)
              $display("%s tree %0d mask 0x%02h", tile_name(tiles[i]), k, table_mask[tiles[i]][k]);
        foreach (tiles[i]) begin
          int words[$] = '{RegPosition, RegSize, RegPortEnable, RegCredits, RegFlush, RegTable,
                           RegTable + 1, RegTable + 2, RegTable + 3};
          logic [31:0] data;
          foreach (words[r]) begin
            read_word(tiles[i], words[r], data);
            $display("%s word 0x%03h reads 0x%08h", tile_name(tiles[i]), words[r], data);
          end
        end
        $display("%0d bring-up done", cycle);
      end
    endtask

    // Link settings
    function void random_links(int delay_min, int delay_max, int credits_min, int credits_max);
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++) begin
          link_flit_delay[tiles[i]][p] = pick(delay_min, delay_max);
          link_credit_delay[tiles[i]][p] = pick(delay_min, delay_max);
          link_credits[tiles[i]][p] = pick(credits_min, credits_max);
        end
    endfunction

    // Trees
    function void set_mask(int x, int y, int tree, int mask);
      table_mask[tile_of(x, y)][tree] = 5'(mask);
    endfunction

    function void add_user(int tile, int tree);
      foreach (tree_users[tile][i]) if (tree_users[tile][i] == tree) return;
      tree_users[tile].push_back(tree);
    endfunction

    // A dimension-ordered tree that breaks no branch rule: one x direction from
    // the source, then both y directions from every column it reaches.
    function void legal_tree(int tree, int source);
      int source_x = tile_x(source);
      int source_y = tile_y(source);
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

    // Any mask on every tile; the route stage prunes what breaks the rules
    function void random_tree(int tree, int percent);
      foreach (tiles[i]) begin
        int mask = 0;
        for (int p = 0; p <= Local; p++) if (chance(percent)) mask |= 1 << p;
        table_mask[tiles[i]][tree] = 5'(mask);
        add_user(tiles[i], tree);
      end
    endfunction

    function void mixed_trees(int first, int count, int random_percent);
      for (int k = first; k < first + count; k++) begin
        if (chance(random_percent)) random_tree(k, 30);
        else legal_tree(k, tiles[pick(0, tiles.size() - 1)]);
      end
    endfunction

    // Spike plans
    function void add_spikes(int tile, int step, int tree, int count);
      repeat (count) begin
        core_commands[tile].push_back('{kind: CmdSpike, step: step,
                                        flit: make_spike(0, tree, 0, 0, next_id), default: 0});
        next_id++;
      end
    endfunction

    function void random_spikes(int first, int count, int max_spikes, int empty_percent);
      for (int step = first; step < first + count; step++) begin
        if (chance(empty_percent)) continue;
        foreach (tiles[i]) begin
          int t = tiles[i];
          if (tree_users[t].size() == 0) continue;
          repeat (pick(0, max_spikes))
            add_spikes(t, step, tree_users[t][pick(0, tree_users[t].size() - 1)], 1);
        end
      end
    endfunction

    function void run_steps_all(int first, int count);
      foreach (tiles[i])
        core_commands[tiles[i]].push_back('{kind: CmdRun, step: first, count: count, default: 0});
    endfunction

    // End of a run: quiet links, nothing left to deliver, registers as predicted
    task finish_run(int steps);
      int waited = 0;
      int links = 0;
      int exhausted = 0;
      bit quiet;
      do begin
        @(posedge clk);
        waited++;
        quiet = 1;
        foreach (tiles[i])
          for (int p = 0; p < NumTorus; p++) if (!link_quiet[tiles[i]][p]) quiet = 0;
      end while (!quiet && waited < 2000);
      if (!quiet) fail("fabric", "credits still in flight 2000 cycles after the last release");
      wait_cycles(20);

      if (live_step.num() != 0)
        fail("scoreboard", $sformatf("%0d spikes never delivered", live_step.num()));
      foreach (tiles[i]) begin
        int t = tiles[i];
        if (releases_seen[t] != steps)
          fail(tile_name(t), $sformatf("%0d releases, expected %0d", releases_seen[t], steps));
        for (int s = 0; s < steps; s++)
          if (fa_ref_pending(tile_x(t), tile_y(t), s) != 0)
            fail(tile_name(t), $sformatf("model still expects %0d spikes of step %0d",
                                         fa_ref_pending(tile_x(t), tile_y(t), s), s));
      end

      foreach (tiles[i]) begin
        apb_replies[tiles[i]].delete();
        for (int n = 0; n < NumErrClasses; n++) apb_read(tiles[i], RegErrCount + n);
        apb_read(tiles[i], RegErrStatus);
        apb_read(tiles[i], RegFlush);
        apb_read(tiles[i], RegFlushFlags);
      end
      wait_apb();
      foreach (tiles[i]) begin
        int t = tiles[i];
        logic [31:0] status = 0;
        logic [31:0] flush_expected;
        foreach (apb_replies[t][r])
          if (apb_replies[t][r].err) fail(tile_name(t), "pslverr on a status read");
        for (int n = 0; n < NumErrClasses; n++) begin
          longint expected = fa_ref_errors(tile_x(t), tile_y(t), n);
          if (expected > 65535) expected = 65535;
          if (expected != 0) status[n] = 1;
          if (apb_replies[t][n].data !== 32'(expected))
            fail(tile_name(t), $sformatf("ERR_COUNT%0d reads %0d, model predicts %0d", n,
                                         apb_replies[t][n].data, expected));
        end
        if (apb_replies[t][NumErrClasses].data !== status)
          fail(tile_name(t), $sformatf("ERR_STATUS reads 0x%04h, expected 0x%04h",
                                       apb_replies[t][NumErrClasses].data, status));
        flush_expected = 32'(steps % 2) | 32'(1) << 2 | 32'(tokens_taken[t] % 2) << 3;
        if ((apb_replies[t][NumErrClasses+1].data & 32'h01FF_000F) !== flush_expected)
          fail(tile_name(t), $sformatf("FLUSH reads 0x%08h after the last retire, expected 0x%08h",
                                       apb_replies[t][NumErrClasses+1].data, flush_expected));
        if ((apb_replies[t][NumErrClasses+2].data & 32'h01FF_01FF) !== 0)
          fail(tile_name(t), $sformatf("FLUSH_FLAGS reads 0x%08h after the last retire",
                                       apb_replies[t][NumErrClasses+2].data));
      end
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++) begin
          links += int'(link_enabled[tiles[i]][p]);
          exhausted += int'(link_exhausted[tiles[i]][p]);
        end
      $display("run %0dx%0d: %0d steps, %0d spikes injected, %0d deliveries, cycle %0d", width,
               height, steps, injections, deliveries, cycle);
      $display("run %0dx%0d: %0d of %0d links ran out of credits at least once", width, height,
               exhausted, links);
    endtask

    task wait_releases(int tile, int count, longint limit, string what);
      longint start = cycle;
      while (releases_seen[tile] < count && cycle - start < limit) @(posedge clk);
      if (releases_seen[tile] < count)
        fail(tile_name(tile), $sformatf("%s: release %0d not seen within %0d cycles", what,
                                        count - 1, limit));
    endtask

    // Tests
    task random_run(int run_width, int run_height, int steps, int trees, int random_percent,
                    int max_spikes, int delay_max);
      prepare_run(run_width, run_height);
      random_links(0, delay_max, 8, 8);
      mixed_trees(0, trees, random_percent);
      foreach (tiles[i]) knob_ready[tiles[i]] = chance(30) ? 100 : pick(10, 100);
      random_spikes(0, steps, max_spikes, 10);
      bring_up();
      run_steps_all(0, steps);
      wait_cores();
      finish_run(steps);
    endtask

    task test_torus4x4_random();
      random_run(4, 4, 24, 32, 50, 10, 4);
    endtask

    task test_rings();
      random_run(1, 1, 10, 8, 50, 4, 0);
      random_run(2, 3, 12, 16, 50, 4, 2);
      random_run(7, 8, 6, 48, 30, 3, 2);
      random_run(8, 8, 4, 48, 30, 2, 1);
    endtask

    task test_ring2_same_neighbour();
      for (int run = 0; run < 2; run++) begin
        prepare_run(2, run == 0 ? 1 : 2);
        foreach (tiles[i])
          for (int p = 0; p < NumTorus; p++) begin
            link_flit_delay[tiles[i]][p] = p == East ? 0 : 3;
            link_credit_delay[tiles[i]][p] = p == East ? 4 : 0;
          end
        mixed_trees(0, 12, 40);

        // Both x outputs lead to the same neighbour, one copy arriving on each input
        set_mask(0, 0, 12, (1 << East) | (1 << West) | (1 << Local));
        set_mask(1, 0, 12, 1 << Local);
        add_user(tile_of(0, 0), 12);
        set_mask(1, 0, 13, (1 << East) | (1 << West));
        set_mask(0, 0, 13, (1 << Local) | (1 << East));
        add_user(tile_of(1, 0), 13);

        random_spikes(0, 16, 5, 10);
        add_spikes(tile_of(0, 0), 3, 12, 6);
        add_spikes(tile_of(1, 0), 5, 13, 6);
        bring_up();
        run_steps_all(0, 16);
        wait_cores();
        finish_run(16);
      end
    endtask

    task test_empty_step();
      int steps = 14;
      prepare_run(3, 3);
      random_links(0, 3, 8, 8);
      mixed_trees(0, 16, 30);
      for (int step = 0; step < steps; step++) begin
        if (step inside {0, 4, 5, 9, 13}) continue;
        if (step % 3 == 2) begin
          int t;
          do t = tiles[pick(0, tiles.size() - 1)]; while (tree_users[t].size() == 0);
          add_spikes(t, step, tree_users[t][pick(0, tree_users[t].size() - 1)], 3);
        end else begin
          random_spikes(step, 1, 4, 0);
        end
      end
      bring_up();
      run_steps_all(0, steps);
      wait_cores();
      finish_run(steps);
    endtask

    // S sends step 1 spikes over the x dateline through R to D, whose core does
    // not eject, so R holds its east VC1 token of step 1. R's own release does
    // not depend on that channel, and its step 2 spike to Q leaves north meanwhile.
    task test_next_step_passes_token();
      int r = tile_of(0, 1);
      int s = tile_of(3, 1);
      int d = tile_of(1, 1);
      int q = tile_of(0, 2);
      int tree_a = 40;
      int tree_b = 41;
      int unsigned passing_id;
      int held_tokens;
      longint start;
      prepare_run(4, 3);
      random_links(0, 2, 8, 8);
      mixed_trees(0, 16, 30);

      set_mask(3, 1, tree_a, 1 << East);
      set_mask(0, 1, tree_a, 1 << East);
      set_mask(1, 1, tree_a, 1 << Local);
      add_user(s, tree_a);
      set_mask(0, 1, tree_b, 1 << North);
      set_mask(0, 2, tree_b, 1 << Local);
      add_user(r, tree_b);

      random_spikes(0, 1, 3, 0);
      add_spikes(s, 1, tree_a, 18);
      passing_id = next_id;
      add_spikes(r, 2, tree_b, 1);
      random_spikes(3, 3, 4, 0);
      watch_id = passing_id;
      bring_up();
      run_steps_all(0, 6);

      wait_releases(d, 1, 20000, "warm-up");
      knob_stall[d] = 1;

      start = cycle;
      while (!live_step.exists(passing_id) && cycle - start < 20000) @(posedge clk);
      while (live_step.exists(passing_id) && cycle - start < 20000) @(posedge clk);
      held_tokens = link_tokens[r][East][1];
      if (live_step.exists(passing_id) || link_watch_cycle[r][North] < 0) begin
        fail("next_step_passes_token", $sformatf(
             "step 2 spike from %s to %s not delivered while %s stalls", tile_name(r), tile_name(q),
             tile_name(d)));
      end else begin
        $display("step 2 spike left %s north in cycle %0d, delivered at %s after %0d releases",
                 tile_name(r), link_watch_cycle[r][North], tile_name(q), releases_seen[q]);
        if (held_tokens != 1)
          fail("next_step_passes_token", $sformatf(
               "%0d VC1 tokens left %s east before the passing spike was delivered, expected 1",
               held_tokens, tile_name(r)));
      end
      wait_cycles(300);
      if (link_tokens[r][East][1] != 1)
        fail("next_step_passes_token",
             "east VC1 token of step 1 left while its spikes were blocked");
      if (releases_seen[d] != 1)
        fail(tile_name(d), "released step 1 without ejecting");
      knob_stall[d] = 0;

      wait_cores();
      finish_run(6);
    endtask

    // N's core runs ahead while M does not eject step 0
    task test_third_step_hold();
      int n = tile_of(0, 0);
      int m = tile_of(1, 0);
      int k = tile_of(2, 1);
      int tree_nm = 40;
      int tree_local = 41;
      longint start;
      logic [31:0] data;
      prepare_run(4, 2);
      random_links(0, 2, 8, 8);
      for (int tree = 0; tree < 12; tree++) begin
        int source;
        do source = tiles[pick(0, tiles.size() - 1)]; while (source == n);
        legal_tree(tree, source);
      end
      set_mask(0, 0, tree_nm, 1 << East);
      set_mask(1, 0, tree_nm, 1 << Local);
      add_user(n, tree_nm);
      set_mask(2, 1, tree_local, 1 << Local);

      // Background trees may not deliver at M, so M alone holds step 0
      foreach (tiles[i]) begin
        int t = tiles[i];
        int keep[$];
        foreach (tree_users[t][j]) begin
          walk(tree_users[t][j], t);
          if (walk_counts[m] == 0 || tree_users[t][j] == tree_nm) keep.push_back(tree_users[t][j]);
        end
        tree_users[t] = keep;
      end
      random_spikes(0, 6, 3, 0);
      add_spikes(n, 0, tree_nm, 8);
      add_spikes(n, 1, tree_nm, 2);
      add_spikes(n, 2, tree_nm, 4);
      add_spikes(k, 6, tree_local, 3);
      knob_stall[m] = 1;
      bring_up();
      run_steps_all(0, 6);

      start = cycle;
      while (tokens_taken[n] < 2 && cycle - start < 20000) @(posedge clk);
      if (tokens_taken[n] < 2) fail(tile_name(n), "token of step 1 not accepted while M stalls");
      wait_cycles(1500);
      if (releases_seen[m] != 0) fail(tile_name(m), "released step 0 without ejecting");
      if (tokens_taken[n] != 2 || !hold_pending[n] || releases_seen[n] != 1)
        fail(tile_name(n), $sformatf(
             "after 1500 stalled cycles: %0d tokens, %0d releases, hold %0d (expected 2, 1, 1)",
             tokens_taken[n], releases_seen[n], hold_pending[n]));
      knob_stall[m] = 0;

      wait_releases(m, 1, 20000, "after the stall");
      wait_releases(n, 2, 20000, "after the stall");
      if (release_cycles.exists(pair_key(n, 1)) && release_cycles.exists(pair_key(m, 0))) begin
        $display("%s released step 1 in cycle %0d, %s released step 0 in cycle %0d", tile_name(n),
                 release_cycles[pair_key(n, 1)], tile_name(m), release_cycles[pair_key(m, 0)]);
        if (release_cycles[pair_key(n, 1)] <= release_cycles[pair_key(m, 0)])
          fail(tile_name(n), "released step 1 before its neighbour released step 0");
      end
      wait_cores();

      // Wrong parity from K's core: a spike and a token, both dropped
      read_word(k, RegFlush, data);
      if (data[3] !== 1'b0) fail(tile_name(k), "INJ_PARITY is not 0 after six steps");
      core_commands[k].push_back('{kind: CmdRaw, step: 6,
                                   flit: make_spike(1, tree_local, 0, 0, next_id), default: 0});
      next_id++;
      core_commands[k].push_back('{kind: CmdRaw, step: 6, flit: make_token(1), default: 0});
      wait_cores();
      wait_cycles(20);
      fa_ref_add_errors(tile_x(k), tile_y(k), ErrInjParity, 2);
      if (wrong_parity_beats[k] != 2)
        fail(tile_name(k), $sformatf("%0d wrong-parity beats accepted, expected 2",
                                     wrong_parity_beats[k]));
      read_word(k, RegFlush, data);
      if (data[3] !== 1'b0 || data[1] !== 1'b0)
        fail(tile_name(k), $sformatf("FLUSH reads 0x%08h after wrong-parity beats", data));

      run_steps_all(6, 1);
      wait_cores();
      finish_run(7);
    endtask

    // R's north output is stuck behind Nb's core while U and the rest go on
    task test_stuck_output();
      int r = tile_of(1, 1);
      int north = tile_of(1, 2);
      int u = tile_of(2, 1);
      int tree_stuck = 40;
      longint start;
      prepare_run(4, 4);
      random_links(0, 3, 8, 8);
      mixed_trees(0, 24, 40);
      set_mask(1, 1, tree_stuck, 1 << North);
      set_mask(1, 2, tree_stuck, 1 << Local);

      // Background trees avoid Nb's ejection and R's north link
      foreach (tiles[i]) begin
        int t = tiles[i];
        int keep[$];
        foreach (tree_users[t][j]) begin
          walk(tree_users[t][j], t);
          if (walk_counts[north] == 0 && !walk_links[r][North]) keep.push_back(tree_users[t][j]);
        end
        tree_users[t] = keep;
      end
      random_spikes(0, 8, 4, 0);
      add_spikes(r, 1, tree_stuck, 14);
      bring_up();
      run_steps_all(0, 8);

      wait_releases(north, 1, 20000, "warm-up");
      knob_stall[north] = 1;
      start = cycle;
      wait_releases(u, 2, 30000, "while the north neighbour stalls");
      wait_cycles(2000);
      $display("U released step 1 %0d cycles into the stall", last_release_cycle[u] - start);
      if (releases_seen[north] != 1) fail(tile_name(north), "released step 1 without ejecting");
      if (link_tokens[r][North][0] != 1)
        fail(tile_name(r), $sformatf("%0d north VC0 tokens sent during the stall, expected 1",
                                     link_tokens[r][North][0]));
      knob_stall[north] = 0;

      wait_cores();
      finish_run(8);
    endtask

    task test_release_latency();
      int path;
      int bound;
      int worst = 0;
      prepare_run(4, 4);
      mixed_trees(0, 16, 30);
      random_spikes(0, 1, 4, 0);
      bring_up();
      run_steps_all(0, 1);
      wait_cores();
      path = fa_ref_longest_token_path();
      bound = 3 * path + 8;

      for (int step = 1; step <= 3; step++) begin
        longint token_first = -1;
        longint token_last = -1;
        longint release_last = -1;
        int latency;
        foreach (tiles[i]) knob_gap[tiles[i]] = 0;
        wait_cycles(100);
        @(negedge clk);
        run_steps_all(step, 1);
        wait_cores();
        foreach (tiles[i]) begin
          int t = tiles[i];
          if (token_first < 0 || last_token_cycle[t] < token_first)
            token_first = last_token_cycle[t];
          if (last_token_cycle[t] > token_last) token_last = last_token_cycle[t];
          if (last_release_cycle[t] > release_last) release_last = last_release_cycle[t];
        end
        // The core agents start within a cycle of each other. The figure is
        // taken from the last token, so a spread of one cycle does not matter.
        if (token_last - token_first > 1)
          fail("release_latency", $sformatf("tokens of step %0d taken in cycles %0d to %0d", step,
                                            token_first, token_last));
        latency = int'(release_last - token_last);
        if (latency > worst) worst = latency;
        $display("step %0d: tokens in cycles %0d to %0d, last release in cycle %0d, %0d cycles",
                 step, token_first, token_last, release_last, latency);
      end
      $display("release latency %0d cycles, longest token path %0d links, bound %0d cycles", worst,
               path, bound);
      if (worst > bound)
        fail("release_latency", $sformatf("release latency %0d cycles exceeds the bound of %0d",
                                          worst, bound));
      finish_run(4);
    endtask

    task test_long_links();
      int steps = 9;
      prepare_run(4, 4);
      random_links(10, 30, 1, 8);
      foreach (tiles[i]) begin
        int t = tiles[i];
        set_mask(tile_x(t), tile_y(t), 48 + (t % MaxWidth) + 4 * (t / MaxWidth), 1 << East);
      end
      foreach (tiles[i]) begin
        int t = tiles[i];
        int tree = 48 + tile_x(t) + 4 * tile_y(t);
        int east = neighbour_of[t][East];
        table_mask[east][tree] = table_mask[east][tree] | 5'(1 << Local);
      end
      mixed_trees(0, 24, 40);
      foreach (tiles[i]) add_spikes(tiles[i], 0, 48 + tile_x(tiles[i]) + 4 * tile_y(tiles[i]), 32);
      foreach (tiles[i]) knob_gap[tiles[i]] = 0;
      random_spikes(1, steps - 1, 4, 0);
      bring_up();
      run_steps_all(0, 1);
      wait_cores();

      $display("east link throughput in step 0 (informational):");
      $display("  link        credits  loop  flits  rate   credits/loop");
      foreach (tiles[i]) begin
        int t = tiles[i];
        int loop = link_flit_delay[t][East] + link_credit_delay[t][East] + 5;
        real rate = 0.0;
        if (link_spike_count[t][East] > 1)
          rate = real'(link_spike_count[t][East] - 1) /
              real'(link_spike_last[t][East] - link_spike_first[t][East]);
        $display("  %-10s  %7d  %4d  %5d  %5.3f  %5.3f", tile_name(t), link_credits[t][East], loop,
                 link_spike_count[t][East], rate, real'(link_credits[t][East]) / real'(loop));
      end
      foreach (tiles[i]) knob_gap[tiles[i]] = 3;
      run_steps_all(1, steps - 1);
      wait_cores();
      finish_run(steps);
    endtask

    task test_misprogrammed_trees();
      int turn_total = 0;
      int empty_total = 0;
      int disabled_total = 0;
      prepare_run(4, 4);
      random_links(0, 2, 8, 8);
      mixed_trees(0, 8, 0);

      // U-turn in x at the second hop
      set_mask(0, 0, 8, 1 << East);
      set_mask(1, 0, 8, (1 << West) | (1 << Local));
      add_user(tile_of(0, 0), 8);

      // Y to X turn
      set_mask(1, 1, 9, 1 << North);
      set_mask(1, 2, 9, (1 << East) | (1 << Local));
      add_user(tile_of(1, 1), 9);

      // A full x ring that crosses its dateline a second time
      for (int x = 0; x < 4; x++) begin
        set_mask(x, 2, 10, (1 << East) | (1 << Local));
        add_user(tile_of(x, 2), 10);
      end

      // Empty masks, at the source and one hop on
      foreach (tiles[i]) add_user(tiles[i], 11);
      set_mask(2, 2, 12, 1 << South);
      add_user(tile_of(2, 2), 12);

      // A y ring that crosses its dateline a second time, and a y U-turn
      for (int y = 0; y < 4; y++) begin
        set_mask(3, y, 13, (1 << North) | (1 << Local));
        add_user(tile_of(3, y), 13);
      end
      set_mask(3, 3, 14, 1 << South);
      set_mask(3, 2, 14, (1 << North) | (1 << South) | (1 << Local));
      set_mask(3, 1, 14, 1 << Local);
      add_user(tile_of(3, 3), 14);

      for (int k = 15; k < 24; k++) random_tree(k, 40);
      random_spikes(0, 16, 5, 0);
      foreach (tiles[i]) add_spikes(tiles[i], 2, 11, 1);
      for (int k = 8; k <= 14; k++)
        foreach (tiles[i])
          foreach (tree_users[tiles[i]][j])
            if (tree_users[tiles[i]][j] == k) add_spikes(tiles[i], 5, k, 2);
      bring_up();
      run_steps_all(0, 16);
      wait_cores();
      foreach (tiles[i]) begin
        turn_total += int'(fa_ref_errors(tile_x(tiles[i]), tile_y(tiles[i]), ErrTurn));
        empty_total += int'(fa_ref_errors(tile_x(tiles[i]), tile_y(tiles[i]), ErrNoBranch));
      end
      finish_run(16);

      // A row with its y ports disabled, so y branches are removed as disabled
      prepare_run(4, 1);
      random_links(0, 2, 8, 8);
      mixed_trees(0, 4, 0);
      for (int k = 4; k < 12; k++) random_tree(k, 50);
      set_mask(2, 0, 12, 1 << North);
      add_user(tile_of(2, 0), 12);
      random_spikes(0, 8, 5, 0);
      add_spikes(tile_of(2, 0), 1, 12, 3);
      bring_up();
      run_steps_all(0, 8);
      wait_cores();
      foreach (tiles[i])
        disabled_total +=
            int'(fa_ref_errors(tile_x(tiles[i]), tile_y(tiles[i]), ErrDisabledBranch));
      finish_run(8);

      $display("model predicted %0d TURN, %0d NO_BRANCH (4x4) and %0d DISABLED_BRANCH (4x1)",
               turn_total, empty_total, disabled_total);
      if (turn_total == 0 || empty_total == 0 || disabled_total == 0)
        fail("misprogrammed_trees", "a misprogrammed case produced no predicted error");
    endtask

  endclass

  torus_env env = new;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == watchdog_cycles && !finished) begin
      env.dump_state();
      env.end_test(0, $sformatf("watchdog after %0d cycles", cycle));
    end
  end

  // End soon after the first failure, so the log stays readable
  initial begin
    wait (fail_count != 0);
    repeat (20) @(posedge clk);
    if (!finished) env.dump_state();
    env.end_test(0, first_failure);
  end

  // Tiles, and the links leaving them
  for (genvar gy = 0; gy < MaxHeight; gy++) begin : row
    for (genvar gx = 0; gx < MaxWidth; gx++) begin : col
      fa_tb_torus_tile tile (.clk(clk));
      for (genvar p = 0; p < NumTorus; p++) begin : port
        fa_tb_die_link link (.clk(clk));
      end
    end
  end

`include "tb_torus_reset.svh"
`include "tb_torus_mgmt.svh"

  // Main
  initial begin
    longint limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "torus4x4_random";
    void'($value$plusargs("seed=%d", seed));
    // Every test ends within about 6000 cycles on a working design
    watchdog_cycles = test_name inside {"rings", "long_links", "stuck_output"} ? 40000 : 20000;
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    if ($test$plusargs("nogate")) gate_clocks = 0;
    if ($test$plusargs("trace")) trace = 1;
    foreach (tile_active[t]) begin
      tile_active[t] = 0;
      neighbour_of[t] = '{t, t, t, t};
      port_mask[t] = 0;
      for (int p = 0; p < NumTorus; p++) begin
        link_enabled[t][p] = 0;
        link_dateline[t][p] = 0;
        link_flit_delay[t][p] = 0;
        link_credit_delay[t][p] = 0;
        link_credits[t][p] = 8;
      end
      knob_ready[t] = 100;
      knob_stall[t] = 0;
      knob_gap[t] = 3;
    end

    // The core models seed the shared generator at time 0, so seed it again here
    @(posedge clk);
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    case (test_name)
      "torus4x4_random": env.test_torus4x4_random();
      "rings": env.test_rings();
      "ring2_same_neighbour": env.test_ring2_same_neighbour();
      "empty_step": env.test_empty_step();
      "next_step_passes_token": env.test_next_step_passes_token();
      "third_step_hold": env.test_third_step_hold();
      "stuck_output": env.test_stuck_output();
      "release_latency": env.test_release_latency();
      "long_links": env.test_long_links();
      "misprogrammed_trees": env.test_misprogrammed_trees();
      "reset_in_flight": flight.run("reset_in_flight", 4, 4, 3, 0);
      "reset_in_flight_ring2": flight.run_ring2();
      "reset_in_flight_vc2": flight.run("reset_in_flight_vc2", 4, 4, 3, 0, 1);
      "reset_in_flight_vc2_ring2": flight.run_ring2(1);
      "mgmt_bad_turn": mgmt_tests.test_mgmt_bad_turn();
      "vc2_entry_saturated": mgmt_tests.test_vc2_entry_saturated();
      default: fail("tb_torus", $sformatf("unknown test %s", test_name));
    endcase

    repeat (5) @(posedge clk);
    if (fail_count == 0) env.end_test(1, "");
    else env.end_test(0, first_failure);
  end

endmodule
