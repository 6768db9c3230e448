// Unit testbench of the route unit and its table, one instance per input port

module tb_route_unit;
  import fa_pkg::*;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Design under test
  cfg_t           cfg;
  fa_route_if     route     [NumPorts] ();
  fa_table_if     table_port[NumPorts] ();
  fa_flush_src_if flush_src [NumPorts] ();
  err_inc_t       err       [NumPorts];

  // Values seen by the design, changed only at the rising edge
  logic [NumPorts-1:0]                      drv_rq_valid;
  logic [NumPorts-1:0][SlotWidth-1:0]       drv_rq_slot;
  logic [NumPorts-1:0][FlitWidth-1:0]       drv_rq_flit;
  logic                                     drv_req_valid;
  logic                                     drv_req_write;
  logic [TableWordWidth-1:0]                drv_req_word;
  logic [DataWidth-1:0]                     drv_req_data;
  logic [EntriesPerWord-1:0]                drv_req_be;

  // Design outputs
  logic [NumPorts-1:0]                      rq_take;
  logic [NumPorts-1:0]                      res_valid;
  logic [NumPorts-1:0][SlotWidth-1:0]       res_slot;
  logic [NumPorts-1:0]                      res_free;
  logic [NumPorts-1:0][NumPorts-1:0]        res_branch;
  logic [NumPorts-1:0][NumTorus-1:0]        res_vc1;
  logic [NumPorts-1:0]                      tok_valid;
  logic [NumPorts-1:0]                      tok_vc1;
  logic [NumPorts-1:0]                      tok_parity;
  logic [NumPorts-1:0]                      req_ready;
  logic [NumPorts-1:0]                      rsp_valid;
  logic [NumPorts-1:0][DataWidth-1:0]       rsp_data;

  for (genvar p = 0; p < NumPorts; p++) begin : g_unit
    fa_route_unit #(
        .PortId(p)
    ) u_route_unit (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (cfg),
        .route     (route[p]),
        .table_port(table_port[p]),
        .flush_src (flush_src[p]),
        .err       (err[p])
    );

    assign route[p].rq_valid = drv_rq_valid[p];
    assign route[p].rq_slot  = drv_rq_slot[p];
    assign route[p].rq_flit  = drv_rq_flit[p];
    assign rq_take[p]        = route[p].rq_take;
    assign res_valid[p]      = route[p].res_valid;
    assign res_slot[p]       = route[p].res_slot;
    assign res_free[p]       = route[p].res_free;
    assign res_branch[p]     = route[p].res_branch;
    assign res_vc1[p]        = route[p].res_vc1;

    assign table_port[p].req_valid = drv_req_valid;
    assign table_port[p].req_write = drv_req_write;
    assign table_port[p].req_word  = drv_req_word;
    assign table_port[p].req_data  = drv_req_data;
    assign table_port[p].req_be    = drv_req_be;
    assign req_ready[p]            = table_port[p].req_ready;
    assign rsp_valid[p]            = table_port[p].rsp_valid;
    assign rsp_data[p]             = table_port[p].rsp_data;

    assign tok_valid[p]  = flush_src[p].tok_valid;
    assign tok_vc1[p]    = flush_src[p].tok_vc1;
    assign tok_parity[p] = flush_src[p].tok_parity;
    assign flush_src[p].pend_spike = '0;
    assign flush_src[p].empty      = 1'b1;
  end

  // Test control
  string       test_name;
  int unsigned seed;
  int          cycle;
  int          max_cycles;
  bit          finished;
  logic [63:0] rng_state;

  // Model of the table
  logic [MaskWidth-1:0] entry_m[NumTrees];

  // Offers waiting per input
  typedef struct {
    int                   slot;
    logic [FlitWidth-1:0] flit;
  } offer_t;
  offer_t offers[NumPorts][$];

  // Expected results for the next cycle
  typedef struct {
    bit                  valid;
    int                  slot;
    bit                  free;
    logic [NumPorts-1:0] branch;
    logic [NumTorus-1:0] vc1;
    bit                  spike;
    bit                  lookup;
    bit                  token;
    bit                  token_vc1;
    bit                  token_parity;
    int                  errors[NumErr];
  } expect_t;
  expect_t expected[NumPorts];

  cfg_t cfg_next;

  // Table commands
  bit                        cmd_pending;
  bit                        cmd_write;
  logic [TableWordWidth-1:0] cmd_word;
  logic [DataWidth-1:0]      cmd_data;
  logic [EntriesPerWord-1:0] cmd_be;
  bit                        write_prev;
  logic [TableWordWidth-1:0] write_prev_word;
  logic [DataWidth-1:0]      write_prev_data;
  logic [EntriesPerWord-1:0] write_prev_be;
  bit                        read_prev;
  logic [DataWidth-1:0]      read_prev_data;

  // Statistics
  int offered;
  int taken;
  int results;
  int reads_checked;
  int writes_done;
  int held_stalls;
  int err_seen[NumErr];
  int tokens_seen;
  int vc1_branches;
  int spikes_routed;
  int mgmt_routed;
  int branch_hits[NumPorts][2][NumPorts][2];
  int entry_changed[NumTrees];
  int fresh_lookups;
  int mgmt_hits  [NumPorts][NumPorts];

  // Random numbers
  function automatic logic [31:0] rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32];
  endfunction

  function automatic int below(int n);
    return int'(rand32() % n);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  // Verdict
  task automatic fail(string reason);
    if (!finished) begin
      finished = 1'b1;
      $display("TEST FAILED: %s: %s", test_name, reason);
      $stop;
    end
  endtask

  task automatic pass();
    finished = 1'b1;
    $display("TEST PASSED: %s", test_name);
    $finish;
  endtask

  // Routing rules, written from the specification
  function automatic int width();
    return int'(cfg.width_m1) + 1;
  endfunction

  function automatic int height();
    return int'(cfg.height_m1) + 1;
  endfunction

  function automatic bit dateline(int port);
    case (port)
      PortEast:  return cfg.my_x == cfg.width_m1;
      PortWest:  return cfg.my_x == 0;
      PortNorth: return cfg.my_y == cfg.height_m1;
      PortSouth: return cfg.my_y == 0;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic bit x_port(int port);
    return port == PortEast || port == PortWest;
  endfunction

  function automatic bit y_port(int port);
    return port == PortNorth || port == PortSouth;
  endfunction

  // Outcome of one spike branch: 0 legal, 1 removed for a turn
  function automatic bit turn_fault(int in_port, bit in_vc1, int out_port, output bit vc1);
    vc1 = 1'b0;
    if (out_port == PortLocal) return 1'b0;
    if (in_port == PortLocal) begin
      vc1 = dateline(out_port);
      return 1'b0;
    end
    if (out_port == in_port) return 1'b1;
    if (y_port(in_port) && x_port(out_port)) return 1'b1;
    if (x_port(in_port) && y_port(out_port)) begin
      vc1 = dateline(out_port);
      return 1'b0;
    end
    if (!in_vc1) begin
      vc1 = dateline(out_port);
      return 1'b0;
    end
    if (dateline(out_port)) return 1'b1;
    vc1 = 1'b1;
    return 1'b0;
  endfunction

  // A management hop from a torus input may not turn back or go from y into x
  function automatic bit mgmt_turn(int in_port, int out_port);
    if (in_port == PortLocal) return 1'b0;
    return out_port == in_port || (y_port(in_port) && x_port(out_port));
  endfunction

  function automatic expect_t route_expect(int port, int slot, logic [FlitWidth-1:0] flit);
    expect_t result;
    int      pool;
    int      kind;
    int      dest_x;
    int      dest_y;
    int      distance;
    int      next;
    bit      vc1;
    logic [MaskWidth-1:0] mask;

    result.valid        = 1'b1;
    result.slot         = slot;
    result.free         = 1'b1;
    result.branch       = '0;
    result.vc1          = '0;
    result.spike        = 1'b0;
    result.lookup       = 1'b0;
    result.token        = 1'b0;
    result.token_vc1    = 1'b0;
    result.token_parity = 1'b0;
    for (int c = 0; c < NumErr; c++) result.errors[c] = 0;
    pool = slot / SlotsPerVc;
    kind = int'(flit[63:61]);

    if (port != PortLocal && pool == 0 && dateline(port)) begin
      result.errors[ErrDeadChannel]++;
    end else if (pool < 2) begin
      if (kind == int'(FlitSpike)) begin
        result.spike  = 1'b1;
        result.lookup = 1'b1;
        mask = entry_m[flit[59:48]];
        for (int o = 0; o < NumPorts; o++) begin
          if (!mask[o]) continue;
          if (turn_fault(port, port != PortLocal && pool == 1, o, vc1)) begin
            result.errors[ErrTurn]++;
          end else if (o < NumTorus && !cfg.port_en[o]) begin
            result.errors[ErrDisabledBranch]++;
          end else begin
            result.branch[o] = 1'b1;
            if (o < NumTorus) result.vc1[o] = vc1;
          end
        end
        if (result.branch == '0) result.errors[ErrNoBranch]++;
        else result.free = 1'b0;
      end else if (kind == int'(FlitToken)) begin
        result.token        = 1'b1;
        result.token_vc1    = pool == 1;
        result.token_parity = flit[60];
      end else begin
        result.errors[ErrBadType]++;
      end
    end else begin
      if (kind < FlitWrite) begin
        result.errors[ErrBadType]++;
      end else begin
        dest_x = int'(flit[60:53]);
        dest_y = int'(flit[52:45]);
        if (dest_x >= width() || dest_y >= height()) begin
          result.errors[ErrUndeliverable]++;
        end else begin
          distance = (dest_x - int'(cfg.my_x) + width()) % width();
          if (distance != 0) begin
            next = (2 * distance <= width()) ? PortEast : PortWest;
          end else begin
            distance = (dest_y - int'(cfg.my_y) + height()) % height();
            if (distance != 0) next = (2 * distance <= height()) ? PortNorth : PortSouth;
            else next = PortLocal;
          end
          if (mgmt_turn(port, next)) begin
            result.errors[ErrTurn]++;
          end else if (next < NumTorus && !cfg.port_en[next]) begin
            result.errors[ErrUndeliverable]++;
          end else begin
            result.free         = 1'b0;
            result.branch[next] = 1'b1;
          end
        end
      end
    end
    return result;
  endfunction

  // Routing cases reached
  function automatic void cover_take(int port, int slot, logic [FlitWidth-1:0] flit,
                                     expect_t result);
    logic [MaskWidth-1:0] mask;
    int vc;
    vc = slot / SlotsPerVc;
    if (result.spike) begin
      mask = entry_m[flit[59:48]];
      if (entry_changed[flit[59:48]] == cycle - 1) fresh_lookups++;
      if (port == PortLocal) vc = 0;
      for (int o = 0; o < NumPorts; o++) if (mask[o]) branch_hits[port][vc][o][dateline(o)]++;
    end else if (vc == 2 && !result.free) begin
      for (int o = 0; o < NumPorts; o++) if (result.branch[o]) mgmt_hits[port][o]++;
    end
  endfunction

  // Flits
  function automatic logic [FlitWidth-1:0] random_flit(int pool, int tree_span, int tree_base);
    logic [FlitWidth-1:0] flit;
    int kind;
    flit = {rand32(), rand32()};
    if (pool < 2) begin
      case (below(10))
        0, 1:    kind = int'(FlitToken);
        2:       kind = 2 + below(6);
        default: kind = int'(FlitSpike);
      endcase
      if (kind == int'(FlitToken)) flit[59:48] = '0;
      else flit[59:48] = 12'((tree_base + below(tree_span)) % NumTrees);
    end else begin
      kind = chance(85) ? 2 + below(6) : below(2);
      if (kind >= FlitWrite) begin
        flit[60:53] = chance(90) ? 8'(below(width() + 2)) : 8'(rand32());
        flit[52:45] = chance(90) ? 8'(below(height() + 2)) : 8'(rand32());
        if (chance(10)) begin
          flit[60:53] = cfg.my_x;
          flit[52:45] = cfg.my_y;
        end
      end
    end
    flit[63:61] = 3'(kind);
    return flit;
  endfunction

  function automatic int random_pool(int port);
    if (port == PortLocal) return chance(70) ? 0 : 2;
    return below(3);
  endfunction

  task automatic offer(int port, int pool, logic [FlitWidth-1:0] flit);
    offer_t entry;
    entry.slot = pool * SlotsPerVc + below(SlotsPerVc);
    entry.flit = flit;
    offers[port].push_back(entry);
    offered++;
  endtask

  function automatic bit port_active(int port);
    return port == PortLocal || cfg.port_en[port];
  endfunction

  // Table commands
  function automatic logic [DataWidth-1:0] word_image(logic [TableWordWidth-1:0] word);
    logic [DataWidth-1:0] image = '0;
    for (int k = 0; k < EntriesPerWord; k++) image[8*k+:8] = {3'b000, entry_m[4*word+k]};
    return image;
  endfunction

  task automatic command(bit write, int word, logic [EntriesPerWord-1:0] be);
    cmd_pending = 1'b1;
    cmd_write   = write;
    cmd_word    = TableWordWidth'(word);
    cmd_data    = rand32();
    cmd_be      = be;
  endtask

  // Checks of one cycle, then the model update
  task automatic check_cycle();
    bit held;
    bit taken_cmd;
    int c;

    // Table port
    for (int p = 0; p < NumPorts; p++) begin
      if (req_ready[p] !== !write_prev) begin
        fail($sformatf("copy %0d req_ready %0b, expected %0b", p, req_ready[p], !write_prev));
        return;
      end
      if (rsp_valid[p] !== read_prev) begin
        fail($sformatf("copy %0d rsp_valid %0b, expected %0b", p, rsp_valid[p], read_prev));
        return;
      end
      if (read_prev && rsp_data[p] !== read_prev_data) begin
        fail($sformatf("copy %0d read data %h, expected %h", p, rsp_data[p], read_prev_data));
        return;
      end
    end
    if (read_prev) reads_checked++;

    // Results of last cycle's takes
    for (int p = 0; p < NumPorts; p++) begin
      if (res_valid[p] !== expected[p].valid) begin
        fail($sformatf("port %0d res_valid %0b, expected %0b", p, res_valid[p],
                       expected[p].valid));
        return;
      end
      if (tok_valid[p] !== (expected[p].valid && expected[p].token)) begin
        fail($sformatf("port %0d tok_valid %0b, expected %0b", p, tok_valid[p],
                       expected[p].valid && expected[p].token));
        return;
      end
      for (c = 0; c < NumErr; c++) begin
        if (int'(err[p][c]) != (expected[p].valid ? expected[p].errors[c] : 0)) begin
          fail($sformatf("port %0d error class %0d increment %0d, expected %0d (slot %0d)", p,
                         c, err[p][c], expected[p].valid ? expected[p].errors[c] : 0,
                         expected[p].slot));
          return;
        end
        err_seen[c] += int'(err[p][c]);
      end
      if (!expected[p].valid) continue;
      results++;
      if (int'(res_slot[p]) != expected[p].slot || res_free[p] !== expected[p].free) begin
        fail($sformatf("port %0d result slot %0d free %0b, expected slot %0d free %0b", p,
                       res_slot[p], res_free[p], expected[p].slot, expected[p].free));
        return;
      end
      if (expected[p].token) begin
        tokens_seen++;
        if (tok_vc1[p] !== expected[p].token_vc1 || tok_parity[p] !== expected[p].token_parity)
        begin
          fail($sformatf("port %0d token vc1 %0b parity %0b, expected %0b %0b", p, tok_vc1[p],
                         tok_parity[p], expected[p].token_vc1, expected[p].token_parity));
          return;
        end
      end
      if (!expected[p].free) begin
        if (res_branch[p] !== expected[p].branch) begin
          fail($sformatf("port %0d slot %0d branches %b, expected %b", p, expected[p].slot,
                         res_branch[p], expected[p].branch));
          return;
        end
        if (expected[p].spike) begin
          spikes_routed++;
          if ((res_vc1[p] & expected[p].branch[NumTorus-1:0]) !== expected[p].vc1) begin
            fail($sformatf("port %0d slot %0d output VC1 bits %b on branches %b, expected %b",
                           p, expected[p].slot, res_vc1[p], expected[p].branch,
                           expected[p].vc1));
            return;
          end
          vc1_branches += $countones(expected[p].vc1);
        end else begin
          mgmt_routed++;
        end
      end
    end

    // Table command this cycle and the hold it puts on lookups
    taken_cmd = drv_req_valid && req_ready[0];
    held = taken_cmd || write_prev;

    // Takes of this cycle
    for (int p = 0; p < NumPorts; p++) begin
      expected[p].valid = 1'b0;
      if (rq_take[p] && !drv_rq_valid[p]) begin
        fail($sformatf("port %0d takes with no flit offered", p));
        return;
      end
      if (!drv_rq_valid[p]) continue;
      expected[p] = route_expect(p, int'(drv_rq_slot[p]), drv_rq_flit[p]);
      expected[p].valid = rq_take[p];
      if (rq_take[p] && held && expected[p].lookup) begin
        fail($sformatf("port %0d takes a spike for lookup while the table is held", p));
        return;
      end
      if (!rq_take[p] && !held) begin
        fail($sformatf("port %0d does not take its offer outside a table command", p));
        return;
      end
      if (!rq_take[p]) held_stalls++;
      if (rq_take[p]) begin
        taken++;
        cover_take(p, int'(drv_rq_slot[p]), drv_rq_flit[p], expected[p]);
      end
    end

    // Table model: a write taken last cycle is stored at the end of this one
    if (write_prev) begin
      for (int k = 0; k < EntriesPerWord; k++) begin
        if (write_prev_be[k]) begin
          if (entry_m[4*write_prev_word+k] != write_prev_data[8*k+:MaskWidth])
            entry_changed[4*write_prev_word+k] = cycle;
          entry_m[4*write_prev_word+k] = write_prev_data[8*k+:MaskWidth];
        end
      end
      writes_done++;
    end
    write_prev = taken_cmd && drv_req_write;
    read_prev  = taken_cmd && !drv_req_write;
    if (taken_cmd) begin
      write_prev_word = drv_req_word;
      write_prev_data = drv_req_data;
      write_prev_be   = drv_req_be;
      read_prev_data  = word_image(drv_req_word);
      cmd_pending     = 1'b0;
    end

    // Offers that were taken
    for (int p = 0; p < NumPorts; p++) begin
      if (rq_take[p]) void'(offers[p].pop_front());
    end
  endtask

  // Checks at every falling edge, drive at every rising edge
  int checked_cycle;
  bit running;

  always @(negedge clk) begin
    if (running && !finished) begin
      cycle++;
      if (cycle > max_cycles) fail($sformatf("watchdog after %0d cycles", max_cycles));
      check_cycle();
      checked_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    logic [NumPorts-1:0]                nxt_valid;
    logic [NumPorts-1:0][SlotWidth-1:0] nxt_slot;
    logic [NumPorts-1:0][FlitWidth-1:0] nxt_flit;
    for (int p = 0; p < NumPorts; p++) begin
      nxt_valid[p] = offers[p].size() != 0;
      nxt_slot[p]  = nxt_valid[p] ? SlotWidth'(offers[p][0].slot) : SlotWidth'(rand32());
      nxt_flit[p]  = nxt_valid[p] ? offers[p][0].flit : {rand32(), rand32()};
    end
    cfg           <= cfg_next;
    drv_rq_valid  <= nxt_valid;
    drv_rq_slot   <= nxt_slot;
    drv_rq_flit   <= nxt_flit;
    drv_req_valid <= cmd_pending;
    drv_req_write <= cmd_write;
    drv_req_word  <= cmd_word;
    drv_req_data  <= cmd_data;
    drv_req_be    <= cmd_be;
  end

  // Test code runs after the checks and sets up the next cycle
  task automatic next_cycle();
    int target;
    target = cycle + 1;
    wait (checked_cycle >= target);
  endtask

  function automatic bit idle();
    for (int p = 0; p < NumPorts; p++) if (offers[p].size() != 0) return 1'b0;
    return !cmd_pending && !write_prev && !read_prev;
  endfunction

  task automatic drain();
    int waited = 0;
    while (!idle() || waited < 2) begin
      next_cycle();
      if (idle()) waited++;
    end
    next_cycle();
  endtask

  // Whole table through the command port, every entry random
  task automatic fill_table();
    for (int word = 0; word < TableWords; word++) begin
      command(1'b1, word, 4'b1111);
      do begin
        next_cycle();
      end while (cmd_pending);
    end
    drain();
  endtask

  // Configurations, with ports of a ring of one disabled
  task automatic random_config();
    int sizes[7] = '{1, 2, 3, 7, 8, 16, 256};
    int w;
    int h;
    cfg_t next;
    w = chance(80) ? sizes[below(5)] : sizes[below(7)];
    h = chance(80) ? sizes[below(5)] : sizes[below(7)];
    next = '0;
    next.width_m1  = 8'(w - 1);
    next.height_m1 = 8'(h - 1);
    case (below(4))
      0:       next.my_x = 8'(w - 1);
      1:       next.my_x = 0;
      default: next.my_x = 8'(below(w));
    endcase
    case (below(4))
      0:       next.my_y = 8'(h - 1);
      1:       next.my_y = 0;
      default: next.my_y = 8'(below(h));
    endcase
    next.port_en = chance(50) ? 4'b1111 : 4'(rand32());
    if (w == 1) next.port_en[1:0] = 2'b00;
    if (h == 1) next.port_en[3:2] = 2'b00;
    next.enable = 1'b1;
    next.init_credits = {4{4'd8}};
    cfg_next = next;
    repeat (4) begin
      next_cycle();
    end
  endtask

  // Tests
  task automatic test_rules();
    int rate;
    int pool;
    int missing;
    for (int round = 0; round < 60; round++) begin
      random_config();
      rate = 20 + below(81);
      repeat (400) begin
        next_cycle();
        for (int p = 0; p < NumPorts; p++) begin
          if (port_active(p) && offers[p].size() < 4 && chance(rate)) begin
            pool = random_pool(p);
            offer(p, pool, random_flit(pool, NumTrees, 0));
          end
        end
        if (!cmd_pending && chance(5)) command(chance(70), below(TableWords), 4'(rand32()));
      end
      drain();
    end
    $display("offered %0d, results %0d, tokens %0d, spikes routed %0d, management routed %0d, VC1 branches %0d",
             offered, results, tokens_seen, spikes_routed, mgmt_routed, vc1_branches);
    $display("errors: turn %0d, disabled branch %0d, no branch %0d, bad type %0d, dead channel %0d, undeliverable %0d",
             err_seen[ErrTurn], err_seen[ErrDisabledBranch], err_seen[ErrNoBranch],
             err_seen[ErrBadType], err_seen[ErrDeadChannel], err_seen[ErrUndeliverable]);
    if (results != offered) begin
      fail($sformatf("%0d flits offered, %0d results", offered, results));
      return;
    end
    // VC0 into a U-turn on a dateline output cannot occur, because that input's VC0 is dead
    missing = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int v = 0; v < 2; v++) begin
        for (int o = 0; o < NumPorts; o++) begin
          for (int d = 0; d < 2; d++) begin
            if ((p == PortLocal && v == 1) || (o == PortLocal && d == 1)) continue;
            if (p == o && v == 0 && d == 1) continue;
            if (branch_hits[p][v][o][d] == 0) begin
              $display("no spike branch from port %0d VC%0d to output %0d with dateline %0d",
                       p, v, o, d);
              missing++;
            end
          end
        end
      end
      for (int o = 0; o < NumPorts; o++) begin
        if (mgmt_turn(p, o)) continue;
        if (mgmt_hits[p][o] == 0) begin
          $display("no management flit from port %0d to output %0d", p, o);
          missing++;
        end
      end
    end
    if (missing != 0) begin
      fail($sformatf("%0d spike or management routing cases never reached", missing));
      return;
    end
    if (err_seen[ErrTurn] == 0 || err_seen[ErrDisabledBranch] == 0 || err_seen[ErrNoBranch] == 0 ||
        err_seen[ErrBadType] == 0 || err_seen[ErrDeadChannel] == 0 ||
        err_seen[ErrUndeliverable] == 0 || tokens_seen == 0 || vc1_branches == 0 ||
        mgmt_routed == 0)
      fail("stimulus did not reach every routing rule");
  endtask

  // Commands on a few words with lookups of the same entries
  task automatic test_table_rmw();
    int base;
    int span;
    int pool;
    logic [FlitWidth-1:0] flit;
    random_config();
    for (int round = 0; round < 20; round++) begin
      span = 4 << below(4);
      base = below(TableWords - span);
      repeat (1000) begin
        next_cycle();
        for (int p = 0; p < NumPorts; p++) begin
          if (port_active(p) && offers[p].size() < 2 && chance(70)) begin
            pool = (p == PortLocal) ? 0 : below(2);
            if (p != PortLocal && dateline(p)) pool = 1;
            flit = {rand32(), rand32()};
            flit[63:61] = FlitSpike;
            flit[59:48] = 12'(4 * base + below(4 * span));
            offer(p, pool, flit);
          end
        end
        if (!cmd_pending && chance(60)) command(chance(50), base + below(span), 4'(rand32()));
      end
      drain();
    end
    $display("reads checked %0d, writes %0d, lookups %0d, first lookups of a changed entry %0d, cycles a take waited for a command %0d",
             reads_checked, writes_done, spikes_routed, fresh_lookups, held_stalls);
    if (results != offered) fail($sformatf("%0d flits offered, %0d results", offered, results));
    else if (reads_checked < 1000 || writes_done < 1000 || held_stalls == 0 || fresh_lookups < 20)
      fail("too few commands or lookups under commands");
  endtask

  // Back-to-back offers with writes in between
  task automatic test_arrival_order();
    int next_slot[NumPorts];
    offer_t entry;
    random_config();
    for (int p = 0; p < NumPorts; p++) next_slot[p] = 0;
    repeat (20000) begin
      next_cycle();
      for (int p = 0; p < NumPorts; p++) begin
        while (port_active(p) && offers[p].size() < 3) begin
          entry.slot = next_slot[p];
          if (p == PortLocal && entry.slot / SlotsPerVc == 1) entry.slot += SlotsPerVc;
          entry.flit = random_flit(entry.slot / SlotsPerVc, NumTrees, 0);
          next_slot[p] = (next_slot[p] + 1) % NumSlots;
          offers[p].push_back(entry);
          offered++;
        end
      end
      if (!cmd_pending && chance(30)) command(chance(80), below(TableWords), 4'(rand32()));
    end
    drain();
    $display("offered %0d, taken %0d, results %0d, writes %0d", offered, taken, results,
             writes_done);
    if (results != offered || taken != offered)
      fail($sformatf("%0d flits offered, %0d taken, %0d results", offered, taken, results));
  endtask

  // Management hops against the turn rules
  typedef enum {
    HopRouted,
    HopTurn,
    HopUndeliverable
  } hop_outcome_e;

  int case_count[3];

  task automatic set_config(int w, int h, int x, int y, logic [NumTorus-1:0] port_en);
    cfg_t next;
    next              = '0;
    next.width_m1     = 8'(w - 1);
    next.height_m1    = 8'(h - 1);
    next.my_x         = 8'(x);
    next.my_y         = 8'(y);
    next.port_en      = port_en;
    next.enable       = 1'b1;
    next.init_credits = {4{4'd8}};
    cfg_next          = next;
    repeat (4) next_cycle();
  endtask

  // One flit on one input, then its error counts and branch against the outcome
  task automatic mgmt_case(int port, int dest_x, int dest_y, hop_outcome_e outcome, int hop,
                           string label);
    logic [FlitWidth-1:0] flit;
    expect_t model;
    int turn_before;
    int undeliverable_before;
    int routed_before;
    int hits_before;
    int slot;
    flit        = {rand32(), rand32()};
    flit[63:61] = 3'(2 + below(6));
    flit[60:53] = 8'(dest_x);
    flit[52:45] = 8'(dest_y);

    // The reference model must agree with the case as built
    slot  = 2 * SlotsPerVc;
    model = route_expect(port, slot, flit);
    if ((outcome == HopRouted) != !model.free ||
        model.errors[ErrTurn] != int'(outcome == HopTurn) ||
        model.errors[ErrUndeliverable] != int'(outcome == HopUndeliverable) ||
        (outcome == HopRouted && model.branch != NumPorts'(1) << hop)) begin
      fail($sformatf("model disagrees with case %s on input %0d", label, port));
      return;
    end

    turn_before          = err_seen[ErrTurn];
    undeliverable_before = err_seen[ErrUndeliverable];
    routed_before        = mgmt_routed;
    hits_before          = (outcome == HopRouted) ? mgmt_hits[port][hop] : 0;
    offer(port, 2, flit);
    drain();
    if (finished) return;

    if (err_seen[ErrTurn] - turn_before != int'(outcome == HopTurn) ||
        err_seen[ErrUndeliverable] - undeliverable_before != int'(outcome == HopUndeliverable) ||
        mgmt_routed - routed_before != int'(outcome == HopRouted) ||
        (outcome == HopRouted && mgmt_hits[port][hop] - hits_before != 1)) begin
      fail($sformatf("%s on input %0d toward %0d: turn %0d, undeliverable %0d, routed %0d",
                     label, port, hop, err_seen[ErrTurn] - turn_before,
                     err_seen[ErrUndeliverable] - undeliverable_before,
                     mgmt_routed - routed_before));
      return;
    end
    case_count[outcome]++;
  endtask

  // Destination whose next hop from (x, y) is the given port
  task automatic hop_destination(int hop, int w, int h, int x, int y, output int dest_x,
                                 output int dest_y);
    dest_x = x;
    dest_y = below(h);
    case (hop)
      PortEast: dest_x = (x + 1 + below(w / 2)) % w;
      PortWest: dest_x = (x + w / 2 + 1 + below(w - w / 2 - 1)) % w;
      PortNorth: dest_y = (y + 1 + below(h / 2)) % h;
      PortSouth: dest_y = (y + h / 2 + 1 + below(h - h / 2 - 1)) % h;
      default: dest_y = y;
    endcase
  endtask

  task automatic test_mgmt_turns();
    int sizes[6] = '{3, 4, 7, 8, 16, 256};
    int w;
    int h;
    int x;
    int y;
    int dest_x;
    int dest_y;
    hop_outcome_e outcome;
    logic [NumTorus-1:0] enables;
    for (int k = 0; k < 3; k++) case_count[k] = 0;

    // Every input toward every hop, with the hop's port enabled and disabled
    for (int round = 0; round < 12; round++) begin
      w = sizes[below(6)];
      h = sizes[below(6)];
      x = (round % 3 == 0) ? w - 1 : (round % 3 == 1) ? 0 : below(w);
      y = (round % 4 == 0) ? h - 1 : (round % 4 == 1) ? 0 : below(h);
      for (int closed = 0; closed < 2; closed++) begin
        for (int hop = 0; hop < NumPorts; hop++) begin
          if (closed == 1 && hop == PortLocal) continue;
          enables = '1;
          if (closed == 1) enables[hop] = 1'b0;
          set_config(w, h, x, y, enables);
          for (int port = 0; port < NumPorts; port++) begin
            // A disabled input takes no flits
            if (port != PortLocal && !enables[port]) continue;
            if (port != PortLocal && hop == port) outcome = HopTurn;
            else if ((port == PortNorth || port == PortSouth) &&
                     (hop == PortEast || hop == PortWest))
              outcome = HopTurn;
            else if (hop != PortLocal && !enables[hop]) outcome = HopUndeliverable;
            else outcome = HopRouted;
            repeat (2) begin
              hop_destination(hop, w, h, x, y, dest_x, dest_y);
              mgmt_case(port, dest_x, dest_y, outcome, hop, "hop");
              if (finished) return;
            end
          end
        end
      end
    end

    // A destination outside the torus is undeliverable before any turn check.
    // At x = 7 of a row of 8, x = 9 would go east, a U-turn on the east input.
    set_config(8, 4, 7, 1, 4'b1111);
    mgmt_case(PortEast, 9, 2, HopUndeliverable, PortEast, "outside, east U-turn");
    mgmt_case(PortNorth, 9, 2, HopUndeliverable, PortEast, "outside, y into x");
    mgmt_case(PortWest, 9, 2, HopUndeliverable, PortEast, "outside, straight");
    mgmt_case(PortLocal, 9, 2, HopUndeliverable, PortEast, "outside, from local");
    mgmt_case(PortSouth, 7, 5, HopUndeliverable, PortSouth, "outside in y, U-turn");
    for (int port = 0; port < NumPorts; port++) begin
      mgmt_case(port, 8 + below(248), below(4), HopUndeliverable, PortLocal, "outside in x");
      mgmt_case(port, below(8), 4 + below(252), HopUndeliverable, PortLocal, "outside in y");
      if (finished) return;
    end

    // A turn from y into x toward a disabled x port counts as a turn only
    set_config(8, 4, 3, 1, 4'b1100);
    mgmt_case(PortNorth, 4, 0, HopTurn, PortEast, "y into disabled x");
    mgmt_case(PortSouth, 1, 3, HopTurn, PortWest, "y into disabled x");
    mgmt_case(PortLocal, 4, 0, HopUndeliverable, PortEast, "local into disabled x");
    mgmt_case(PortNorth, 3, 0, HopRouted, PortSouth, "y straight");
    if (finished) return;

    $display("cases: routed %0d, turn %0d, undeliverable %0d; errors: turn %0d, undeliverable %0d",
             case_count[HopRouted], case_count[HopTurn], case_count[HopUndeliverable],
             err_seen[ErrTurn], err_seen[ErrUndeliverable]);
    if (err_seen[ErrTurn] != case_count[HopTurn] ||
        err_seen[ErrUndeliverable] != case_count[HopUndeliverable] ||
        mgmt_routed != case_count[HopRouted] || results != offered)
      fail("error totals differ from the cases");
    else if (case_count[HopTurn] == 0 || case_count[HopUndeliverable] == 0 ||
             case_count[HopRouted] == 0)
      fail("a case kind was never run");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "rules";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    rng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    finished  = 1'b0;
    cycle     = 0;
    offered   = 0;
    taken     = 0;
    results   = 0;
    reads_checked = 0;
    writes_done   = 0;
    held_stalls   = 0;
    tokens_seen   = 0;
    vc1_branches  = 0;
    spikes_routed = 0;
    mgmt_routed   = 0;
    for (int c = 0; c < NumErr; c++) err_seen[c] = 0;
    for (int t = 0; t < NumTrees; t++) entry_changed[t] = -10;
    fresh_lookups = 0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int o = 0; o < NumPorts; o++) begin
        mgmt_hits[p][o] = 0;
        for (int v = 0; v < 2; v++) for (int d = 0; d < 2; d++) branch_hits[p][v][o][d] = 0;
      end
    end
    for (int p = 0; p < NumPorts; p++) expected[p].valid = 1'b0;
    cmd_pending   = 1'b0;
    cmd_write     = 1'b0;
    cmd_word      = '0;
    cmd_data      = '0;
    cmd_be        = '0;
    write_prev    = 1'b0;
    read_prev     = 1'b0;
    cfg_next      = '0;
    cfg_next.init_credits = {4{4'd8}};

    running       = 1'b0;
    checked_cycle = 0;

    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    running <= 1'b1;
    next_cycle();

    // Every entry through the port before the first lookup
    for (int t = 0; t < NumTrees; t++) entry_m[t] = '0;
    fill_table();

    case (test_name)
      "rules":         test_rules();
      "table_rmw":     test_table_rmw();
      "arrival_order": test_arrival_order();
      "mgmt_turns":    test_mgmt_turns();
      default:         fail("unknown test");
    endcase
    if (!finished) pass();
  end

endmodule
