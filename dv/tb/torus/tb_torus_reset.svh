// Reset of one router with flits in flight on its links, then the rejoin procedure

  bit flight_on = 0;
  int flight_restart[MaxTiles];

  class reset_flight_env;

    // A spike copy inside a router, with the branches it has not sent yet
    typedef struct {
      int tile;
      int in_port;
      int in_vc;
      int step;
      flit_t flit;
      int remaining;
      int vc1;
    } copy_t;

    // A spike copy on a wire
    typedef struct {
      flit_t flit;
      int vc;
      int step;
      longint due;
    } wire_t;

    // A copy as the model sees it: routed with its remaining branches, or
    // arriving (branches -1)
    typedef struct {
      int tile;
      int in_port;
      int in_vc;
      int branches;
      int step;
      flit_t flit;
    } place_t;

    copy_t copies[longint];
    place_t injected[$];
    wire_t wires[MaxTiles][4][$];
    int credits_on_wire[MaxTiles][4];
    int max_outstanding[MaxTiles][4][2];
    int window_outstanding[MaxTiles][4][2];
    longint last_activity = 0;
    longint last_spike_activity = 0;

    // The reset router, as the fabric sees it and as the predictions assume
    int victim = -1;
    bit victim_in_reset = 0;
    longint victim_reset_edge = -1;
    longint victim_first_cycle = -1;
    int predict_down = -1;
    int rejoin_mask[MaxTiles];
    bit rings_off = 0;
    int full_mask[MaxTiles];

    // Tallies for the log
    int held_copies = 0;
    int held_deliveries = 0;
    int lost_in_reset = 0;
    int dead_arrivals = 0;
    int dead_tokens = 0;
    int first_cycle_arrivals = 0;
    int credits_ignored = 0;
    int sent_at_reset_edge = 0;
    int discarded_copies = 0;
    int removed_branches = 0;
    int withdrawn = 0;

`include "tb_torus_remote.svh"

    function longint copy_key(int unsigned id, int tile, int port, int vc);
      return {32'(id), 16'(tile), 8'(port), 8'(vc)};
    endfunction

    function string where(int tile);
      return env.tile_name(tile);
    endfunction

    // Branches a copy gets at a router, and the VC of every branch
    function int plan_branches(int tile, int in_port, int in_vc, flit_t flit, output int vc1);
      int turns;
      int disabled;
      int none;
      int keep;
      int mask = int'(table_mask[tile][ftree(flit)]);
      keep = spike_branches(in_port, in_vc, mask, port_mask[tile], env.dateline_mask(tile), vc1,
                            turns, disabled, none);
      void'(spike_branches(in_port, in_vc, mask, 'hF, env.dateline_mask(tile), vc1, turns,
                           disabled, none));
      return keep;
    endfunction

    // A port that must stay silent: the victim in reset, and every disabled port
    function bit port_off(int tile, int port);
      return (tile == victim && victim_in_reset) || !port_mask[tile][port];
    endfunction

    // Port observation, once per cycle
    function longint find_copy(int tile, int unsigned id, int branch, int vc);
      for (int port = 0; port <= Local; port++)
        for (int in_vc = 0; in_vc < 2; in_vc++) begin
          longint key = copy_key(id, tile, port, in_vc);
          if (copies.exists(key) && copies[key].remaining[branch] &&
              (branch == Local || ((copies[key].vc1 >> branch) & 1) == vc))
            return key;
        end
      return -1;
    endfunction

    function void take_branch(longint key, int branch);
      copies[key].remaining &= ~(1 << branch);
      if (copies[key].remaining == 0) copies.delete(key);
    endfunction

    function void depart(int tile, int port, int vc, flit_t flit);
      longint key = find_copy(tile, fid(flit), port, vc);
      if (key < 0) begin
        fail(env.link_name(tile, port), $sformatf(
             "sent spike id %0d on VC%0d, which the router holds no copy of for that branch",
             fid(flit), vc));
        return;
      end
      wires[tile][port].push_back('{flit: flit, vc: vc, step: copies[key].step,
                                    due: cycle + link_flit_delay[tile][port]});
      take_branch(key, port);
    endfunction

    function void arrive(int sender, int port, int vc, flit_t flit);
      int receiver = neighbour_of[sender][port];
      int in_port = opposite(port);
      int vc1;
      int branches;
      longint key;
      wire_t item;
      if (wires[sender][port].size() == 0) begin
        fail(env.link_name(sender, port), "a spike arrived that was never sent");
        return;
      end
      item = wires[sender][port].pop_front();
      if (item.flit != flit || item.vc != vc || item.due != cycle)
        fail(env.link_name(sender, port), $sformatf(
             "arrival of 0x%016h on VC%0d in cycle %0d, sent as 0x%016h on VC%0d due in %0d",
             flit, vc, cycle, item.flit, item.vc, item.due));

      // Lost in reset, or dropped at a disabled port as predicted
      if (receiver == victim && victim_in_reset) begin
        place_t place = '{tile: receiver, in_port: in_port, in_vc: vc, branches: -1,
                          step: item.step, flit: flit};
        lost_in_reset++;
        retract(place);
        return;
      end
      if (!port_mask[receiver][in_port]) begin
        dead_arrivals++;
        if (receiver == victim && cycle == victim_first_cycle) first_cycle_arrivals++;
        if (trace)
          $display("%0d %s drops spike id %0d on VC%0d at its disabled %s input", cycle,
                   where(receiver), fid(flit), vc, port_name(in_port));
        return;
      end

      branches = plan_branches(receiver, in_port, vc, flit, vc1);
      if (branches == 0) return;
      key = copy_key(fid(flit), receiver, in_port, vc);
      if (copies.exists(key)) fail(where(receiver), $sformatf("second copy of spike id %0d from %s",
                                                               fid(flit), port_name(in_port)));
      copies[key] = '{tile: receiver, in_port: in_port, in_vc: vc, step: item.step, flit: flit,
                      remaining: branches, vc1: vc1};
    endfunction

    // The model walks spikes only, so a token dropped at a disabled input is
    // added to its DEAD_CHANNEL count here. A neighbour can send one to the
    // victim after the reset edge, as soon as it gets a credit back.
    function void token_arrive(int sender, int port, int vc);
      int receiver = neighbour_of[sender][port];
      int in_port = opposite(port);
      if (receiver == victim && victim_in_reset) return;
      if (port_mask[receiver][in_port]) return;
      dead_tokens++;
      fa_ref_add_errors(env.tile_x(receiver), env.tile_y(receiver), ErrDeadChannel, 1);
      if (trace)
        $display("%0d %s drops a token on VC%0d at its disabled %s input", cycle, where(receiver),
                 vc, port_name(in_port));
    endfunction

    function void observe_links();
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int p = 0; p < NumTorus; p++) begin
          if (out_valid[t][p]) begin
            last_activity = cycle;
            if (out_vc[t][p] < 2) last_spike_activity = cycle;
            if (port_off(t, p) && !(t == victim && cycle == victim_reset_edge))
              fail(env.link_name(t, p), "flit sent by a disabled or reset port");
            if (t == victim && cycle == victim_reset_edge) sent_at_reset_edge++;
            if (out_vc[t][p] < 2 && ftype(out_flit[t][p]) == TypeSpike)
              depart(t, p, int'(out_vc[t][p]), out_flit[t][p]);
            else if (vc2_on && out_vc[t][p] == 2) vc2_depart(t, p, out_flit[t][p]);
          end
          if (in_credit[t][p] != 0) begin
            last_activity = cycle;
            if (in_credit[t][p][1:0] != 0) last_spike_activity = cycle;
            if (port_off(t, p) && !(t == victim && cycle == victim_reset_edge))
              fail(where(t), $sformatf("credit 0x%0h returned by the disabled %s input",
                                       in_credit[t][p], port_name(p)));
            if (link_enabled[neighbour_of[t][p]][opposite(p)])
              credits_on_wire[neighbour_of[t][p]][opposite(p)] += $countones(in_credit[t][p]);
          end
          if (out_credit[t][p] != 0) begin
            last_activity = cycle;
            if (out_credit[t][p][1:0] != 0) last_spike_activity = cycle;
            credits_on_wire[t][p] -= $countones(out_credit[t][p]);
            if (t == victim && !victim_in_reset && port_mask[t] == 0) credits_ignored++;
          end
        end
      end
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int p = 0; p < NumTorus; p++) begin
          if (link_valid[t][p]) begin
            last_activity = cycle;
            if (link_vc[t][p] < 2) last_spike_activity = cycle;
            if (link_vc[t][p] < 2 && ftype(link_flit[t][p]) == TypeSpike)
              arrive(t, p, int'(link_vc[t][p]), link_flit[t][p]);
            else if (link_vc[t][p] < 2 && ftype(link_flit[t][p]) == TypeToken)
              token_arrive(t, p, int'(link_vc[t][p]));
            else if (vc2_on && link_vc[t][p] == 2) vc2_arrive(t, p, link_flit[t][p]);
          end
          for (int v = 0; v < 2; v++) begin
            if (link_outstanding[t][p][v] > max_outstanding[t][p][v])
              max_outstanding[t][p][v] = link_outstanding[t][p][v];
            if (link_outstanding[t][p][v] > window_outstanding[t][p][v])
              window_outstanding[t][p][v] = link_outstanding[t][p][v];
          end
          if (vc2_on && link_outstanding[t][p][2] > vc2_max[t][p])
            vc2_max[t][p] = link_outstanding[t][p][2];
        end
      end
    endfunction

    function void observe_local(int tile, bit inj_fire, flit_t inj_data, bit ej_fire,
                                flit_t ej_data);
      if (inj_fire || ej_fire) begin
        last_activity = cycle;
        last_spike_activity = cycle;
      end
      if (inj_fire && ftype(inj_data) == TypeSpike && fparity(inj_data) == tokens_taken[tile] % 2)
      begin
        flit_t stamped = with_source(inj_data, env.tile_x(tile), env.tile_y(tile));
        int vc1;
        int branches = plan_branches(tile, Local, 0, stamped, vc1);
        if (branches != 0)
          copies[copy_key(fid(stamped), tile, Local, 0)] = '{tile: tile, in_port: Local, in_vc: 0,
                                                             step: tokens_taken[tile],
                                                             flit: stamped,
                                                             remaining: branches, vc1: vc1};
        injected.push_back('{tile: tile, in_port: Local, in_vc: 0, branches: -1,
                             step: tokens_taken[tile], flit: stamped});
      end
      if (ej_fire) begin
        longint key = find_copy(tile, fid(ej_data), Local, 0);
        if (key < 0) fail(where(tile), $sformatf("ejected spike id %0d, of which it holds no copy",
                                                  fid(ej_data)));
        else take_branch(key, Local);
      end
    endfunction

    // Deliveries of a copy by the branch rules, walked by the testbench under
    // the port enables and the reset router that the predictions assume
    function void bench_walk(place_t start, ref int counts[int]);
      place_t pending[$];
      int steps = 0;
      pending.push_back(start);
      while (pending.size() != 0) begin
        place_t item = pending.pop_back();
        int mask = int'(table_mask[item.tile][ftree(item.flit)]);
        int keep;
        int vc1;
        int turns;
        int disabled;
        int none;
        steps++;
        if (steps > 1000) begin
          fail("bench_walk", $sformatf("tree %0d does not end", ftree(item.flit)));
          return;
        end
        if (item.tile == predict_down) continue;
        if (item.in_port != Local && !port_mask[item.tile][item.in_port]) continue;
        if (item.branches < 0) begin
          keep = spike_branches(item.in_port, item.in_vc, mask, port_mask[item.tile],
                                env.dateline_mask(item.tile), vc1, turns, disabled, none);
        end else begin
          void'(spike_branches(item.in_port, item.in_vc, mask, 'hF, env.dateline_mask(item.tile),
                               vc1, turns, disabled, none));
          keep = item.branches & (port_mask[item.tile] | (1 << Local));
        end
        if (keep[Local]) begin
          if (!counts.exists(item.tile)) counts[item.tile] = 0;
          counts[item.tile]++;
        end
        for (int p = 0; p < NumTorus; p++)
          if (keep[p])
            pending.push_back('{tile: neighbour_of[item.tile][p], in_port: opposite(p),
                              in_vc: (vc1 >> p) & 1, branches: -1, step: item.step,
                              flit: item.flit});
      end
    endfunction

    // Scoreboard of tb_torus, moved by the deliveries a copy gains or loses
    function void adjust(place_t place, int target, int delta);
      int unsigned id = fid(place.flit);
      longint key = env.pair_key(int'(id), target);
      longint step_key = env.pair_key(target, place.step);
      if (delta == 0) return;
      if (!expect_left.exists(key)) expect_left[key] = 0;
      expect_left[key] += delta;
      if (expect_left[key] < 0) fail(where(target), $sformatf("spike id %0d taken back twice", id));
      if (expect_left[key] <= 0) expect_left.delete(key);
      if (!pending_at.exists(step_key)) pending_at[step_key] = 0;
      pending_at[step_key] += delta;
      if (!live_left.exists(id)) begin
        live_step[id] = place.step;
        live_left[id] = 0;
        live_flit[id] = place.flit;
        if (!live_per_step.exists(place.step)) live_per_step[place.step] = 0;
        live_per_step[place.step]++;
      end
      live_left[id] += delta;
      if (live_left[id] <= 0) begin
        live_step.delete(id);
        live_left.delete(id);
        live_flit.delete(id);
        live_per_step[place.step]--;
      end
    endfunction

    // Takes back (sign -1) or adds (sign 1) the rest of a copy's route, in the
    // model and in the testbench scoreboard, and checks that both agree
    function void move(place_t place, int sign);
      int counts[int];
      int total = 0;
      int model;
      int x = env.tile_x(place.tile);
      int y = env.tile_y(place.tile);
      if (sign < 0)
        model = fa_ref_withdraw(x, y, place.in_port, place.in_vc, place.branches, place.step,
                                place.flit);
      else
        model = fa_ref_resume(x, y, place.in_port, place.in_vc, place.branches, place.step,
                              place.flit);
      bench_walk(place, counts);
      foreach (counts[target]) begin
        adjust(place, target, sign * counts[target]);
        total += counts[target];
      end
      if (model != total)
        fail(where(place.tile), $sformatf(
             "rest of the route of spike id %0d: model %0d deliveries, testbench walk %0d",
             fid(place.flit), model, total));
      if (sign < 0) withdrawn += total;
      else withdrawn -= total;
    endfunction

    // The scoreboard of tb_torus books an injection by its own walk, which
    // knows neither a router in reset nor a disabled input. The difference to
    // the walk under the current state is booked here, before any state change.
    function void fix_injections();
      foreach (injected[i]) begin
        int unsigned entries[$];
        int naive[int];
        int proper[int];
        env.deliveries_of(ftree(injected[i].flit), injected[i].tile, entries);
        foreach (entries[j]) naive[int'(entries[j] >> 16)] = int'(entries[j] & 16'hFFFF);
        bench_walk(injected[i], proper);
        foreach (proper[target]) begin
          if (!naive.exists(target)) naive[target] = 0;
          adjust(injected[i], target, proper[target] - naive[target]);
          naive.delete(target);
        end
        foreach (naive[target]) adjust(injected[i], target, -naive[target]);
      end
      injected.delete();
    endfunction

    function void retract(place_t place);
      move(place, -1);
    endfunction

    function void places(ref place_t list[$]);
      foreach (copies[key])
        list.push_back('{tile: copies[key].tile, in_port: copies[key].in_port,
                         in_vc: copies[key].in_vc, branches: copies[key].remaining,
                         step: copies[key].step, flit: copies[key].flit});
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++)
          foreach (wires[tiles[i]][p][j])
            list.push_back('{tile: neighbour_of[tiles[i]][p], in_port: opposite(p),
                             in_vc: wires[tiles[i]][p][j].vc, branches: -1,
                             step: wires[tiles[i]][p][j].step, flit: wires[tiles[i]][p][j].flit});
    endfunction

    // State changes. Every copy in the fabric is taken back under the old
    // state and added again under the new one, except the ones it loses.
    function void victim_down();
      place_t list[$];
      longint held[$];
      fix_injections();
      places(list);
      foreach (list[i]) move(list[i], -1);
      foreach (copies[key]) if (copies[key].tile == victim) held.push_back(key);
      foreach (held[i]) copies.delete(held[i]);
      held_copies += held.size();
      predict_down = victim;
      fa_ref_set_down(env.tile_x(victim), env.tile_y(victim), 1);
      if (vc2_on) vc2_victim_down();
      foreach (list[i])
        if (list[i].tile != victim || list[i].branches < 0) move(list[i], 1);
        else held_deliveries += $countones(list[i].branches & (1 << Local));
    endfunction

    function void victim_up();
      place_t list[$];
      fix_injections();
      places(list);
      foreach (list[i]) move(list[i], -1);
      predict_down = -1;
      port_mask[victim] = 0;
      fa_ref_set_down(env.tile_x(victim), env.tile_y(victim), 0);
      fa_ref_set_port_enable(env.tile_x(victim), env.tile_y(victim), 0);
      foreach (list[i]) move(list[i], 1);
    endfunction

    function void rings_disabled();
      place_t list[$];
      longint keys[$];
      fix_injections();
      places(list);
      foreach (list[i]) move(list[i], -1);
      foreach (tiles[i]) begin
        int t = tiles[i];
        port_mask[t] = rejoin_mask[t];
        fa_ref_set_port_enable(env.tile_x(t), env.tile_y(t), rejoin_mask[t]);
      end
      foreach (list[i]) move(list[i], 1);
      if (vc2_on) vc2_rings_disabled();

      // Held copies of a disabled input go, and waiting branches toward a disabled port
      foreach (copies[key]) keys.push_back(key);
      foreach (keys[i]) begin
        longint key = keys[i];
        int t = copies[key].tile;
        int removed = copies[key].remaining & ~(port_mask[t] | (1 << Local));
        removed_branches += $countones(removed);
        if (copies[key].in_port != Local && !port_mask[t][copies[key].in_port]) begin
          discarded_copies++;
          copies.delete(key);
        end else begin
          copies[key].remaining &= ~removed;
          if (copies[key].remaining == 0) copies.delete(key);
        end
      end
      rings_off = 1;
    endfunction

    // Waits until nothing has moved for a while, then checks that every copy
    // left waits for an output without credit
    task settle(string what, int quiet_cycles, int limit);
      longint start = cycle;
      while (cycle - last_activity < quiet_cycles && cycle - start < limit) @(negedge clk);
      if (cycle - last_activity < quiet_cycles) begin
        fail(what, $sformatf("fabric still moving %0d cycles after %s", limit, what));
        return;
      end
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++)
          if (wires[tiles[i]][p].size() != 0)
            fail(env.link_name(tiles[i], p), $sformatf("%0d spikes on the wire in a still fabric",
                                                       wires[tiles[i]][p].size()));
      foreach (copies[key]) begin
        int t = copies[key].tile;
        for (int p = 0; p <= Local; p++) begin
          int vc = (copies[key].vc1 >> p) & 1;
          if (!copies[key].remaining[p]) continue;
          if (p == Local || link_outstanding[t][p][vc] < link_credits[t][p])
            fail(where(t), $sformatf(
                 "%s: spike id %0d from %s waits for %s VC%0d, which has room (%0d of %0d out)",
                 what, fid(copies[key].flit), port_name(copies[key].in_port), port_name(p), vc,
                 p == Local ? 0 : link_outstanding[t][p][vc], link_credits[t][p]));
        end
      end
      if (vc2_on) vc2_check_waiting(what);
    endtask

    // Every victim link in both directions has a spike or its credit in its
    // loop and a spike or a credit pulse on its wires, and spikes of both VCs
    // and credit pulses are on the wires. The parts are tallied for the log.
    int seen_loops = 0;
    int seen_wires = 0;
    int seen_both = 0;

    function bit link_busy(int tile, int port, ref bit loops, ref bit wired, ref bit vcs[3]);
      if (link_outstanding[tile][port][0] + link_outstanding[tile][port][1] == 0) loops = 0;
      if (wires[tile][port].size() == 0 && credits_on_wire[tile][port] <= 0) wired = 0;
      foreach (wires[tile][port][i]) vcs[wires[tile][port][i].vc] = 1;
      if (credits_on_wire[tile][port] > 0) vcs[2] = 1;
      return loops && wired;
    endfunction

    function bit in_flight_everywhere();
      bit vcs[3] = '{0, 0, 0};
      bit loops = 1;
      bit wired = 1;
      for (int p = 0; p < NumTorus; p++) begin
        if (!port_mask[victim][p]) continue;
        void'(link_busy(victim, p, loops, wired, vcs));
        void'(link_busy(neighbour_of[victim][p], opposite(p), loops, wired, vcs));
      end
      seen_loops += int'(loops);
      seen_wires += int'(wired);
      seen_both += int'(vcs[0] && vcs[1] && vcs[2]);
      return loops && wired && vcs[0] && vcs[1] && vcs[2];
    endfunction

    function void show_wires();
      for (int p = 0; p < NumTorus; p++) begin
        int other = neighbour_of[victim][p];
        if (!port_mask[victim][p]) continue;
        $display("  %s: %0d spikes, %0d credits on the wire; back: %0d spikes, %0d credits",
                 env.link_name(victim, p), wires[victim][p].size(), credits_on_wire[victim][p],
                 wires[other][opposite(p)].size(), credits_on_wire[other][opposite(p)]);
        if (vc2_on)
          $display("  %s: %0d management flits on the wire; back: %0d", env.link_name(victim, p),
                   wires2[victim][p].size(), wires2[other][opposite(p)].size());
      end
    endfunction

    // Error counters and status bits of every tile against the model
    task check_counters(string what);
      foreach (tiles[i]) begin
        apb_replies[tiles[i]].delete();
        for (int n = 0; n < NumErrClasses; n++) env.apb_read(tiles[i], RegErrCount + n);
        env.apb_read(tiles[i], RegErrStatus);
      end
      env.wait_apb();
      foreach (tiles[i]) begin
        int t = tiles[i];
        logic [31:0] status = 0;
        for (int n = 0; n < NumErrClasses; n++) begin
          longint expected = fa_ref_errors(env.tile_x(t), env.tile_y(t), n);
          if (expected > 65535) expected = 65535;
          if (expected != 0) status[n] = 1;
          if (apb_replies[t][n].data !== 32'(expected) || apb_replies[t][n].err)
            fail(where(t), $sformatf("%s: ERR_COUNT%0d reads %0d, model predicts %0d", what, n,
                                     apb_replies[t][n].data, expected));
          else if (expected != 0)
            $display("%s: %s ERR_COUNT%0d = %0d as predicted", what, where(t), n, expected);
        end
        if (apb_replies[t][NumErrClasses].data !== status)
          fail(where(t), $sformatf("%s: ERR_STATUS reads 0x%04h, expected 0x%04h", what,
                                   apb_replies[t][NumErrClasses].data, status));
      end
    endtask

    task expect_word(int tile, int word, logic [31:0] value, logic [31:0] mask, string what);
      logic [31:0] data;
      env.read_word(tile, word, data);
      if ((data & mask) !== (value & mask))
        fail(where(tile), $sformatf("%s: word 0x%03h reads 0x%08h, expected 0x%08h", what, word,
                                    data & mask, value & mask));
    endtask

    // Reset of the victim by its own reset pin, with the clock kept running
    // With now set, the caller is at a falling edge and the reset starts there
    task hold_reset(int cycles, bit now = 0);
      if (!now) @(negedge clk);
      gate_clocks = 0;
      tile_active[victim] = 0;
      victim_in_reset = 1;
      victim_reset_edge = cycle;
      repeat (cycles) @(negedge clk);
    endtask

    task end_reset();
      tile_active[victim] = 1;
      gate_clocks = 1;
      victim_in_reset = 0;
      victim_first_cycle = cycle;
    endtask

    task program_victim();
      logic [31:0] credits = 0;
      env.apb_write(victim, RegPosition, 32'(env.tile_x(victim)) | 32'(env.tile_y(victim)) << 8);
      env.apb_write(victim, RegSize, 32'(width - 1) | 32'(height - 1) << 8);
      for (int p = 0; p < NumTorus; p++) credits |= 32'(link_credits[victim][p]) << (4 * p);
      env.apb_write(victim, RegCredits, credits);
      for (int w = 0; w < TableWords; w++) begin
        logic [31:0] word = 0;
        for (int k = 0; k < 4; k++) word |= 32'(table_mask[victim][4*w+k]) << (8 * k);
        env.apb_write(victim, RegTable + w, word);
      end
      env.wait_apb();
    endtask

    // Spikes that go all the way round a ring and on until the second dateline
    // crossing is removed, with a delivery at every stop, so that every link
    // carries both VCs (VC1 only on a dateline link)
    function void ring_trees(int first);
      int tree = first;
      for (int y = 0; y < height && width > 1; y++) begin
        for (int direction = East; direction <= West; direction++) begin
          for (int x = 0; x < width; x++) begin
            env.set_mask(x, y, tree, (1 << direction) | (1 << Local));
            env.add_user(env.tile_of(x, y), tree);
          end
          tree++;
        end
      end
      for (int x = 0; x < width && height > 1; x++) begin
        for (int direction = North; direction <= South; direction++) begin
          for (int y = 0; y < height; y++) begin
            env.set_mask(x, y, tree, (1 << direction) | (1 << Local));
            env.add_user(env.tile_of(x, y), tree);
          end
          tree++;
        end
      end
    endfunction

    function void ring_spikes(int step, int per_tree);
      foreach (tiles[i]) begin
        int t = tiles[i];
        foreach (tree_users[t][j])
          if (tree_users[t][j] >= 32) env.add_spikes(t, step, tree_users[t][j], per_tree);
      end
    endfunction

    // Holds the ejection of every tile of one colour of the checkerboard for a
    // while. Spikes then wait at the far end of every link toward those tiles,
    // so each VC of those links fills up even when a link with one credit
    // upstream paces its spikes, as the dateline link does for VC1.
    task hold_colour(int colour, int cycles);
      foreach (tiles[i])
        if ((env.tile_x(tiles[i]) + env.tile_y(tiles[i])) % 2 == colour) knob_stall[tiles[i]] = 1;
      hold_until_full(cycles);
      foreach (tiles[i]) knob_stall[tiles[i]] = 0;
    endtask

    // Holds the ejection of the tiles on one diagonal (x - y equal to shift
    // modulo the longer side), which is at most one tile of every ring. The
    // checkerboard also holds a tile between the victim and some links, so
    // those links see only one of the spikes that the victim's one-credit
    // outputs pace. Here every tile upstream of a held tile in its ring keeps
    // sending, and over all diagonals every tile is held once.
    task hold_diagonal(int shift, int cycles);
      int side = width > height ? width : height;
      foreach (tiles[i])
        if ((env.tile_x(tiles[i]) - env.tile_y(tiles[i]) + side) % side == shift)
          knob_stall[tiles[i]] = 1;
      hold_until_full(cycles);
      foreach (tiles[i]) knob_stall[tiles[i]] = 0;
    endtask

    // A hold ends early once every link VC that check_full_credits counts has
    // had all its credits out in this step, or once the spike VCs have stood
    // still for two of the longest credit loops after moving in the hold.
    // Nothing changes on them then until the held tiles eject again, so a
    // longer hold adds nothing to that check. Otherwise it lasts the given cycles.
    int held_cycles = 0;
    int still_cycles = 0;

    task hold_until_full(int cycles);
      longint start = cycle;
      held_cycles = 0;
      while (held_cycles < cycles && !all_credits_used() &&
             !(last_spike_activity > start && cycle - last_spike_activity >= still_cycles)) begin
        @(negedge clk);
        held_cycles++;
      end
    endtask

    function bit all_credits_used();
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++) begin
          if (!port_mask[tiles[i]][p]) continue;
          for (int v = 0; v < 2; v++)
            if (!(v == 0 && link_dateline[tiles[i]][p]) &&
                max_outstanding[tiles[i]][p][v] != link_credits[tiles[i]][p])
              return 0;
        end
      return 1;
    endfunction

    function void clear_maxima(bit window);
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++) begin
          max_outstanding[tiles[i]][p] = '{0, 0};
          if (window) window_outstanding[tiles[i]][p] = '{0, 0};
        end
    endfunction

    // Every link and live spike VC must have used all its credits at once, so
    // that a credit lost or gained in the reset and the rejoin shows. One step
    // alone may not load a VC that fully, so a step is only reported and the
    // window of every step after the rejoin is checked.
    function void check_full_credits(string what, bit window);
      int checked = 0;
      int full = 0;
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int p = 0; p < NumTorus; p++) begin
          if (!port_mask[t][p]) continue;
          for (int v = 0; v < 2; v++) begin
            int reached = window ? window_outstanding[t][p][v] : max_outstanding[t][p][v];
            if (v == 0 && link_dateline[t][p]) continue;
            checked++;
            if (reached == link_credits[t][p]) full++;
            else if (window)
              fail(env.link_name(t, p), $sformatf("%s: VC%0d reached %0d of its %0d credits",
                                                  what, v, reached, link_credits[t][p]));
            else
              $display("%s: %s VC%0d reached %0d of its %0d credits", what,
                       env.link_name(t, p), v, reached, link_credits[t][p]);
          end
        end
      end
      if (window)
        $display("%s: %0d of %0d link VCs used all their credits at once", what, full, checked);
      else
        $display("%s: %0d of %0d link VCs used all their credits at once, held %0d cycles", what,
                 full, checked, held_cycles);
    endfunction

    // Credit conservation in a still fabric. Every enabled output must hold
    // exactly its programmed credits on all three VCs with nothing left in its
    // loops, and a disabled one none. A gained credit does not show here,
    // because the counter drops the pulse that would lift it above its
    // programmed value, but that pulse is counted as CREDIT_OVERFLOW, which
    // finish_run compares with the model.
    function void check_idle_credits(string what);
      int checked = 0;
      foreach (tiles[i]) begin
        int t = tiles[i];
        for (int p = 0; p < NumTorus; p++) begin
          int expected = port_mask[t][p] ? link_credits[t][p] : 0;
          for (int v = 0; v < NumVcs; v++) begin
            checked++;
            if (int'(credit_count[t][p][v]) != expected)
              fail(env.link_name(t, p), $sformatf(
                   "%s: VC%0d credit counter holds %0d in a still fabric, expected %0d", what, v,
                   credit_count[t][p][v], expected));
            if (port_mask[t][p] && link_outstanding[t][p][v] != 0)
              fail(env.link_name(t, p), $sformatf("%s: %0d VC%0d flits still in the credit loop",
                                                  what, link_outstanding[t][p][v], v));
          end
        end
      end
      $display("%s: %0d output VC credit counters checked in a still fabric", what, checked);
    endfunction

    // A kind of management flit named in waive (bit 0 requests for the victim,
    // 1 requests through it, 2 responses for it, 3 responses through it) is
    // not waited for at the reset
    task run(string name, int run_width, int run_height, int victim_x, int victim_y,
             bit with_vc2 = 0, int waive = 0);
      int step_reset = 2;
      int diagonals = run_width > run_height ? run_width : run_height;
      int last_step = step_reset + 3 + diagonals;
      longint start;
      int rings[$];
      int kinds[4];
      int held_there = 0;
      int later_spikes;
      env.prepare_run(run_width, run_height);
      watchdog_cycles = cycle + 400000;
      victim = env.tile_of(victim_x, victim_y);
      predict_down = -1;
      victim_in_reset = 0;
      victim_reset_edge = -1;
      victim_first_cycle = -1;
      rings_off = 0;
      copies.delete();
      held_copies = 0;
      held_deliveries = 0;
      lost_in_reset = 0;
      dead_arrivals = 0;
      dead_tokens = 0;
      first_cycle_arrivals = 0;
      credits_ignored = 0;
      sent_at_reset_edge = 0;
      discarded_copies = 0;
      removed_branches = 0;
      withdrawn = 0;
      vc2_on = with_vc2;
      vc2_reset_state();
      foreach (waived_kind[k]) waived_kind[k] = waive[k];
      foreach (tiles[i]) begin
        int t = tiles[i];
        flight_restart[t] = -1;
        for (int p = 0; p < NumTorus; p++) begin
          wires[t][p].delete();
          credits_on_wire[t][p] = 0;
          link_flit_delay[t][p] = pick(6, 12);
          link_credit_delay[t][p] = pick(6, 12);
          link_credits[t][p] = pick(1, 2);
        end
        full_mask[t] = port_mask[t];
        rejoin_mask[t] = port_mask[t] & (env.tile_y(t) == victim_y ? 'hC : 'hF) &
            (env.tile_x(t) == victim_x ? 'h3 : 'hF);
        if (rejoin_mask[t] != port_mask[t]) rings.push_back(t);
      end

      // One or two credits on loops of 17 cycles and more, so that a VC stops for
      // good when it loses its only credit, and a VC with two reaches both as
      // soon as two spikes are sent within a loop. The victim's wires are longer
      // still, so that spikes and credits are on them when it is reset.
      for (int p = 0; p < NumTorus; p++) begin
        int other = neighbour_of[victim][p];
        link_flit_delay[victim][p] = pick(8, 14);
        link_credit_delay[victim][p] = pick(8, 14);
        link_flit_delay[other][opposite(p)] = pick(8, 14);
        link_credit_delay[other][opposite(p)] = pick(8, 14);
      end

      // With management traffic the victim's wires are longer again, so that
      // management flits spend long on them. The links into it have two
      // credits, so that a request and a response for it fit on one wire, and
      // its outputs have one, so that flits through it wait inside it.
      if (vc2_on)
        for (int p = 0; p < NumTorus; p++) begin
          int other = neighbour_of[victim][p];
          link_flit_delay[victim][p] = pick(40, 60);
          link_credit_delay[victim][p] = pick(40, 60);
          link_flit_delay[other][opposite(p)] = pick(40, 60);
          link_credit_delay[other][opposite(p)] = pick(40, 60);
          link_credits[victim][p] = 1;
          link_credits[other][opposite(p)] = 2;
        end

      // Random legal trees, and ring trees that load every link on both VCs
      for (int tree = 0; tree < 16; tree++) env.legal_tree(tree, tiles[pick(0, tiles.size() - 1)]);
      ring_trees(32);
      env.random_spikes(0, step_reset, 3, 0);
      env.random_spikes(step_reset, 1, 8, 0);
      // With management traffic the reset waits for more coincidences, so
      // step 2 carries more ring spikes and lasts longer. A ring of two has
      // half the spikes per link of a ring of four, and its management flits
      // for the victim met only outside the spike traffic of 20 per tree in
      // one run, so the small tori get four times as many.
      ring_spikes(step_reset, !vc2_on ? 10 : tiles.size() <= 4 ? 80 : 20);
      // With management traffic every ring through the victim is paced by its
      // one-credit outputs on long wires, so the steps after the reset carry
      // three ring spikes per tree instead of six to keep the run short
      later_spikes = vc2_on ? 3 : 6;
      for (int step = step_reset + 1; step <= last_step; step++) begin
        env.random_spikes(step, 1, 3, 0);
        ring_spikes(step, later_spikes);
      end

      foreach (tiles[i]) begin
        knob_gap[tiles[i]] = 0;
        knob_ready[tiles[i]] = 50;
      end
      still_cycles = 0;
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++)
          if (2 * (link_flit_delay[tiles[i]][p] + link_credit_delay[tiles[i]][p] + 5) > still_cycles)
            still_cycles = 2 * (link_flit_delay[tiles[i]][p] + link_credit_delay[tiles[i]][p] + 5);
      env.bring_up();
      flight_on = 1;
      if (vc2_on) begin
        vc2_plan();
        vc2_init_words(-1);
        vc2_start(1);
      end
      env.run_steps_all(0, step_reset + 1);

      // Step 2 fills the links. The victim goes down once its core is in step 2
      // and every one of its links is busy both ways. With management traffic,
      // it must also hold a management flit, and requests and responses for it
      // and through it must be on its wires or inside it.
      start = cycle;
      seen_loops = 0;
      seen_wires = 0;
      seen_both = 0;
      seen_vc2 = 0;
      foreach (seen_kind[k]) seen_kind[k] = 0;
      foreach (seen_mask[m]) seen_mask[m] = 0;
      while (cycle - start < 30000) begin
        bit spikes_ready;
        bit vc2_ready;
        @(negedge clk);
        if (tokens_taken[victim] < step_reset) continue;
        spikes_ready = in_flight_everywhere();
        vc2_ready = !vc2_on || vc2_at_victim(kinds, held_there);
        if (spikes_ready && vc2_ready) break;
      end
      if (tokens_taken[victim] < step_reset || !in_flight_everywhere() ||
          (vc2_on && !vc2_at_victim(kinds, held_there))) begin
        env.dump_state();
        if (vc2_on) begin
          $display("%s: management kinds at the victim seen in %0d, %0d, %0d, %0d cycles, one inside it in %0d",
                   name, seen_kind[0], seen_kind[1], seen_kind[2], seen_kind[3], seen_kind[4]);
          foreach (seen_mask[m])
            if (seen_mask[m] != 0) $display("  kinds 0x%02h in %0d cycles", m, seen_mask[m]);
        end
        fail(name, $sformatf(
             "no cycle of step 2 had traffic in flight on every link of the victim (all loops busy in %0d cycles, all wires in %0d, both VCs and credits in %0d, management flits in %0d)",
             seen_loops, seen_wires, seen_both, seen_vc2));
        return;
      end
      $display("%s: %s reset in cycle %0d, %0d cycles after the search began, with on its wires:",
               name, where(victim), cycle, cycle - start);
      show_wires();
      if (vc2_on)
        $display("%s: management flits at the victim: %0d inside it, requests for it %0d, through it %0d, responses for it %0d, through it %0d",
                 name, held_there, kinds[0], kinds[1], kinds[2], kinds[3]);

      // Reset while everything moves. What the victim drives in this cycle still
      // leaves, so the copies it holds are counted from the next negative edge.
      // Software starts no remote access from now on.
      if (vc2_on) driver_stop = 1;
      hold_reset(1, vc2_on);
      victim_down();
      flight_restart[victim] = step_reset + 1;
      repeat (3) @(negedge clk);

      // End the reset so that a spike arrives in the first cycle after it
      begin
        longint due = -1;
        start = cycle;
        while (due < 0 && cycle - start < 100) begin
          foreach (tiles[i])
            for (int p = 0; p < NumTorus; p++)
              if (neighbour_of[tiles[i]][p] == victim)
                foreach (wires[tiles[i]][p][j])
                  if (wires[tiles[i]][p][j].due >= cycle &&
                      (due < 0 || wires[tiles[i]][p][j].due < due))
                    due = wires[tiles[i]][p][j].due;
          if (due < 0) @(negedge clk);
        end
        while (due >= 0 && cycle < due) @(negedge clk);
        victim_up();
        end_reset();
        $display("%s: reset held %0d cycles, first cycle after it is %0d, %0d flits sent at the first reset edge",
                 name, victim_first_cycle - victim_reset_edge, victim_first_cycle,
                 sent_at_reset_edge);
      end
      foreach (tiles[i]) knob_ready[tiles[i]] = 100;

      // The neighbours run on until nothing moves. Every copy left waits for an
      // output whose credits the victim took with it.
      settle("the reset", 60, 20000);
      if (first_cycle_arrivals == 0)
        fail(name, "no spike arrived at the victim in the first cycle after its reset");
      $display("%s: lost in the victim %0d copies (%0d of them not yet ejected), %0d arrivals lost in reset, %0d dropped at its disabled ports (%0d in the first cycle) and %0d tokens, %0d credit pulses ignored",
               name, held_copies, held_deliveries, lost_in_reset, dead_arrivals,
               first_cycle_arrivals, dead_tokens, credits_ignored);

      // Rejoin, step 1 for management: every remote access ends, by its
      // response or by its timeout
      if (vc2_on) begin
        vc2_stop(name, RemoteTimeout + 3000);
        settle("the remote accesses ended", 60, 20000);
        vc2_summary(name, 1);
        $display("%s: management flits lost in the victim %0d, arriving in its reset %0d, dropped at its disabled ports %0d, still held %0d",
                 name, vc2_lost_in_victim, vc2_lost_in_reset, vc2_dead, vc2_held_count());
      end

      // Rejoin, step 2: the rows and columns of the victim disable their ring ports
      @(negedge clk);
      rings_disabled();
      foreach (rings[i]) env.apb_write(rings[i], RegPortEnable, 32'(rejoin_mask[rings[i]]));
      env.wait_apb();
      $display("%s: ring ports disabled on %0d tiles in cycle %0d: %0d copies discarded, %0d waiting branches removed",
               name, rings.size(), cycle, discarded_copies, removed_branches);

      // Every other tile now releases step 2 with the spikes the model still expects
      foreach (tiles[i])
        if (tiles[i] != victim) env.wait_releases(tiles[i], step_reset + 1, 20000, "rings disabled");
      settle("the ring ports were disabled", 60, 20000);
      if (copies.num() != 0)
        fail(name, $sformatf("%0d copies still in the fabric after step 2", copies.num()));
      if (vc2_on && vc2_held_count() != 0)
        fail(name, $sformatf("%0d management flits still in the fabric after step 2",
                             vc2_held_count()));
      if (releases_seen[victim] > step_reset)
        fail(where(victim), "released step 2 after its reset");
      for (int s = 0; s <= step_reset; s++)
        if (fa_ref_pending(victim_x, victim_y, s) != 0)
          fail(where(victim), $sformatf("model still expects %0d spikes of step %0d",
                                        fa_ref_pending(victim_x, victim_y, s), s));
      $display("%s: %0d deliveries lost by the reset and the rejoin", name, withdrawn);
      check_counters("after the rings were disabled");
      check_idle_credits("after the rings were disabled");
      if (vc2_on) begin
        $display("%s: management flits removed from waiting %0d, discarded from disabled inputs %0d, undeliverable %0d, stray responses %0d",
                 name, vc2_removed, vc2_discarded, vc2_undeliverable, vc2_stray);
        vc2_check_words("after the drain", 0);
        vc2_check_tags("after the drain", 0);
      end

      // Steps 3 and 4: reset and program the victim, parity of step 3, enable
      hold_reset(4);
      victim_down();
      victim_up();
      end_reset();
      expect_word(victim, RegPortEnable, 0, 'hF, "after reset");
      expect_word(victim, RegFlush, 'h4, 'h01FF_000F, "after reset");
      program_victim();
      env.apb_write(victim, RegFlush, 32'((step_reset + 1) % 2));
      env.wait_apb();
      expect_word(victim, RegFlush, 32'((step_reset + 1) % 2) * 'h9 | 'h4, 'hF, "parity written");

      foreach (rings[i]) begin
        int t = rings[i];
        for (int p = 0; p < NumTorus; p++) begin
          if (rejoin_mask[t][p] || !link_enabled[t][p]) continue;
          for (int v = 0; v < 2; v++)
            if (link_tokens[t][p][v] > step_reset + 1)
              fail(env.link_name(t, p), $sformatf("%0d VC%0d tokens sent before the rejoin",
                                                  link_tokens[t][p][v], v));
          link_tokens[t][p] = '{step_reset + 1, step_reset + 1};
          for (int v = 0; v < NumVcs; v++) link_outstanding[t][p][v] = 0;
        end
      end
      rings_off = 0;
      foreach (tiles[i]) port_mask[tiles[i]] = full_mask[tiles[i]];
      foreach (rings[i]) env.apb_write(rings[i], RegPortEnable, 32'(port_mask[rings[i]]));
      env.apb_write(victim, RegPortEnable, 32'(port_mask[victim]));
      env.wait_apb();
      foreach (tiles[i])
        fa_ref_set_port_enable(env.tile_x(tiles[i]), env.tile_y(tiles[i]), port_mask[tiles[i]]);
      env.apb_write(victim, RegCtrl, 1);
      env.wait_apb();
      $display("%s: %s enabled again in cycle %0d", name, where(victim), cycle);
      delivery_cache.delete();
      releases_seen[victim] = step_reset + 1;
      tokens_taken[victim] = step_reset + 1;
      hold_pending[victim] = 0;

      // The victim's core lost its plan in the reset, so its ring spikes are
      // planned again. On a ring of two they are the only spikes on VC0 of
      // its outputs that are not dateline links.
      for (int step = step_reset + 1; step <= last_step; step++)
        foreach (tree_users[victim][j])
          if (tree_users[victim][j] >= 32)
            env.add_spikes(victim, step, tree_users[victim][j], later_spikes);

      // Remote accesses from every tile again, the victim's words known anew
      if (vc2_on) begin
        vc2_init_words(victim);
        foreach (tiles[i]) for (int p = 0; p < NumTorus; p++) vc2_max[tiles[i]][p] = 0;
        vc2_start(2);
      end

      // Step 5: steps 3 and 4 under back-pressure, an idle spell, then step 5
      foreach (tiles[i]) knob_ready[tiles[i]] = 30;
      clear_maxima(1);
      env.run_steps_all(step_reset + 1, 2);
      hold_colour(0, 600);
      env.wait_cores();
      check_full_credits("steps 3 and 4", 0);
      foreach (tiles[i]) knob_ready[tiles[i]] = 100;
      if (vc2_on) vc2_stop("steps 3 and 4", RemoteTimeout + 3000);
      settle("steps 3 and 4", 200, 5000);
      foreach (tiles[i])
        for (int p = 0; p < NumTorus; p++)
          if (!link_quiet[tiles[i]][p])
            fail(env.link_name(tiles[i], p), "credits still out after the idle spell");
      check_idle_credits("after steps 3 and 4");
      foreach (tiles[i]) knob_ready[tiles[i]] = 30;
      clear_maxima(0);
      if (vc2_on) vc2_start(2);
      env.run_steps_all(step_reset + 3, 1);
      hold_colour(1, 600);
      env.wait_cores();
      check_full_credits("step 5", 0);
      if (vc2_on) vc2_stop("step 5", RemoteTimeout + 3000);

      // Steps 6 on: one diagonal held per step
      for (int shift = 0; shift < diagonals; shift++) begin
        int step = step_reset + 4 + shift;
        clear_maxima(0);
        env.run_steps_all(step, 1);
        hold_diagonal(shift, 600);
        env.wait_cores();
        check_full_credits($sformatf("step %0d", step), 0);
      end
      check_full_credits($sformatf("steps %0d to %0d", step_reset + 1, last_step), 1);
      foreach (tiles[i]) knob_ready[tiles[i]] = 100;
      env.finish_run(last_step + 1);
      check_idle_credits("at the end");
      if (vc2_on) begin
        if (vc2_held_count() != 0)
          fail(name, $sformatf("%0d management flits still in the fabric at the end",
                               vc2_held_count()));
        vc2_summary({name, " after the rejoin"}, 2);
        vc2_report_credits({name, " after the rejoin"});
        vc2_check_words("at the end", 1);
        vc2_check_tags("at the end", 1);
      end
      flight_on = 0;
      vc2_on = 0;
    endtask

    task run_ring2(bit with_vc2 = 0);
      string name = with_vc2 ? "reset_in_flight_vc2_ring2" : "reset_in_flight_ring2";
      int only = -1;
      void'($value$plusargs("run=%d", only));
      if (only < 0 || only == 0) run({name, " 2x1"}, 2, 1, 1, 0, with_vc2);
      // In the 2x2 torus the four kinds of management flit were never at the
      // victim together in the search, so its reset does not wait for a
      // response for the victim. The 2x1 run has those at its reset.
      if (only < 0 || only == 1) run({name, " 2x2"}, 2, 2, 0, 1, with_vc2, 'b0100);
    endtask

  endclass

  reset_flight_env flight = new;

  always @(posedge clk) if (flight_on) flight.observe_links();
  always @(negedge clk) if (flight_on) flight.fix_injections();

  // Local ports of every tile, and the restart of a core whose router was reset
  for (genvar gy = 0; gy < MaxHeight; gy++) begin : flight_row
    for (genvar gx = 0; gx < MaxWidth; gx++) begin : flight_col
      always @(posedge clk) begin
        if (flight_on && row[gy].col[gx].tile.tile_rst_n)
          flight.observe_local(gy * MaxWidth + gx,
                               row[gy].col[gx].tile.inj_tvalid && row[gy].col[gx].tile.inj_tready,
                               row[gy].col[gx].tile.inj_tdata,
                               row[gy].col[gx].tile.ej_tvalid && row[gy].col[gx].tile.ej_tready,
                               row[gy].col[gx].tile.ej_tdata);
      end
      always @(negedge clk) begin
        if (flight_restart[gy*MaxWidth+gx] >= 0 && !row[gy].col[gx].tile.tile_rst_n) begin
          row[gy].col[gx].tile.core.plan.delete();
          row[gy].col[gx].tile.core.restart(flight_restart[gy*MaxWidth+gx]);
          flight_restart[gy*MaxWidth+gx] = -1;
        end
      end
    end
  end
