// Remote accesses around the reset router, and the management flits they make

    localparam int WordBase = RegTable + 'h20;
    localparam int RemoteTimeout = 4000;
    localparam int TargetQueue = 4;

    // One remote command, from the start command to its end at the requester
    typedef struct {
      int source;
      int dest;
      bit read;
      int word;
      logic [31:0] data;
      int tag;
      longint started;
      int session;
      bit answered;
      bit lost;
      bit timed_out;
      bit abandoned;
      bit executed;
    } access_t;

    // A management flit in a router (routed, with its next hop) or on a wire
    typedef struct {
      flit_t flit;
      int access;
      bit response;
      bit tag_known;
      int origin;
      int target;
      int in_port;
      int next_hop;
      longint order;
      longint due;
    } mflit_t;

    bit vc2_on = 0;
    access_t accesses[$];
    mflit_t held2[MaxTiles][$];
    mflit_t wires2[MaxTiles][4][$];
    logic [31:0] word_value[MaxTiles][MaxTiles];
    int held_tags[MaxTiles];
    int dest_load[MaxTiles];
    int pair_weight[MaxTiles][MaxTiles];
    bit need_kind[4];
    bit waived_kind[4];
    int vc2_max[MaxTiles][4];
    longint vc2_order = 0;
    int session = 0;
    bit driver_stop = 1;
    int drivers_running = 0;
    int victim_resets = 0;
    int seen_vc2 = 0;
    int seen_kind[5];
    int seen_mask[32];

    // Tallies for the log
    int vc2_lost_in_victim = 0;
    int vc2_lost_in_reset = 0;
    int vc2_dead = 0;
    int vc2_removed = 0;
    int vc2_discarded = 0;
    int vc2_undeliverable = 0;
    int vc2_stray = 0;

    // Next hop of a management flit by the routing rule, Local at its target,
    // -1 through a disabled port
    function int vc2_hop(int tile, int target);
      int dx = (env.tile_x(target) - env.tile_x(tile) + width) % width;
      int dy = (env.tile_y(target) - env.tile_y(tile) + height) % height;
      int port;
      if (dx != 0) port = 2 * dx <= width ? East : West;
      else if (dy != 0) port = 2 * dy <= height ? North : South;
      else return Local;
      return port_mask[tile][port] ? port : -1;
    endfunction

    // Tiles a flit passes between its origin and its target
    function void vc2_path(int origin, int target, ref int passed[$]);
      int tile = origin;
      passed.delete();
      for (int hops = 0; hops < width + height; hops++) begin
        int port = vc2_hop(tile, target);
        if (port == Local || port < 0) return;
        tile = neighbour_of[tile][port];
        if (tile != target) passed.push_back(tile);
      end
    endfunction

    function string flit_name(mflit_t item);
      string kind;
      if (item.response) kind = "response";
      else if (accesses[item.access].read) kind = "read";
      else kind = "write";
      return $sformatf("%s %0d from %s to %s", kind, item.access, where(item.origin),
                       where(item.target));
    endfunction

    function void vc2_lose(mflit_t item);
      accesses[item.access].lost = 1;
    endfunction

    // Route stage of the router where a management flit was taken into a slot
    function void vc2_route(int tile, int in_port, mflit_t item);
      int hop = vc2_hop(tile, item.target);
      int model = fa_ref_mgmt_next(env.tile_x(tile), env.tile_y(tile), env.tile_x(item.target),
                                   env.tile_y(item.target));
      if (model != hop)
        fail(where(tile), $sformatf("%s: next hop %0d, model %0d", flit_name(item), hop, model));
      if (hop < 0) begin
        vc2_undeliverable++;
        vc2_lose(item);
        return;
      end
      item.in_port = in_port;
      item.next_hop = hop;
      item.order = vc2_order++;
      held2[tile].push_back(item);
      vc2_drain_local(tile, in_port);
    endfunction

    // Index of the oldest flit held from an input, -1 when none
    function int vc2_oldest(int tile, int in_port);
      int oldest = -1;
      foreach (held2[tile][j])
        if (held2[tile][j].in_port == in_port &&
            (oldest < 0 || held2[tile][j].order < held2[tile][oldest].order))
          oldest = j;
      return oldest;
    endfunction

    // VC2 leaves an input in arrival order, so a flit for this tile reaches the
    // management unit once every older flit of its input has left
    function void vc2_drain_local(int tile, int in_port);
      int oldest = vc2_oldest(tile, in_port);
      while (oldest >= 0 && held2[tile][oldest].next_hop == Local) begin
        mflit_t item = held2[tile][oldest];
        held2[tile].delete(oldest);
        vc2_consume(tile, item);
        oldest = vc2_oldest(tile, in_port);
      end
    endfunction

    // A flit at its target: a request runs on the register block, a response
    // ends its read or is a stray
    function void vc2_consume(int tile, mflit_t item);
      int a = item.access;
      int source = accesses[a].source;
      if (item.response) begin
        if (accesses[a].timed_out || accesses[a].answered || accesses[a].abandoned) begin
          vc2_stray++;
          fa_ref_add_errors(env.tile_x(tile), env.tile_y(tile), ErrStrayResponse, 1);
          if (accesses[a].timed_out) held_tags[tile] &= ~(1 << accesses[a].tag);
        end else begin
          if (cycle - accesses[a].started > RemoteTimeout - 200)
            fail(where(tile), $sformatf("%s arrives %0d cycles after its read started, too close to the timeout to tell",
                                        flit_name(item), cycle - accesses[a].started));
          accesses[a].answered = 1;
        end
        return;
      end
      accesses[a].executed = 1;
      if (accesses[a].read) begin
        mflit_t answer;
        logic [31:0] value = accesses[a].word == RegId ? IdValue : word_value[tile][source];
        accesses[a].data = value;
        answer = '{flit: make_mgmt(TypeResponse + accesses[a].tag, env.tile_x(source),
                                   env.tile_y(source), accesses[a].word, 0, value),
                   access: a, response: 1, tag_known: 1, origin: tile, target: source,
                   in_port: Local, next_hop: Local, order: 0, due: 0};
        vc2_route(tile, Local, answer);
      end else begin
        word_value[tile][source] = accesses[a].data & 32'h1F1F_1F1F;
      end
    endfunction

    // A flit leaves on a torus output: the oldest flit of its input goes first
    function void vc2_depart(int tile, int port, flit_t flit);
      int found = -1;
      foreach (held2[tile][i]) begin
        mflit_t item = held2[tile][i];
        if (item.next_hop != port) continue;
        if (item.flit == flit || (!item.tag_known && (item.flit & ~64'h3) == (flit & ~64'h3))) begin
          found = i;
          break;
        end
      end
      if (found < 0) begin
        foreach (held2[tile][i])
          if (held2[tile][i].next_hop == port && held2[tile][i].flit[63:33] == flit[63:33]) begin
            fail(env.link_name(tile, port), $sformatf("%s sent as 0x%016h, expected 0x%016h",
                                                      flit_name(held2[tile][i]), flit,
                                                      held2[tile][i].flit));
            return;
          end
        fail(env.link_name(tile, port), $sformatf(
             "sent management flit 0x%016h, which the router does not hold for that output", flit));
        return;
      end
      begin
        mflit_t item = held2[tile][found];
        // The local input takes requests and answers in an order the testbench
        // does not see, so only the requests are checked among themselves there
        foreach (held2[tile][i])
          if (held2[tile][i].in_port == item.in_port && held2[tile][i].order < item.order &&
              (item.in_port != Local || (!held2[tile][i].response && !item.response)))
            fail(env.link_name(tile, port), $sformatf("%s left ahead of the older %s of its input",
                                                      flit_name(item), flit_name(held2[tile][i])));
        if (!item.tag_known) begin
          item.flit = flit;
          item.tag_known = 1;
          accesses[item.access].tag = int'(flit[1:0]);
        end
        item.due = cycle + link_flit_delay[tile][port];
        held2[tile].delete(found);
        wires2[tile][port].push_back(item);
        vc2_drain_local(tile, item.in_port);
      end
    endfunction

    function void vc2_arrive(int sender, int port, flit_t flit);
      int receiver = neighbour_of[sender][port];
      int in_port = opposite(port);
      mflit_t item;
      if (wires2[sender][port].size() == 0) begin
        fail(env.link_name(sender, port), $sformatf("management flit 0x%016h arrived, never sent",
                                                    flit));
        return;
      end
      item = wires2[sender][port].pop_front();
      if (item.flit != flit || item.due != cycle)
        fail(env.link_name(sender, port), $sformatf(
             "arrival of 0x%016h in cycle %0d, sent as 0x%016h due in %0d", flit, cycle, item.flit,
             item.due));
      if (receiver == victim && victim_in_reset) begin
        vc2_lost_in_reset++;
        vc2_lose(item);
        return;
      end
      if (!port_mask[receiver][in_port]) begin
        vc2_dead++;
        fa_ref_add_errors(env.tile_x(receiver), env.tile_y(receiver), ErrDeadChannel, 1);
        vc2_lose(item);
        return;
      end
      vc2_route(receiver, in_port, item);
    endfunction

    // Every flit the reset router holds is lost without a count
    function void vc2_victim_down();
      foreach (held2[victim][i]) vc2_lose(held2[victim][i]);
      vc2_lost_in_victim += held2[victim].size();
      held2[victim].delete();
      victim_resets++;
    endfunction

    // A flit waiting for a disabled output is removed and counted, and one
    // held in a disabled input is discarded
    function void vc2_rings_disabled();
      foreach (tiles[i]) begin
        int t = tiles[i];
        mflit_t keep[$];
        foreach (held2[t][j]) begin
          mflit_t item = held2[t][j];
          if (item.next_hop != Local && !port_mask[t][item.next_hop]) begin
            fa_ref_add_errors(env.tile_x(t), env.tile_y(t), ErrDisabledBranch, 1);
            vc2_removed++;
            vc2_lose(item);
          end else if (item.in_port != Local && !port_mask[t][item.in_port]) begin
            vc2_discarded++;
            vc2_lose(item);
          end else begin
            keep.push_back(item);
          end
        end
        held2[t] = keep;
        for (int in_port = 0; in_port <= Local; in_port++) vc2_drain_local(t, in_port);
      end
    endfunction

    // In a still fabric a management flit waits only for an output without a
    // credit, or, if it enters a ring, for one whose last credit may be its mark.
    // Only the oldest flit of a torus input is checked, the others wait behind it.
    function void vc2_check_waiting(string what);
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int p = 0; p < NumTorus; p++)
          if (wires2[t][p].size() != 0)
            fail(env.link_name(t, p), $sformatf("%s: %0d management flits on the wire in a still fabric",
                                                what, wires2[t][p].size()));
        for (int in_port = 0; in_port <= Local; in_port++) begin
          int oldest = -1;
          bit waits = 0;
          foreach (held2[t][j])
            if (held2[t][j].in_port == in_port &&
                (oldest < 0 || held2[t][j].order < held2[t][oldest].order))
              oldest = j;
          if (oldest < 0) continue;
          foreach (held2[t][j]) begin
            int p = held2[t][j].next_hop;
            int out = p == Local ? 0 : link_outstanding[t][p][2];
            bit entering = in_port == Local || (is_x_port(in_port) && !is_x_port(p));
            if (held2[t][j].in_port != in_port || (in_port != Local && j != oldest)) continue;
            if (p == Local) continue;
            if (out >= link_credits[t][p] || (entering && out == link_credits[t][p] - 1)) waits = 1;
          end
          if (!waits)
            fail(where(t), $sformatf("%s: %s waits on the %s input for %s, which has VC2 credit (%0d of %0d out)",
                                     what, flit_name(held2[t][oldest]), port_name(in_port),
                                     port_name(held2[t][oldest].next_hop),
                                     held2[t][oldest].next_hop == Local ? 0 :
                                         link_outstanding[t][held2[t][oldest].next_hop][2],
                                     held2[t][oldest].next_hop == Local ? 0 :
                                         link_credits[t][held2[t][oldest].next_hop]));
        end
      end
    endfunction

    function int vc2_held_count();
      int count = 0;
      foreach (tiles[i]) begin
        count += held2[tiles[i]].size();
        for (int p = 0; p < NumTorus; p++) count += wires2[tiles[i]][p].size();
      end
      return count;
    endfunction

    // Kinds at the reset router: requests for it, requests through it,
    // responses for it, responses through it
    function int vc2_kind(mflit_t item);
      if (item.target == victim) return item.response ? 2 : 0;
      if (item.origin == victim) return -1;
      return item.response ? 3 : 1;
    endfunction

    function bit vc2_at_victim(ref int kinds[4], ref int held_there);
      foreach (kinds[k]) kinds[k] = 0;
      held_there = held2[victim].size();
      for (int p = 0; p < NumTorus; p++) begin
        int other = neighbour_of[victim][p];
        if (!port_mask[victim][p]) continue;
        foreach (wires2[other][opposite(p)][i])
          if (vc2_kind(wires2[other][opposite(p)][i]) >= 0)
            kinds[vc2_kind(wires2[other][opposite(p)][i])]++;
        foreach (wires2[victim][p][i])
          if (vc2_kind(wires2[victim][p][i]) >= 0) kinds[vc2_kind(wires2[victim][p][i])]++;
      end
      foreach (held2[victim][i]) if (vc2_kind(held2[victim][i]) >= 0) kinds[vc2_kind(held2[victim][i])]++;
      begin
        int mask = held_there != 0 ? 16 : 0;
        foreach (kinds[k]) if (kinds[k] != 0) begin
          seen_kind[k]++;
          mask |= 1 << k;
        end
        if (held_there != 0) seen_kind[4]++;
        seen_mask[mask]++;
      end
      foreach (apb_commands[victim][i]) if (apb_commands[victim][i].kind == CmdWrite) return 0;
      if (held_there == 0 && (need_kind[1] || need_kind[3])) return 0;
      foreach (kinds[k]) if (need_kind[k] && !waived_kind[k] && kinds[k] == 0) return 0;
      seen_vc2++;
      return 1;
    endfunction

    // Destinations weighted toward the reset router and the paths through it
    function void vc2_plan();
      foreach (need_kind[k]) need_kind[k] = 0;
      foreach (tiles[i])
        foreach (tiles[j]) begin
          int s = tiles[i];
          int d = tiles[j];
          int there[$];
          int back[$];
          pair_weight[s][d] = 0;
          if (s == d) continue;
          vc2_path(s, d, there);
          vc2_path(d, s, back);
          pair_weight[s][d] = 1;
          if (d == victim || s == victim) pair_weight[s][d] = 3;
          foreach (there[k]) if (there[k] == victim) pair_weight[s][d] = 4;
          foreach (back[k]) if (back[k] == victim) pair_weight[s][d] = 4;
          if (d == victim) need_kind[0] = 1;
          if (s == victim) need_kind[2] = 1;
          foreach (there[k]) if (there[k] == victim) need_kind[1] = 1;
          foreach (back[k]) if (back[k] == victim) need_kind[3] = 1;
        end
    endfunction

    function int vc2_pick_dest(int t);
      int total = 0;
      int draw;
      foreach (tiles[i]) total += pair_weight[t][tiles[i]];
      draw = pick(1, total);
      foreach (tiles[i]) begin
        draw -= pair_weight[t][tiles[i]];
        if (draw <= 0) return tiles[i];
      end
      return tiles[0];
    endfunction

    task vc2_apb(int t, int word, logic [31:0] data);
      env.apb_write(t, word, data);
      while (apb_commands[t].size() != 0) @(posedge clk);
    endtask

    // One command from tile t, with the flit it makes handed to the tracker
    // before the command starts. Returns 0 when the tile's router was reset on
    // the way.
    task vc2_command(int t, int a, output logic [31:0] status, output bit alive);
      int resets = victim_resets;
      flit_t flit;
      mflit_t item;
      int dest = accesses[a].dest;
      if (accesses[a].read)
        flit = make_read(env.tile_x(dest), env.tile_y(dest), accesses[a].word, env.tile_x(t),
                         env.tile_y(t), 0);
      else
        flit = make_mgmt(TypeWrite, env.tile_x(dest), env.tile_y(dest), accesses[a].word, 0,
                         accesses[a].data);
      item = '{flit: flit, access: a, response: 0, tag_known: !accesses[a].read, origin: t,
               target: dest, in_port: Local, next_hop: Local, order: 0, due: 0};
      vc2_route(t, Local, item);
      env.apb_write(t, RegRemoteAddr, 32'(accesses[a].word));
      if (!accesses[a].read) env.apb_write(t, RegRemoteWdata, accesses[a].data);
      env.apb_write(t, RegRemoteCmd, accesses[a].read ? 32'h2 : 32'h1);
      while (apb_commands[t].size() != 0) @(posedge clk);
      accesses[a].started = cycle;
      do env.read_word(t, RegRemoteStatus, status);
      while (status[0] && !(t == victim && victim_resets != resets));
      alive = !(t == victim && victim_resets != resets);
      if (!alive) accesses[a].abandoned = 1;
    endtask

    function int new_access(int t, int dest, bit read, int word, logic [31:0] data);
      accesses.push_back('{source: t, dest: dest, read: read, word: word, data: data, tag: -1,
                           started: cycle, session: session, answered: 0, lost: 0, timed_out: 0,
                           abandoned: 0, executed: 0});
      return accesses.size() - 1;
    endfunction

    // Writes to the tile's own table word at a destination and a read that
    // fences them, within four outstanding requests per destination
    task remote_driver(int t);
      drivers_running++;
      while (!driver_stop) begin
        int dest;
        int writes;
        int units;
        int my_wave = 0;
        bit alive = 1;
        bit fenced = 0;
        logic [31:0] status;
        if (session == 1) begin
          while (!driver_stop && wave == wave_done[t]) @(posedge clk);
          if (driver_stop) break;
          my_wave = wave;
          dest = wave_dest[t] >= 0 ? wave_dest[t] : vc2_pick_dest(t);
          writes = wave_writes[t] >= 0 ? wave_writes[t] : pick(0, 2);
          repeat (wave_offset[t]) @(posedge clk);
        end else begin
          dest = vc2_pick_dest(t);
          writes = pick(0, 2);
        end
        units = writes + 1;
        while (!driver_stop && dest_load[dest] + units > TargetQueue) @(posedge clk);
        if (driver_stop) break;
        dest_load[dest] += units;
        vc2_apb(t, RegRemoteDest, 32'(env.tile_x(dest)) | 32'(env.tile_y(dest)) << 8);
        for (int w = 0; w < writes && alive && !driver_stop; w++) begin
          int a = new_access(t, dest, 0, WordBase + t, ($urandom & 32'h1F1F_1F1F) | 32'h8080_8080);
          vc2_command(t, a, status, alive);
          if (alive && status[3:0] !== 4'b0010)
            fail(where(t), $sformatf("remote write to %s ends with status 0x%02h", where(dest),
                                     status[7:0]));
        end
        if (alive && !driver_stop) begin
          int a = new_access(t, dest, 1, chance(20) ? RegId : WordBase + t, '0);
          vc2_command(t, a, status, alive);
          if (alive) vc2_read_end(t, a, status, fenced);
        end
        if (fenced) dest_load[dest] -= units;
        if (!alive) break;
        wave_done[t] = my_wave;
      end
      drivers_running--;
    endtask

    // Before the reset the drivers run in waves. In each wave every tile
    // starts one transaction, and for every kind that the reset needs at the
    // victim one tile is given a transaction that makes it. Each starts after
    // a random delay of up to four wire delays, because the kinds take
    // different times to reach the victim and fixed starts would keep them
    // apart in every wave. A request for the victim is taken as soon as it
    // arrives there, so that tile posts three writes to stay on the wire longer.
    int wave = 0;
    int wave_dest[MaxTiles];
    int wave_writes[MaxTiles];
    int wave_offset[MaxTiles];
    int wave_done[MaxTiles];

    function bit vc2_makes(int s, int d, int kind);
      int passed[$];
      if (s == d) return 0;
      case (kind)
        0: return d == victim;
        2: return s == victim;
        default: begin
          if (s == victim || d == victim) return 0;
          if (kind == 1) vc2_path(s, d, passed);
          else vc2_path(d, s, passed);
          foreach (passed[i]) if (passed[i] == victim) return 1;
          return 0;
        end
      endcase
    endfunction

    // The kind with the fewest free tiles that can make it is given a tile first
    function void vc2_plan_wave();
      bit taken[MaxTiles];
      bit planned[4];
      int delay = 0;
      for (int p = 0; p < NumTorus; p++)
        delay += link_flit_delay[neighbour_of[victim][p]][opposite(p)];
      delay /= NumTorus;
      foreach (tiles[i]) begin
        int t = tiles[i];
        taken[t] = 0;
        wave_dest[t] = -1;
        wave_writes[t] = t == victim ? 0 : -1;
        wave_offset[t] = pick(0, delay);
      end
      foreach (planned[k]) planned[k] = !need_kind[k];
      forever begin
        int best = -1;
        int best_sources[$];
        int best_dests[$];
        int c;
        for (int k = 0; k < 4; k++) begin
          int sources[$];
          int dests[$];
          if (planned[k]) continue;
          foreach (tiles[i])
            foreach (tiles[j])
              if (!taken[tiles[i]] && vc2_makes(tiles[i], tiles[j], k)) begin
                sources.push_back(tiles[i]);
                dests.push_back(tiles[j]);
              end
          if (best < 0 || sources.size() < best_sources.size()) begin
            best = k;
            best_sources = sources;
            best_dests = dests;
          end
        end
        if (best < 0) break;
        planned[best] = 1;
        if (best_sources.size() == 0) continue;
        c = pick(0, best_sources.size() - 1);
        taken[best_sources[c]] = 1;
        wave_dest[best_sources[c]] = best_dests[c];
        wave_writes[best_sources[c]] = best == 0 ? 3 : best == 1 ? 2 : 0;
        wave_offset[best_sources[c]] = pick(0, 4 * delay);
      end
    endfunction

    task vc2_waves();
      while (!driver_stop) begin
        bit all_done;
        vc2_plan_wave();
        wave++;
        do begin
          @(posedge clk);
          all_done = 1;
          foreach (tiles[i]) if (wave_done[tiles[i]] != wave) all_done = 0;
        end while (!all_done && !driver_stop);
        repeat (pick(0, 30)) @(posedge clk);
      end
    endtask

    // End of a read as REMOTE_STATUS shows it, checked against the tracker
    function bit vc2_read_end_status(int t, int a, logic [31:0] status, logic [31:0] rdata);
      if (status[3:0] === 4'b0010) begin
        if (!accesses[a].answered)
          fail(where(t), $sformatf("read %0d of %s completed, but its response did not arrive",
                                   a, where(accesses[a].dest)));
        else if (rdata !== accesses[a].data)
          fail(where(t), $sformatf("read %0d of word 0x%03h of %s returns 0x%08h, expected 0x%08h",
                                   a, accesses[a].word, where(accesses[a].dest), rdata,
                                   accesses[a].data));
        return 1;
      end
      if (status[3:0] === 4'b1010) begin
        int added = int'(status[7:4]) & ~held_tags[t];
        accesses[a].timed_out = 1;
        if (accesses[a].answered)
          fail(where(t), $sformatf("read %0d timed out, but its response arrived", a));
        if (accesses[a].session != 1 || victim_resets == 0)
          fail(where(t), $sformatf("read %0d of %s timed out with no reset on its way", a,
                                   where(accesses[a].dest)));
        if ($countones(added) != 1)
          fail(where(t), $sformatf("timed-out read %0d: tags held 0x%0h, before 0x%0h", a,
                                   status[7:4], held_tags[t]));
        else begin
          int tag = $clog2(added);
          if (accesses[a].tag >= 0 && accesses[a].tag != tag)
            fail(where(t), $sformatf("timed-out read %0d holds tag %0d, sent with tag %0d", a, tag,
                                     accesses[a].tag));
          accesses[a].tag = tag;
          held_tags[t] |= added;
        end
        return 0;
      end
      fail(where(t), $sformatf("read %0d of %s ends with status 0x%02h", a,
                               where(accesses[a].dest), status[7:0]));
      return 0;
    endfunction

    task vc2_read_end(int t, int a, logic [31:0] status, output bit fenced);
      logic [31:0] rdata = '0;
      if (status[3:0] === 4'b0010) env.read_word(t, RegRemoteRdata, rdata);
      fenced = vc2_read_end_status(t, a, status, rdata);
    endtask

    // Drivers on every tile, until stopped
    task vc2_start(int new_session);
      session = new_session;
      wave = 0;
      foreach (tiles[i]) begin
        dest_load[tiles[i]] = 0;
        wave_done[tiles[i]] = 0;
      end
      driver_stop = 0;
      if (session == 1)
        fork
          vc2_waves();
        join_none
      foreach (tiles[i]) begin
        automatic int t = tiles[i];
        fork
          remote_driver(t);
        join_none
      end
      wait_cycles_flight(2);
    endtask

    task wait_cycles_flight(int count);
      repeat (count) @(posedge clk);
    endtask

    task vc2_stop(string what, int limit);
      longint start = cycle;
      driver_stop = 1;
      while (drivers_running != 0 && cycle - start < limit) @(posedge clk);
      if (drivers_running != 0)
        fail(what, $sformatf("%0d remote drivers still busy %0d cycles after the stop",
                             drivers_running, limit));
    endtask

    // Known values in every tile's table word of every other tile
    task vc2_init_words(int only);
      foreach (tiles[i]) begin
        int d = tiles[i];
        if (only >= 0 && d != only) continue;
        foreach (tiles[j]) begin
          logic [31:0] value = $urandom & 32'h1F1F_1F1F;
          word_value[d][tiles[j]] = value;
          env.apb_write(d, WordBase + tiles[j], value);
        end
        env.apb_write(d, RegRemoteTimeout, RemoteTimeout);
      end
      env.wait_apb();
    endtask

    // Table words as the executed writes left them, except on the reset router
    task vc2_check_words(string what, bit with_victim);
      foreach (tiles[i]) begin
        int d = tiles[i];
        if (d == victim && !with_victim) continue;
        apb_replies[d].delete();
        foreach (tiles[j]) env.apb_read(d, WordBase + tiles[j]);
      end
      env.wait_apb();
      foreach (tiles[i]) begin
        int d = tiles[i];
        if (d == victim && !with_victim) continue;
        foreach (tiles[j])
          if (apb_replies[d][j].err || apb_replies[d][j].data !== word_value[d][tiles[j]])
            fail(where(d), $sformatf("%s: table word of %s reads 0x%08h, the executed writes leave 0x%08h",
                                     what, where(tiles[j]), apb_replies[d][j].data,
                                     word_value[d][tiles[j]]));
      end
    endtask

    // Held tags of timed-out reads as predicted. With fence set, every held
    // read is fenced by a later read to its destination and its tag freed.
    task vc2_check_tags(string what, bit fence);
      int fenced = 0;
      foreach (tiles[i]) begin
        int t = tiles[i];
        logic [31:0] status;
        if (t == victim) continue;
        env.read_word(t, RegRemoteStatus, status);
        if (status[0] !== 1'b0 || int'(status[7:4]) != held_tags[t])
          fail(where(t), $sformatf("%s: REMOTE_STATUS 0x%02h, expected tags 0x%0h held", what,
                                   status[7:0], held_tags[t]));
        if (!fence) continue;
        for (int tag = 0; tag < 4; tag++) begin
          int held = -1;
          if (!held_tags[t][tag]) continue;
          for (int a = accesses.size() - 1; a >= 0 && held < 0; a--)
            if (accesses[a].source == t && accesses[a].timed_out && accesses[a].tag == tag)
              held = a;
          if (held < 0) begin
            fail(where(t), $sformatf("%s: no timed-out read holds tag %0d", what, tag));
            continue;
          end
          vc2_fence(t, accesses[held].dest, what);
          fenced++;
          if (held_tags[t][tag]) begin
            env.apb_write(t, RegRemoteCmd, 32'h10 << tag);
            env.wait_apb();
            held_tags[t] &= ~(1 << tag);
          end
        end
        env.read_word(t, RegRemoteStatus, status);
        if (status[7:4] !== 4'h0)
          fail(where(t), $sformatf("%s: tags 0x%0h held after the fences and frees", what,
                                   status[7:4]));
      end
      if (fence) $display("%s: %0d held tags fenced and freed", what, fenced);
    endtask

    // A read from t to dest that must complete
    task vc2_fence(int t, int dest, string what);
      logic [31:0] status;
      bit alive;
      bit fenced = 0;
      int a = new_access(t, dest, 1, RegId, '0);
      vc2_apb(t, RegRemoteDest, 32'(env.tile_x(dest)) | 32'(env.tile_y(dest)) << 8);
      vc2_command(t, a, status, alive);
      if (alive) vc2_read_end(t, a, status, fenced);
      if (!fenced)
        fail(where(t), $sformatf("%s: fencing read of %s did not complete", what, where(dest)));
    endtask

    function void vc2_reset_state();
      accesses.delete();
      foreach (tiles[i]) begin
        int t = tiles[i];
        held2[t].delete();
        held_tags[t] = 0;
        dest_load[t] = 0;
        for (int p = 0; p < NumTorus; p++) begin
          wires2[t][p].delete();
          vc2_max[t][p] = 0;
        end
      end
      vc2_order = 0;
      victim_resets = 0;
      vc2_lost_in_victim = 0;
      vc2_lost_in_reset = 0;
      vc2_dead = 0;
      vc2_removed = 0;
      vc2_discarded = 0;
      vc2_undeliverable = 0;
      vc2_stray = 0;
    endfunction

    function void vc2_summary(string name, int which);
      int started = 0;
      int reads = 0;
      int completed = 0;
      int timed_out = 0;
      int lost_writes = 0;
      int abandoned = 0;
      foreach (accesses[a]) begin
        if (accesses[a].session != which) continue;
        started++;
        if (accesses[a].read) begin
          reads++;
          if (accesses[a].timed_out) timed_out++;
          else if (accesses[a].answered) completed++;
        end else if (!accesses[a].executed && accesses[a].lost) begin
          lost_writes++;
        end
        if (accesses[a].abandoned) abandoned++;
      end
      $display("%s: %0d remote commands (%0d reads: %0d completed, %0d timed out), %0d writes lost, %0d ended by the reset of their tile",
               name, started, reads, completed, timed_out, lost_writes, abandoned);
    endfunction

    function void vc2_report_credits(string what);
      int links = 0;
      int full = 0;
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++) begin
          if (!port_mask[tiles[i]][p] || vc2_max[tiles[i]][p] == 0) continue;
          links++;
          if (vc2_max[tiles[i]][p] == link_credits[tiles[i]][p]) full++;
        end
      $display("%s: %0d of %0d links that carried management flits had all their VC2 credits out at once",
               what, full, links);
    endfunction
