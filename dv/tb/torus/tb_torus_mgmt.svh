// Management routing around a misprogrammed tile, and VC2 entry under spike saturation

  // Error class of a management flit dropped for a U-turn or a Y-to-X turn
  localparam int MgmtTurnClass = ErrTurn;

  bit mgmt_hops_on = 0;
  bit mgmt_marks_on = 0;
  bit mgmt_measuring = 0;

  class torus_mgmt_env;

    localparam int WordBase = RegTable + 'h20;

    // Outcome of a management flit on its way
    localparam int FateArrived = 0;
    localparam int FateTurn = 1;
    localparam int FateUndeliverable = 2;
    localparam int FateLoop = 3;

    // What every router believes of its place (POSITION and SIZE)
    int view_x[MaxTiles];
    int view_y[MaxTiles];
    int view_width[MaxTiles];
    int view_height[MaxTiles];

    // Table words of every tile, by the writing tile
    logic [31:0] word_value[MaxTiles][MaxTiles];
    int dest_load[MaxTiles];
    int held_count[MaxTiles];
    bit stop = 0;
    int running = 0;

    // Predicted VC2 departures (tile, port and flit without its tag) and
    // what the links carried
    int hops_due[string];
    int hops_seen = 0;
    int hops_unplanned = 0;

    // Mark of every output in a ring of 2 or 3 with one credit, as the rules
    // of the critical bubble move it
    bit mark[MaxTiles][4];
    bit mark_known[MaxTiles][4];
    bit asking[MaxTiles][4];
    bit mark_moved[MaxTiles][4];
    bit owed[MaxTiles][4];
    longint owed_since[MaxTiles][4];
    bit ask_unsure[MaxTiles][4];
    int handoffs = 0;
    int handoffs_measured = 0;
    int serves = 0;
    int entries = 0;
    longint credit_out_cycles[MaxTiles][4][2];
    longint measured_cycles = 0;

    function string where(int tile);
      return env.tile_name(tile);
    endfunction

    // Next hop by the routing rule as the router at tile believes it sits,
    // -1 for a destination outside its torus
    function int view_hop(int tile, int dest_x, int dest_y);
      int width_seen = view_width[tile];
      int height_seen = view_height[tile];
      int dx;
      int dy;
      if (dest_x > width_seen - 1 || dest_y > height_seen - 1) return -1;
      dx = (dest_x - view_x[tile] + width_seen) % width_seen;
      dy = (dest_y - view_y[tile] + height_seen) % height_seen;
      if (dx != 0) return 2 * dx <= width_seen ? East : West;
      if (dy != 0) return 2 * dy <= height_seen ? North : South;
      return Local;
    endfunction

    function bit view_true(int tile);
      return view_x[tile] == env.tile_x(tile) && view_y[tile] == env.tile_y(tile) &&
          view_width[tile] == width && view_height[tile] == height;
    endfunction

    function void views_true();
      foreach (tiles[i]) begin
        int t = tiles[i];
        view_x[t] = env.tile_x(t);
        view_y[t] = env.tile_y(t);
        view_width[t] = width;
        view_height[t] = height;
      end
    endfunction

    // Follows a flit from the local input of origin through the checks of
    // the route stage, in their order
    function int follow(int origin, int dest_x, int dest_y, output int at,
                       ref int path_tiles[$], ref int path_ports[$]);
      int tile = origin;
      int in_port = Local;
      path_tiles.delete();
      path_ports.delete();
      for (int hops = 0; hops <= 2 * (width + height); hops++) begin
        int port = view_hop(tile, dest_x, dest_y);
        at = tile;
        if (view_true(tile) && port >= 0) begin
          int model = fa_ref_mgmt_next(env.tile_x(tile), env.tile_y(tile), dest_x, dest_y);
          if (model != port)
            fail(where(tile), $sformatf("next hop to (%0d,%0d) is %0d by the rule, %0d by the model",
                                        dest_x, dest_y, port, model));
        end
        if (port < 0) return FateUndeliverable;
        if (port == Local) return FateArrived;
        if (in_port != Local && (port == in_port || (!is_x_port(in_port) && is_x_port(port))))
          return FateTurn;
        if (!port_mask[tile][port]) return FateUndeliverable;
        path_tiles.push_back(tile);
        path_ports.push_back(port);
        tile = neighbour_of[tile][port];
        in_port = opposite(port);
      end
      return FateLoop;
    endfunction

    // Flit keys for the hop check: reads without their tag, responses with tag 0
    function flit_t hop_key(flit_t flit);
      if (ftype(flit) == TypeRead) flit[1:0] = '0;
      if (ftype(flit) >= TypeResponse) flit[62:61] = '0;
      return flit;
    endfunction

    function string hop_name(int tile, int port, flit_t flit);
      return $sformatf("%0d.%0d.%016h", tile, port, hop_key(flit));
    endfunction

    function void plan_hops(flit_t flit, ref int path_tiles[$], ref int path_ports[$]);
      foreach (path_tiles[i]) begin
        string key = hop_name(path_tiles[i], path_ports[i], flit);
        if (!hops_due.exists(key)) hops_due[key] = 0;
        hops_due[key]++;
      end
    endfunction

    function void watch_hops();
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int p = 0; p < NumTorus; p++) begin
          string key;
          if (!out_valid[t][p] || out_vc[t][p] != 2) continue;
          key = hop_name(t, p, out_flit[t][p]);
          hops_seen++;
          if (!hops_due.exists(key)) begin
            hops_unplanned++;
            fail(env.link_name(t, p), $sformatf("management flit 0x%016h left where no route takes it",
                                                out_flit[t][p]));
          end else if (--hops_due[key] == 0) begin
            hops_due.delete(key);
          end
        end
      end
    endfunction

    function void mark_start();
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++) begin
          int t = tiles[i];
          mark[t][p] = port_mask[t][p] && link_dateline[t][p];
          mark_known[t][p] = 1;
          asking[t][p] = 0;
          mark_moved[t][p] = 0;
          owed[t][p] = 0;
          ask_unsure[t][p] = 0;
          credit_out_cycles[t][p] = '{0, 0};
        end
      handoffs = 0;
      handoffs_measured = 0;
      serves = 0;
      entries = 0;
      measured_cycles = 0;
    endfunction

    // Mark rules for an output whose only VC2 credit is the mark and whose
    // VC2 flits all enter the ring. The acknowledgement is an input and the
    // request, the serve and the departure are registered outputs, so their
    // order inside a cycle is not seen exactly. A serve up to two cycles after
    // an acknowledgement, and a request sent in the cycle of a serve, are
    // therefore taken either way.
    function void mark_cycle(int t, int p, bit depart, bit serve, bit ask, bit ack, bit bubble);
      if (trace && (depart || serve || ask || ack || bubble))
        $display("%0d %s mark %0d%s%s%s%s%s", cycle, env.link_name(t, p), mark[t][p], depart ? " departure" : "",
                 serve ? " serve" : "", ask ? " request" : "", ack ? " acknowledgement" : "",
                 bubble ? " bubble" : "");
      if (ack) begin
        if (!asking[t][p]) fail(env.link_name(t, p), "mark acknowledgement with no request out");
        if (ask_unsure[t][p]) begin
          mark_known[t][p] = 0;
          owed[t][p] = 0;
        end else if (!mark_moved[t][p]) begin
          if (mark_known[t][p] && mark[t][p]) begin
            owed[t][p] = 1;
            owed_since[t][p] = cycle;
          end
          mark[t][p] = 0;
        end
        asking[t][p] = 0;
        mark_moved[t][p] = 0;
        ask_unsure[t][p] = 0;
      end
      if (bubble) begin
        mark[t][p] = 1;
        mark_known[t][p] = 1;
        if (asking[t][p]) mark_moved[t][p] = 1;
      end
      if (depart) begin
        entries++;
        if (mark_known[t][p] && mark[t][p])
          fail(env.link_name(t, p), "an entering VC2 flit left on the ring's critical bubble");
        if (serve) fail(env.link_name(t, p), "a mark request served in the cycle the only VC2 credit left");
        if (owed[t][p]) begin
          handoffs++;
          if (mgmt_measuring) handoffs_measured++;
        end
        mark[t][p] = 0;
        mark_known[t][p] = 1;
        owed[t][p] = 0;
      end
      if (serve) begin
        serves++;
        if (owed[t][p] && cycle - owed_since[t][p] > 2)
          fail(env.link_name(t, p), $sformatf("the credit freed by the mark handoff in cycle %0d served a request before the waiting flit left (after %0d handoffs)",
                               owed_since[t][p], handoffs));
        owed[t][p] = 0;
        mark[t][p] = 1;
        mark_known[t][p] = 1;
        if (asking[t][p]) mark_moved[t][p] = 1;
      end
      if (ask) begin
        if (asking[t][p]) fail(env.link_name(t, p), "second mark request while one is out");
        asking[t][p] = 1;
        mark_moved[t][p] = 0;
        ask_unsure[t][p] = serve;
      end
    endfunction

    function void watch_marks();
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int p = 0; p < NumTorus; p++) begin
          int up = opposite(p);
          if (!port_mask[t][p]) continue;
          mark_cycle(t, p, out_valid[t][p] && out_vc[t][p] == 2, out_mark_ack[t][p],
                     in_mark_req[t][up], link_mark_ack[neighbour_of[t][up]][p],
                     out_credit[t][p][2] && out_bubble[t][p]);
          if (mgmt_measuring)
            for (int v = 0; v < 2; v++)
              if (link_outstanding[t][p][v] >= link_credits[t][p]) credit_out_cycles[t][p][v]++;
        end
      end
      if (mgmt_measuring) measured_cycles++;
    endfunction

    // Remote access from one tile, one command at a time
    task remote_command(int t, int dest, bit read, int word, logic [31:0] data);
      env.apb_write(t, RegRemoteDest, 32'(env.tile_x(dest)) | 32'(env.tile_y(dest)) << 8);
      env.apb_write(t, RegRemoteAddr, 32'(word));
      if (!read) env.apb_write(t, RegRemoteWdata, data);
      env.apb_write(t, RegRemoteCmd, read ? 32'h2 : 32'h1);
      while (apb_commands[t].size() != 0) @(posedge clk);
    endtask

    task remote_wait(int t, int limit, output logic [31:0] status);
      longint start = cycle;
      do begin
        repeat (3) @(posedge clk);
        env.read_word(t, RegRemoteStatus, status);
      end while (status[0] && cycle - start < limit);
      if (status[0])
        fail(where(t), $sformatf("remote access still busy after %0d cycles", limit));
    endtask

    task reserve(int dest);
      while (dest_load[dest] + 2 > 4) @(posedge clk);
      dest_load[dest] += 2;
    endtask

    // A write of the tile's own word at dest, then a read of it. Bit 7 of every
    // byte is set, so a remote write takes all four entries.
    task write_read(int t, int dest, int limit, logic [31:0] written, output logic [31:0] data,
                    output logic [31:0] read_status);
      logic [31:0] status;
      remote_command(t, dest, 0, WordBase + t, written | 32'h8080_8080);
      remote_wait(t, limit, status);
      if (status[3:0] !== 4'b0010)
        fail(where(t), $sformatf("remote write to %s ends with status 0x%02h", where(dest),
                                 status[7:0]));
      remote_command(t, dest, 1, WordBase + t, '0);
      remote_wait(t, limit, read_status);
      data = '0;
      if (read_status[3:0] === 4'b0010) env.read_word(t, RegRemoteRdata, data);
    endtask

    // Known values in the words of every tile, and the read timeout
    task words_init(int timeout);
      foreach (tiles[i]) begin
        int d = tiles[i];
        foreach (tiles[j]) begin
          logic [31:0] value = $urandom & 32'h1F1F_1F1F;
          word_value[d][tiles[j]] = value;
          env.apb_write(d, WordBase + tiles[j], value);
        end
        env.apb_write(d, RegRemoteTimeout, 32'(timeout));
        dest_load[d] = 0;
      end
      env.wait_apb();
    endtask

    task words_check(string what);
      foreach (tiles[i]) begin
        int d = tiles[i];
        apb_replies[d].delete();
        foreach (tiles[j]) env.apb_read(d, WordBase + tiles[j]);
      end
      env.wait_apb();
      foreach (tiles[i]) begin
        int d = tiles[i];
        foreach (tiles[j])
          if (apb_replies[d][j].err || apb_replies[d][j].data !== word_value[d][tiles[j]])
            fail(where(d), $sformatf("%s: word of %s reads 0x%08h, expected 0x%08h", what,
                                     where(tiles[j]), apb_replies[d][j].data,
                                     word_value[d][tiles[j]]));
      end
    endtask

    // Every link has its credits back and every input slot is free
    task drained(string what);
      int waited = 0;
      bit quiet;
      do begin
        @(posedge clk);
        quiet = 1;
        foreach (tiles[i])
          for (int p = 0; p < NumTorus; p++) if (!link_quiet[tiles[i]][p]) quiet = 0;
      end while (!quiet && ++waited < 2000);
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++)
          if (!link_quiet[tiles[i]][p])
            fail(env.link_name(tiles[i], p), $sformatf("%s: VC credits %0d/%0d/%0d still out", what,
                                                       link_outstanding[tiles[i]][p][0],
                                                       link_outstanding[tiles[i]][p][1],
                                                       link_outstanding[tiles[i]][p][2]));
      foreach (tiles[i]) begin
        logic [31:0] data;
        env.read_word(tiles[i], RegFlush, data);
        if (data[2] !== 1'b1) fail(where(tiles[i]), $sformatf("%s: FLUSH.EMPTY is clear", what));
      end
    endtask

    task counters_check(string what);
      foreach (tiles[i]) begin
        apb_replies[tiles[i]].delete();
        for (int n = 0; n < NumErrClasses; n++) env.apb_read(tiles[i], RegErrCount + n);
      end
      env.wait_apb();
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int n = 0; n < NumErrClasses; n++) begin
          longint expected = fa_ref_errors(env.tile_x(t), env.tile_y(t), n);
          if (apb_replies[t][n].err || apb_replies[t][n].data !== 32'(expected))
            fail(where(t), $sformatf("%s: ERR_COUNT%0d reads %0d, expected %0d", what, n,
                                     apb_replies[t][n].data, expected));
          else if (expected != 0)
            $display("%s: %s ERR_COUNT%0d = %0d as predicted", what, where(t), n, expected);
        end
      end
    endtask

    // Bad turns: one write and one read per pair
    typedef struct {
      int source;
      int dest;
      int request_fate;
      int request_at;
      int response_fate;
      int response_at;
      logic [31:0] data;
      int batch;
    } pair_t;

    pair_t pairs[$];
    int timeouts_seen = 0;
    int completions_seen = 0;

    task bad_turn_source(int t, int timeout, int batch);
      running++;
      foreach (pairs[k]) begin
        logic [31:0] data;
        logic [31:0] status;
        logic [31:0] written = pairs[k].data;
        int d = pairs[k].dest;
        bit answered = pairs[k].request_fate == FateArrived && pairs[k].response_fate == FateArrived;
        if (pairs[k].source != t || pairs[k].batch != batch) continue;
        reserve(d);
        write_read(t, d, timeout + 2000, written, data, status);
        if (pairs[k].request_fate == FateArrived) word_value[d][t] = written;
        if (answered) begin
          completions_seen++;
          if (status[3:0] !== 4'b0010 || data !== written)
            fail(where(t), $sformatf("read of %s: status 0x%02h, data 0x%08h, expected status 0x02 and 0x%08h",
                                     where(d), status[7:0], data, written));
        end else begin
          // No fence can pass the bad tile, so the tag stays held until a quiesce
          timeouts_seen++;
          held_count[t]++;
          if (status[3:0] !== 4'b1010 || $countones(status[7:4]) != held_count[t])
            fail(where(t), $sformatf("read of %s, whose %s is dropped at %s: status 0x%02h, expected a timeout with %0d tags held",
                                     where(d), pairs[k].request_fate != FateArrived ? "request" : "response",
                                     where(pairs[k].request_fate != FateArrived ? pairs[k].request_at :
                                           pairs[k].response_at), status[7:0], held_count[t]));
        end
        dest_load[d] -= 2;
      end
      running--;
    endtask

    // Read of the tile itself at its own POSITION, then a free of every held tag
    task quiesce_tile(int t);
      logic [31:0] status;
      logic [31:0] data;
      env.apb_write(t, RegRemoteDest, 32'(view_x[t]) | 32'(view_y[t]) << 8);
      env.apb_write(t, RegRemoteAddr, RegId);
      env.apb_write(t, RegRemoteCmd, 32'h2);
      while (apb_commands[t].size() != 0) @(posedge clk);
      remote_wait(t, 2000, status);
      env.read_word(t, RegRemoteRdata, data);
      if (status[3:0] !== 4'b0010 || data !== IdValue)
        fail(where(t), $sformatf("read of itself in the quiesce: status 0x%02h, data 0x%08h",
                                 status[7:0], data));
      if ($countones(status[7:4]) != held_count[t])
        fail(where(t), $sformatf("%0d tags held in the quiesce, expected %0d",
                                 $countones(status[7:4]), held_count[t]));
      env.apb_write(t, RegRemoteCmd, status & 32'hF0);
      env.wait_apb();
      env.read_word(t, RegRemoteStatus, status);
      if (status[7:4] !== 4'h0)
        fail(where(t), $sformatf("tags 0x%0h held after the free", status[7:4]));
      held_count[t] = 0;
    endtask

    // Every port disabled, a read of itself at every tile and the held tags
    // freed. The bad tile's position is corrected in the quiesce if asked.
    task quiesce(int bad, bit fix);
      int held = 0;
      foreach (tiles[i]) env.apb_write(tiles[i], RegPortEnable, 0);
      env.wait_apb();
      if (fix) begin
        env.apb_write(bad, RegPosition, 32'(env.tile_x(bad)) | 32'(env.tile_y(bad)) << 8);
        env.wait_apb();
        views_true();
      end
      repeat (20) @(posedge clk);
      foreach (tiles[i]) held += held_count[tiles[i]];
      foreach (tiles[i]) quiesce_tile(tiles[i]);
      $display("mgmt_bad_turn: %0d held tags freed in a quiesce", held);
      foreach (tiles[i]) env.apb_write(tiles[i], RegPortEnable, 32'(port_mask[tiles[i]]));
      env.wait_apb();
    endtask

    task run_sources(int timeout, int batch);
      foreach (tiles[i]) begin
        automatic int t = tiles[i];
        fork
          bad_turn_source(t, timeout, batch);
        join_none
      end
      @(posedge clk);
      while (running != 0) @(posedge clk);
    endtask

    function void add_pair(int s, int d, bit predict);
      pair_t pair;
      int request_tiles[$];
      int request_ports[$];
      int response_tiles[$];
      int response_ports[$];
      pair.source = s;
      pair.dest = d;
      pair.data = $urandom & 32'h1F1F_1F1F;
      pair.batch = 0;
      pair.request_fate = follow(s, env.tile_x(d), env.tile_y(d), pair.request_at, request_tiles,
                                request_ports);
      pair.response_fate = FateArrived;
      pair.response_at = s;
      if (pair.request_fate == FateLoop) return;
      if (pair.request_fate == FateArrived) begin
        if (pair.request_at != d) return;
        pair.response_fate = follow(d, env.tile_x(s), env.tile_y(s), pair.response_at,
                                   response_tiles, response_ports);
        if (pair.response_fate == FateLoop) return;
        if (pair.response_fate == FateArrived && pair.response_at != s) return;
      end
      if (predict) begin
        plan_hops(make_mgmt(TypeWrite, env.tile_x(d), env.tile_y(d), WordBase + s, 0,
                            pair.data | 32'h8080_8080), request_tiles, request_ports);
        plan_hops(make_read(env.tile_x(d), env.tile_y(d), WordBase + s, env.tile_x(s),
                            env.tile_y(s), 0), request_tiles, request_ports);
        plan_hops(make_mgmt(TypeResponse, env.tile_x(s), env.tile_y(s), WordBase + s, 0,
                            pair.data), response_tiles, response_ports);
      end
      pairs.push_back(pair);
      if (!predict) return;
      if (pair.request_fate != FateArrived)
        fa_ref_add_errors(env.tile_x(pair.request_at), env.tile_y(pair.request_at),
                          pair.request_fate == FateTurn ? MgmtTurnClass : ErrUndeliverable, 2);
      else if (pair.response_fate != FateArrived)
        fa_ref_add_errors(env.tile_x(pair.response_at), env.tile_y(pair.response_at),
                          pair.response_fate == FateTurn ? MgmtTurnClass : ErrUndeliverable, 1);
    endfunction

    task test_mgmt_bad_turn();
      int bad;
      int kinds[4][2];
      int through_bad = 0;
      int batches = 1;
      int timeout = 300;
      env.prepare_run(3, 4);
      env.random_links(0, 2, 2, 8);
      watchdog_cycles = cycle + 60000;
      env.bring_up();
      bad = env.tile_of(1, 1);
      views_true();

      // The bad tile believes it sits at (0,1). Flits that reach it on a y input
      // for its own column turn into x there, flits from the west for column 1
      // go back west, and flits it sends east for column 1 come back from (2,1).
      view_x[bad] = 0;
      env.apb_write(bad, RegPortEnable, 0);
      env.wait_apb();
      env.apb_write(bad, RegPosition, 32'(view_x[bad]) | 32'(view_y[bad]) << 8);
      env.apb_write(bad, RegPortEnable, 32'(port_mask[bad]));
      env.wait_apb();
      words_init(timeout);
      foreach (tiles[i]) held_count[tiles[i]] = 0;

      pairs.delete();
      hops_due.delete();
      foreach (tiles[i])
        foreach (tiles[j])
          if (tiles[i] != bad && tiles[i] != tiles[j]) add_pair(tiles[i], tiles[j], 1);
      foreach (kinds[k]) kinds[k] = '{0, 0};
      foreach (pairs[k]) begin
        if (pairs[k].request_fate != FateArrived) kinds[pairs[k].request_fate][0]++;
        else kinds[pairs[k].response_fate][1]++;
        if (pairs[k].request_at == bad || pairs[k].response_at == bad) through_bad++;
      end
      $display("mgmt_bad_turn: %0d pairs, %0d requests and %0d responses dropped at a turn, %0d and %0d undeliverable, %0d of them at %s",
               pairs.size(), kinds[FateTurn][0], kinds[FateTurn][1], kinds[FateUndeliverable][0],
               kinds[FateUndeliverable][1], through_bad, where(bad));
      if (kinds[FateTurn][0] == 0 || kinds[FateTurn][1] == 0)
        fail("mgmt_bad_turn", "the bad position drops no request or no response");

      // Batches of at most three dropped reads per source, so that no read
      // finds all four tags held, with a quiesce between them
      foreach (tiles[i]) begin
        int dropped = 0;
        foreach (pairs[k]) begin
          if (pairs[k].source != tiles[i]) continue;
          pairs[k].batch = dropped / 3;
          if (pairs[k].batch + 1 > batches) batches = pairs[k].batch + 1;
          if (pairs[k].request_fate != FateArrived || pairs[k].response_fate != FateArrived)
            dropped++;
        end
      end
      $display("mgmt_bad_turn: %0d batches", batches);

      mgmt_hops_on = 1;
      for (int batch = 0; batch < batches; batch++) begin
        if (batch > 0) quiesce(bad, 0);
        run_sources(timeout, batch);
      end
      repeat (50) @(posedge clk);
      mgmt_hops_on = 0;
      $display("mgmt_bad_turn: %0d reads answered, %0d timed out, %0d management hops seen on the links",
               completions_seen, timeouts_seen, hops_seen);
      if (hops_due.num() != 0)
        foreach (hops_due[key])
          fail("mgmt_bad_turn", $sformatf("planned hop %s (tile.port.flit) not seen", key));
      drained("after the bad position");
      counters_check("after the bad position");
      words_check("after the bad position");

      // Position fixed in a quiesce, which also frees the tags of the last batch
      quiesce(bad, 1);

      // Every pair, in rounds that give every destination one source
      pairs.delete();
      for (int round = 1; round < tiles.size(); round++) begin
        foreach (tiles[i]) add_pair(tiles[i], tiles[(i + round) % tiles.size()], 0);
      end
      foreach (pairs[k])
        if (pairs[k].request_fate != FateArrived || pairs[k].response_fate != FateArrived)
          fail("mgmt_bad_turn", "a pair does not route with every position right");
      timeouts_seen = 0;
      completions_seen = 0;
      run_sources(timeout, 0);
      $display("mgmt_bad_turn: after the fix %0d reads answered, %0d timed out", completions_seen,
               timeouts_seen);
      if (completions_seen != tiles.size() * (tiles.size() - 1))
        fail("mgmt_bad_turn", "not every pair was read after the fix");
      words_check("after the fix");
      drained("at the end");
      env.finish_run(0);
    endtask

    // VC2 entry: remote writes and reads between random tiles, all answered
    int accesses_done = 0;

    task entry_source(int t, int timeout);
      running++;
      while (!stop) begin
        logic [31:0] data;
        logic [31:0] status;
        logic [31:0] written = $urandom & 32'h1F1F_1F1F;
        int d;
        do d = tiles[pick(0, tiles.size() - 1)]; while (d == t);
        reserve(d);
        write_read(t, d, timeout + 2000, written, data, status);
        word_value[d][t] = written;
        if (status[3:0] !== 4'b0010 || data !== written)
          fail(where(t), $sformatf("read of %s after a write: status 0x%02h, data 0x%08h, expected status 0x02 and 0x%08h",
                                   where(d), status[7:0], data, written));
        accesses_done += 2;
        dest_load[d] -= 2;
      end
      running--;
    endtask

    // Every core still has spikes to inject
    function bit loaded();
      foreach (tiles[i]) if (tokens_taken[tiles[i]] != 0) return 0;
      return 1;
    endfunction

    // One tree per ring and direction, sent on at every tile, with its source
    // at the tile after the dateline. VC0 leaving that tile can only carry its
    // own core's spikes, because the flits it receives from behind crossed the
    // dateline on VC1. From there the spikes take every spike VC of the ring
    // in that direction, on VC0 up to the dateline and on VC1 for one more lap,
    // and the rest of the ring is kept busy by backpressure. Sources at other
    // tiles would share those first VC0 channels' local input with more trees.
    function void ring_trees(int first);
      int tree = first;
      for (int y = 0; y < height; y++)
        for (int direction = East; direction <= West; direction++) begin
          for (int x = 0; x < width; x++)
            env.set_mask(x, y, tree, (1 << direction) | (1 << Local));
          env.add_user(env.tile_of(direction == East ? 0 : width - 1, y), tree);
          tree++;
        end
      for (int x = 0; x < width; x++)
        for (int direction = North; direction <= South; direction++) begin
          for (int y = 0; y < height; y++)
            env.set_mask(x, y, tree, (1 << direction) | (1 << Local));
          env.add_user(env.tile_of(x, direction == North ? 0 : height - 1), tree);
          tree++;
        end
    endfunction

    // The spikes go in one step. A step boundary holds every core until its
    // router has released, which drains the spike VCs while remote accesses
    // still run.
    task entry_run(int run_width, int run_height, int per_tree);
      int timeout = 30000;
      real lowest = 100.0;
      string lowest_name = "";
      env.prepare_run(run_width, run_height);
      // Every link is two cycles long each way. At the end of a tree the
      // spike only ejects, so the last VC of a ring has its credit out in
      // 2L + 3 cycles of a loop that the slowest hop of the ring sets. With
      // one delay everywhere that is 7 of about 10 cycles, while with links
      // of 0 to 2 cycles it falls to 3 of 10.
      env.random_links(2, 2, 1, 1);
      ring_trees(32);
      foreach (tiles[i]) begin
        knob_gap[tiles[i]] = 0;
        knob_ready[tiles[i]] = 100;
        foreach (tree_users[tiles[i]][j]) env.add_spikes(tiles[i], 0, tree_users[tiles[i]][j], per_tree);
      end
      env.bring_up();
      views_true();
      words_init(timeout);
      mark_start();
      mgmt_marks_on = 1;

      // Spikes load every VC before the first remote access starts
      env.run_steps_all(0, 1);
      repeat (100) @(posedge clk);
      mgmt_measuring = 1;
      stop = 0;
      accesses_done = 0;
      foreach (tiles[i]) begin
        automatic int t = tiles[i];
        fork
          entry_source(t, timeout);
        join_none
      end
      @(posedge clk);
      while (loaded() && fail_count == 0) @(posedge clk);
      mgmt_measuring = 0;
      stop = 1;
      while (running != 0) @(posedge clk);
      env.wait_cores();

      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++)
          for (int v = 0; v < 2; v++) begin
            int t = tiles[i];
            real share;
            if (!port_mask[t][p] || (v == 0 && link_dateline[t][p])) continue;
            share = 100.0 * real'(credit_out_cycles[t][p][v]) / real'(measured_cycles);
            if (trace)
              $display("vc2_entry_saturated %s VC%0d: credit out in %0.1f%% of the loaded cycles",
                       env.link_name(t, p), v, share);
            if (share < lowest) begin
              lowest = share;
              lowest_name = $sformatf("%s VC%0d", env.link_name(t, p), v);
            end
          end
      $display("vc2_entry_saturated %0dx%0d: %0d cycles loaded, %0d remote accesses, %0d VC2 entries, %0d handoffs (%0d while loaded), %0d requests served",
               width, height, measured_cycles, accesses_done, entries, handoffs, handoffs_measured,
               serves);
      $display("vc2_entry_saturated %0dx%0d: every spike VC had its credit out in at least %0.1f%% of the loaded cycles (lowest %s)",
               width, height, lowest, lowest_name);
      if (lowest < 50.0)
        fail("vc2_entry_saturated", $sformatf("%s had its credit out in only %0.1f%% of the loaded cycles",
                                              lowest_name, lowest));
      if (handoffs_measured < 200)
        fail("vc2_entry_saturated", $sformatf("only %0d mark handoffs under load, expected at least 200",
                                              handoffs_measured));
      env.finish_run(1);
      mgmt_marks_on = 0;
      words_check("at the end");
    endtask

    task test_vc2_entry_saturated();
      watchdog_cycles = cycle + 100000;
      entry_run(2, 3, 300);
      entry_run(3, 2, 300);
    endtask

  endclass

  torus_mgmt_env mgmt_tests = new;

  always @(posedge clk) begin
    if (mgmt_hops_on) mgmt_tests.watch_hops();
    if (mgmt_marks_on) mgmt_tests.watch_marks();
  end
