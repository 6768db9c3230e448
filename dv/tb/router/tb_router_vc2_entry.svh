// VC2 entry at outputs with one credit while spikes keep every spike VC busy

localparam int EntryWordBase = RegTable + 'h30;
localparam int EntryTree = 70;
localparam int EntryLoadedCycles = 6000;

// The peers return credits 6 cycles after the flit, as a neighbour whose
// outputs are busy would. With one credit a VC that sends again as soon as its
// credit is back has it out in d of every d + 3 cycles, which is exactly 50%
// with the idle return of 3, so busy VCs could not pass the 50% check there.
localparam int EntryCreditDelay = 6;

typedef struct {
  flit_t flit;
  int    source;
} entry_due_t;

entry_due_t entry_due[4][$];
bit entry_stop = 0;
bit entry_loaded = 0;
int entry_reads_out = 0;
int entry_transit_out = 0;
int entry_local_tag = -1;
logic [31:0] entry_remote_word[int];
logic [31:0] entry_table[8];

// Mark state of every output, as in the torus bench
bit entry_mark[4];
bit entry_mark_known[4];
bit entry_asking[4];
bit entry_mark_moved[4];
bit entry_ask_unsure[4];
bit entry_owed[4];
longint entry_owed_since[4];
int entry_handoffs = 0;
int entry_handoffs_loaded = 0;
int entry_serves = 0;
int entry_sent[4];
int entry_outstanding[4][2];
longint entry_credit_out[4][2];
longint entry_loaded_cycles = 0;

// Input at which a management flit from (from_x, from_y) reaches this tile,
// -1 when its route does not end here
function automatic int entry_arrival(int from_x, int from_y);
  int x = from_x;
  int y = from_y;
  int port = Local;
  for (int hops = 0; hops < width + height; hops++) begin
    int dx = (pos_x - x + width) % width;
    int dy = (pos_y - y + height) % height;
    if (dx != 0) port = 2 * dx <= width ? East : West;
    else if (dy != 0) port = 2 * dy <= height ? North : South;
    else return hops == 0 ? -1 : opposite(port);
    case (port)
      East: x = (x + 1) % width;
      West: x = (x + width - 1) % width;
      North: y = (y + 1) % height;
      default: y = (y + height - 1) % height;
    endcase
  end
  return -1;
endfunction

function automatic flit_t entry_key(flit_t flit);
  if (ftype(flit) == TypeRead) flit[1:0] = '0;
  return flit;
endfunction

function automatic void entry_expect(int port, flit_t flit, int source);
  entry_due[port].push_back('{flit: flit, source: source});
endfunction

// A VC2 flit left: it must be due there, and after the older flits of its input
function automatic void entry_departed(int port, flit_t flit);
  int found = -1;
  foreach (entry_due[port][i])
    if (entry_key(entry_due[port][i].flit) == entry_key(flit)) begin
      found = i;
      break;
    end
  if (found < 0) begin
    fail("vc2_entry", $sformatf("unexpected VC2 flit 0x%016h on the %s output", flit,
                                port_name(port)));
    return;
  end
  for (int i = 0; i < found; i++)
    if (entry_due[port][i].source == entry_due[port][found].source &&
        entry_due[port][i].source != Local)
      fail("vc2_entry", $sformatf("VC2 flit 0x%016h from %s left %s ahead of 0x%016h", flit,
                                  port_name(entry_due[port][found].source), port_name(port),
                                  entry_due[port][i].flit));
  if (entry_due[port][found].source == Local && ftype(flit) == TypeRead)
    entry_local_tag = int'(flit[1:0]);
  if (entry_due[port][found].source == Local && ftype(flit) >= TypeResponse) entry_reads_out--;
  if (entry_due[port][found].source == West) entry_transit_out--;
  entry_due[port].delete(found);
endfunction

// One cycle of the mark rules at an output whose only VC2 credit is the mark
// and whose VC2 flits all enter the ring. The serve, the request and the
// departure are registered outputs and the acknowledgement an input, so a
// serve up to two cycles after an acknowledgement, and a request in the cycle
// of a serve, are taken either way.
function automatic void entry_mark_cycle(int p, bit depart, bit serve, bit ask, bit ack,
                                         bit bubble);
  string name = port_name(p);
  if (ack) begin
    if (!entry_asking[p]) fail(name, "mark acknowledgement with no request out");
    if (entry_ask_unsure[p]) begin
      entry_mark_known[p] = 0;
      entry_owed[p] = 0;
    end else if (!entry_mark_moved[p]) begin
      if (entry_mark_known[p] && entry_mark[p]) begin
        entry_owed[p] = 1;
        entry_owed_since[p] = cycle;
      end
      entry_mark[p] = 0;
    end
    entry_asking[p] = 0;
    entry_mark_moved[p] = 0;
    entry_ask_unsure[p] = 0;
  end
  if (bubble) begin
    entry_mark[p] = 1;
    entry_mark_known[p] = 1;
    if (entry_asking[p]) entry_mark_moved[p] = 1;
  end
  if (depart) begin
    if (entry_mark_known[p] && entry_mark[p])
      fail(name, "an entering VC2 flit left on the ring's critical bubble");
    if (serve) fail(name, "a mark request served in the cycle the only VC2 credit left");
    if (entry_owed[p]) begin
      entry_handoffs++;
      if (entry_loaded) entry_handoffs_loaded++;
    end
    entry_mark[p] = 0;
    entry_mark_known[p] = 1;
    entry_owed[p] = 0;
  end
  if (serve) begin
    entry_serves++;
    if (entry_owed[p] && cycle - entry_owed_since[p] > 2)
      fail(name, $sformatf(
           "the credit freed by the mark handoff in cycle %0d served a request before the waiting flit left",
           entry_owed_since[p]));
    entry_owed[p] = 0;
    entry_mark[p] = 1;
    entry_mark_known[p] = 1;
    if (entry_asking[p]) entry_mark_moved[p] = 1;
  end
  if (ask) begin
    if (entry_asking[p]) fail(name, "second mark request while one is out");
    entry_asking[p] = 1;
    entry_mark_moved[p] = 0;
    entry_ask_unsure[p] = serve;
  end
endfunction

task automatic entry_monitor();
  forever begin
    @(posedge clk);
    for (int p = 0; p < 4; p++) begin
      bit depart = out_valid[p] && out_vc[p] == 2;
      entry_mark_cycle(p, depart, out_mark_ack[p], in_mark_req[opposite(p)],
                       in_mark_ack[opposite(p)], out_credit[p][2] && out_bubble[p]);
      if (depart) begin
        entry_sent[p]++;
        entry_departed(p, out_flit[p]);
      end
      for (int v = 0; v < 2; v++) begin
        if (out_valid[p] && out_vc[p] == v) entry_outstanding[p][v]++;
        if (out_credit[p][v]) entry_outstanding[p][v]--;
        if (entry_loaded && entry_outstanding[p][v] >= router_credits[p])
          entry_credit_out[p][v]++;
      end
    end
    if (entry_loaded) entry_loaded_cycles++;
  end
endtask

// The downstream peer asks for the mark some cycles after each
// acknowledgement from the upstream peer, as the next output of the ring does
// when it has a flit to enter and the mark has just reached it
task automatic entry_asker(int upstream, int downstream, int delay_max);
  forever begin
    bit asked;
    bit next;
    @(negedge clk);
    if (!in_mark_ack[upstream]) continue;
    repeat (pick(0, delay_max)) @(negedge clk);
    `GET_PEER(downstream, asked, rx_mark_asked)
    `GET_PEER(downstream, next, rx_mark_ask_next)
    if (!asked && !next) `ON_PEER(downstream, ask_mark())
  end
endtask

task automatic entry_remote_wait(string what, output logic [31:0] status);
  longint start = cycle;
  do begin
    apb.read_word(RegRemoteStatus, status);
    if (cycle - start > 20000) begin
      fail("vc2_entry", $sformatf("%s: REMOTE_STATUS still busy (0x%02h) after %0d cycles", what,
                                  status[7:0], cycle - start));
      return;
    end
  end while (status[0]);
endtask

// Remote writes and reads from this tile, answered by the test for the far tile
task automatic entry_local_driver();
  int others[$];
  for (int x = 0; x < width; x++)
    for (int y = 0; y < height; y++) if (x != pos_x || y != pos_y) others.push_back(y * 16 + x);
  while (!entry_stop) begin
    int dest = others[pick(0, others.size() - 1)];
    int dest_x = dest % 16;
    int dest_y = dest / 16;
    int port = mgmt_hop(dest_x, dest_y);
    int back = entry_arrival(dest_x, dest_y);
    logic [31:0] data = ($urandom & 32'h1F1F_1F1F) | 32'h8080_8080;
    logic [31:0] status;
    logic [31:0] rdata;
    string what = $sformatf("remote access to (%0d,%0d)", dest_x, dest_y);
    int waited = 0;

    apb.write_word(RegRemoteDest, 32'(dest_y << 8 | dest_x));
    apb.write_word(RegRemoteAddr, EntryWordBase);
    apb.write_word(RegRemoteWdata, data);
    entry_expect(port, make_mgmt(TypeWrite, dest_x, dest_y, EntryWordBase, 0, data), Local);
    apb.write_word(RegRemoteCmd, 1);
    entry_remote_wait(what, status);
    if (status[3:0] != 4'b0010)
      fail("vc2_entry", $sformatf("%s: write ends with status 0x%02h", what, status[7:0]));
    entry_remote_word[dest] = data & 32'h1F1F_1F1F;

    entry_local_tag = -1;
    entry_expect(port, make_read(dest_x, dest_y, EntryWordBase, pos_x, pos_y, 0), Local);
    apb.write_word(RegRemoteCmd, 2);
    while (entry_local_tag < 0 && waited++ < 20000) @(posedge clk);
    if (entry_local_tag < 0) begin
      fail("vc2_entry", $sformatf("%s: the read never left %s", what, port_name(port)));
      return;
    end
    repeat (pick(2, 20)) @(posedge clk);
    `ON_PEER(back, send(2, make_mgmt(TypeResponse + entry_local_tag, pos_x, pos_y, EntryWordBase,
                                     0, entry_remote_word[dest])))
    entry_remote_wait(what, status);
    apb.read_word(RegRemoteRdata, rdata);
    if (status[3:0] != 4'b0010 || rdata != entry_remote_word[dest])
      fail("vc2_entry", $sformatf("%s: read ends with status 0x%02h and data 0x%08h, expected 0x02 and 0x%08h",
                                  what, status[7:0], rdata, entry_remote_word[dest]));
  end
endtask

// Reads of this tile from the other tiles, at most three in flight
task automatic entry_read_driver();
  int tag = 0;
  while (!entry_stop) begin
    int from_x;
    int from_y;
    int port;
    int word = pick(0, 8);
    int addr = word == 8 ? RegId : EntryWordBase + 8 + word;
    logic [31:0] value = word == 8 ? IdValue : entry_table[word];
    while (entry_reads_out >= 3) @(posedge clk);
    do begin
      from_x = pick(0, width - 1);
      from_y = pick(0, height - 1);
      port = entry_arrival(from_x, from_y);
    end while (port < 0);
    entry_expect(mgmt_hop(from_x, from_y),
                 make_mgmt(TypeResponse + tag, from_x, from_y, addr, 0, value), Local);
    entry_reads_out++;
    `ON_PEER(port, send(2, make_read(pos_x, pos_y, addr, from_x, from_y, tag)))
    tag = (tag + 1) % 4;
    repeat (pick(0, 20)) @(posedge clk);
  end
endtask

// Writes from the west neighbour that turn into the y ring here
task automatic entry_transit_driver();
  while (!entry_stop) begin
    int dest_y = chance(50) ? (pos_y + 1) % height : (pos_y + height - 1) % height;
    flit_t flit = make_mgmt(TypeWrite, pos_x, dest_y, EntryWordBase, 0,
                            ($urandom & 32'h1F1F_1F1F) | 32'h8080_8080);
    while (entry_transit_out >= 2) @(posedge clk);
    entry_expect(mgmt_hop(pos_x, dest_y), flit, West);
    entry_transit_out++;
    `ON_PEER(West, send(2, flit))
    repeat (pick(0, 20)) @(posedge clk);
  end
endtask

// Every stream that feeds a checked channel on its own still has spikes
function automatic bit entry_spikes_left();
  int left;
  if (core.beats.size() < 4) return 0;
  `GET_PEER(South, left, tx_queue_1.size())
  if (left < 4) return 0;
  `GET_PEER(North, left, tx_queue_1.size())
  if (left < 4) return 0;
  `GET_PEER(West, left, tx_queue_0.size())
  if (left < 4) return 0;
  `GET_PEER(South, left, tx_queue_0.size())
  if (left < 4) return 0;
  `GET_PEER(North, left, tx_queue_0.size())
  return left >= 4;
endfunction

// Router (1,1) of a 2 by 3 torus: the x rings have 2 tiles and the y rings 3.
// Management flits never go straight in such rings, so every VC2 flit enters
// a ring, and with one credit per output each needs the mark handed to it.
task automatic test_vc2_entry_saturated();
  // Spike streams by input, VC and output. At (1,1) of this torus the east
  // output is the x dateline, so its VC1 is fed by the core and by west VC0
  // spikes going straight. A VC1 spike can only go straight on VC1, so north
  // VC1 is fed by south VC1 spikes alone and south VC1 by north VC1 spikes.
  // Every checked channel therefore gets a stream of its own, and the counts
  // give each stream about the spikes that its share of the output takes in
  // the loaded cycles.
  int stream_port[8] = '{South, North, West, South, North, East, West, Local};
  int stream_vc[8] = '{1, 1, 0, 0, 0, 1, 1, 0};
  int stream_outs[8][4] = '{
      '{North, North, North, North},
      '{South, South, South, South},
      '{East, East, East, East},
      '{North, North, North, Local},
      '{South, South, South, Local},
      '{West, North, South, Local},
      '{North, South, North, South},
      '{East, West, North, South}
  };
  int stream_percent[8] = '{100, 100, 100, 70, 70, 100, 80, 150};
  int step = step_now;
  real lowest = 100.0;
  string lowest_name = "";

  reset_plan();
  for (int out = 0; out < 5; out++) set_entry(EntryTree + out, 1 << out);
  router_credits = '{1, 1, 1, 1};
  configure(2, 3, 1, 1, 'hF);
  if (!dateline_out(East, 1, 1, 2, 3) || !dateline_in(East, 1, 1, 2, 3))
    fail("tb", "the east link of (1,1) is not the x dateline");
  for (int p = 0; p < 4; p++) set_credit_delay(p, EntryCreditDelay, EntryCreditDelay);
  core.ready_percent = 100;
  core.max_gap = 0;
  for (int w = 0; w < 8; w++) begin
    entry_table[w] = $urandom & 32'h1F1F_1F1F;
    apb.write_word(EntryWordBase + 8 + w, entry_table[w]);
  end
  apb.write_word(RegRemoteTimeout, 0);

  foreach (stream_port[k]) begin
    int count = EntryLoadedCycles * stream_percent[k] / (100 * (EntryCreditDelay + 3));
    for (int i = 0; i < count; i++) begin
      int out = stream_outs[k][pick(0, 3)];
      if (stream_port[k] == Local) void'(core_spike(step, EntryTree + out));
      else void'(peer_spike(stream_port[k], stream_vc[k], step, EntryTree + out));
    end
  end

  for (int p = 0; p < 4; p++) begin
    entry_mark[p] = dateline_out(p, pos_x, pos_y, width, height);
    entry_mark_known[p] = 1;
    entry_asking[p] = 0;
    entry_mark_moved[p] = 0;
    entry_ask_unsure[p] = 0;
    entry_owed[p] = 0;
    entry_sent[p] = 0;
    entry_outstanding[p] = '{0, 0};
    entry_credit_out[p] = '{0, 0};
    entry_due[p].delete();
  end
  fork
    entry_monitor();
    entry_asker(West, East, 6);
    entry_asker(South, North, 8);
    entry_asker(North, South, 8);
  join_none

  fork
    run_steps(step, 1);
    begin
      repeat (100) @(posedge clk);
      entry_loaded = 1;
      while (entry_spikes_left()) @(posedge clk);
      entry_loaded = 0;
      entry_stop = 1;
    end
    begin
      seed_branch();
      entry_local_driver();
    end
    begin
      seed_branch();
      entry_read_driver();
    end
    begin
      seed_branch();
      entry_transit_driver();
    end
  join
  step_now++;

  for (int p = 0; p < 4; p++) begin
    for (int wait_cycles = 0; entry_due[p].size() != 0 && wait_cycles < 2000; wait_cycles++)
      @(posedge clk);
    foreach (entry_due[p][i])
      fail("vc2_entry", $sformatf("VC2 flit 0x%016h never left the %s output", entry_due[p][i].flit,
                                  port_name(p)));
  end
  for (int p = 0; p < 4; p++)
    for (int v = 0; v < 2; v++) begin
      real share;
      if (v == 0 && dateline_out(p, pos_x, pos_y, width, height)) continue;
      share = 100.0 * real'(entry_credit_out[p][v]) / real'(entry_loaded_cycles);
      $display("vc2_entry_saturated: %s VC%0d had its credit out in %0.1f%% of the loaded cycles",
               port_name(p), v, share);
      if (p != West && share < lowest) begin
        lowest = share;
        lowest_name = $sformatf("%s VC%0d", port_name(p), v);
      end
    end
  $display("vc2_entry_saturated: %0d cycles loaded, VC2 flits sent east %0d, north %0d, south %0d, west %0d",
           entry_loaded_cycles, entry_sent[East], entry_sent[North], entry_sent[South],
           entry_sent[West]);
  $display("vc2_entry_saturated: %0d handoffs (%0d while loaded), %0d requests served, every spike VC of the outputs with VC2 traffic had its credit out in at least %0.1f%% of the loaded cycles (lowest %s)",
           entry_handoffs, entry_handoffs_loaded, entry_serves, lowest, lowest_name);
  if (lowest < 50.0)
    fail("vc2_entry_saturated", $sformatf("%s had its credit out in only %0.1f%% of the loaded cycles",
                                          lowest_name, lowest));
  if (entry_handoffs_loaded < 200)
    fail("vc2_entry_saturated", $sformatf("only %0d mark handoffs under load, expected at least 200",
                                          entry_handoffs_loaded));
  final_checks();
endtask
