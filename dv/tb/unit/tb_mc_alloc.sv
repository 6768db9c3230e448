// Unit testbench of the two-stage allocator, input stages and output stages together

module tb_mc_alloc;
  import fa_pkg::*;

  localparam int unsigned PoolSlots = SlotsPerVc;
  localparam int unsigned Vc2Base = 2 * SlotsPerVc;
  localparam int unsigned EjDepth = 4;
  localparam int unsigned MqDepth = 4;
  localparam int unsigned LocalOut = PortLocal;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Design under test, wired as in the slices
  fa_slot_if  slot [NumPorts] ();
  fa_nom_if   nom  [NumPorts] ();
  fa_grant_if grant[NumPorts] ();
  fa_out_if   out  [NumTorus] ();
  fa_ej_if    ej ();
  fa_mq_if    mq ();
  fa_tok_if   tok ();
  cfg_t       cfg;

  for (genvar i = 0; i < NumPorts; i++) begin : g_in
    fa_alloc_in #(
        .PortId(i)
    ) u_alloc_in (
        .clk  (clk),
        .rst_n(rst_n),
        .slot (slot[i]),
        .nom  (nom[i]),
        .grant(grant),
        .out  (out),
        .ej   (ej),
        .mq   (mq)
    );
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    fa_alloc_out #(
        .PortId(o)
    ) u_alloc_out (
        .clk  (clk),
        .rst_n(rst_n),
        .cfg  (cfg),
        .nom  (nom),
        .grant(grant[o]),
        .out  (out[o]),
        .tok  (tok)
    );
  end

  fa_alloc_local u_alloc_local (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .nom  (nom),
      .grant(grant[PortLocal]),
      .ej   (ej),
      .mq   (mq),
      .tok  (tok)
  );

  // Values seen by the design, changed only at the rising edge
  logic [NumPorts-1:0][NumSlots-1:0][NumPorts-1:0]   drv_pend;
  logic [NumPorts-1:0][NumSlots-1:0][NumTorus-1:0]   drv_vc1;
  logic [NumPorts-1:0]                               drv_vc2_resp;
  logic [NumPorts-1:0][NumPorts-1:0]                 drv_vc2_wait;
  logic [FlitWidth-1:0]                              drv_flit     [NumPorts][NumSlots];
  logic [NumPorts-1:0][NumBanks-1:0][FlitWidth-1:0]  drv_read;
  logic [NumTorus-1:0][NumVcs-1:0]                   drv_avail;
  logic [NumTorus-1:0]                               drv_nonmark;
  logic [NumTorus-1:0]                               drv_mark_last;
  logic                                              drv_ej_room;
  logic                                              drv_mq_room;
  logic [NumPorts-1:0]                               drv_tok;
  logic [NumTorus-1:0][CreditWidth-1:0]              drv_init_credits;

  // Next values, computed from the model at the rising edge
  logic [NumPorts-1:0][NumSlots-1:0][NumPorts-1:0]   nxt_pend;
  logic [NumPorts-1:0][NumSlots-1:0][NumTorus-1:0]   nxt_vc1;
  logic [NumPorts-1:0]                               nxt_vc2_resp;
  logic [NumPorts-1:0][NumPorts-1:0]                 nxt_vc2_wait;
  logic [FlitWidth-1:0]                              nxt_flit     [NumPorts][NumSlots];
  logic [NumTorus-1:0][NumVcs-1:0]                   nxt_avail;
  logic [NumTorus-1:0]                               nxt_nonmark;
  logic [NumTorus-1:0]                               nxt_mark_last;
  logic                                              nxt_ej_room;
  logic                                              nxt_mq_room;
  logic [NumPorts-1:0]                               nxt_tok;
  logic [NumTorus-1:0][CreditWidth-1:0]              nxt_init_credits;

  // Design outputs
  logic [NumPorts-1:0][NumBanks-1:0]                 rd_valid;
  logic [NumPorts-1:0][NumBanks-1:0][SlotWidth-1:0]  rd_slot;
  logic [NumPorts-1:0][NumBanks-1:0]                 sel_valid;
  logic [NumPorts-1:0][NumBanks-1:0][SlotWidth-1:0]  sel_slot;
  logic [NumPorts-1:0][NumBanks-1:0][NumPorts-1:0]   depart;
  logic [NumPorts-1:0]                               bubble;
  logic [NumPorts-1:0][NumBanks-1:0]                 nom_valid;
  logic [NumPorts-1:0][NumBanks-1:0][SlotWidth-1:0]  nom_slot;
  logic [NumPorts-1:0][NumBanks-1:0][NumPorts-1:0]   nom_branch;
  logic [NumPorts-1:0][NumBanks-1:0][NumTorus-1:0][VcWidth-1:0] nom_vc;
  logic [NumPorts-1:0][NumBanks-1:0][VcWidth-1:0]    nom_pool;
  logic [NumPorts-1:0][NumBanks-1:0]                 nom_resp;
  logic [NumPorts-1:0][NumBanks-1:0][NumPorts-1:0]   nom_held;
  logic [NumPorts-1:0][NumPorts-1:0]                 grant_bits;
  logic [NumPorts-1:0]                               grant_mark;
  logic [NumTorus-1:0]                               send_valid;
  logic [NumTorus-1:0][VcWidth-1:0]                  send_vc;
  logic [NumTorus-1:0][FlitWidth-1:0]                send_flit;
  logic [NumTorus-1:0]                               enter_wait;

  for (genvar i = 0; i < NumPorts; i++) begin : g_slot
    assign slot[i].pend     = drv_pend[i];
    assign slot[i].vc1      = drv_vc1[i];
    assign slot[i].vc2_resp = drv_vc2_resp[i];
    assign slot[i].port_on  = 1'b1;
    assign nom[i].flit      = drv_read[i];
    assign nom[i].vc2_wait  = drv_vc2_wait[i];
    assign rd_valid[i]      = slot[i].rd_valid;
    assign rd_slot[i]       = slot[i].rd_slot;
    assign sel_valid[i]     = slot[i].sel_valid;
    assign sel_slot[i]      = slot[i].sel_slot;
    assign depart[i]        = slot[i].depart;
    assign bubble[i]        = slot[i].bubble;
    assign nom_valid[i]     = nom[i].valid;
    assign nom_slot[i]      = nom[i].slot;
    assign nom_branch[i]    = nom[i].branch;
    assign nom_vc[i]        = nom[i].vc;
    assign nom_pool[i]      = nom[i].pool;
    assign nom_resp[i]      = nom[i].resp;
    assign nom_held[i]      = nom[i].held;
    assign grant_bits[i]    = grant[i].grant;
    assign grant_mark[i]    = grant[i].mark;
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_cred
    assign out[o].cred_avail   = drv_avail[o];
    assign out[o].cred_nonmark = drv_nonmark[o];
    assign out[o].mark_last    = drv_mark_last[o];
    assign send_valid[o]       = out[o].send_valid;
    assign send_vc[o]          = out[o].send_vc;
    assign send_flit[o]        = out[o].send_flit;
    assign enter_wait[o]       = out[o].enter_wait;
  end

  assign ej.room    = drv_ej_room;
  assign mq.room    = drv_mq_room;
  assign tok.valid  = drv_tok;
  assign tok.vc1    = '0;
  assign tok.parity = 1'b0;

  // Tile (1, 1) of a 4 by 4 torus with every port enabled, so no link is a dateline
  always_comb begin
    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.my_x         = CoordWidth'(1);
    cfg.my_y         = CoordWidth'(1);
    cfg.width_m1     = CoordWidth'(3);
    cfg.height_m1    = CoordWidth'(3);
    cfg.port_en      = '1;
    cfg.init_credits = drv_init_credits;
  end

  // Test control
  string       test_name;
  int unsigned seed;
  int          cycle;
  int          max_cycles;
  int          starve_limit;
  bit          finished;
  logic [63:0] rng_state;

  // Slot model per input
  bit                   occupied [NumPorts][NumSlots];
  int                   freed_at [NumPorts][NumSlots];
  logic [NumPorts-1:0]  pend_m   [NumPorts][NumSlots];
  logic [NumTorus-1:0]  vc1_m    [NumPorts][NumSlots];
  logic [FlitWidth-1:0] flit_m   [NumPorts][NumSlots];
  int                   vc2_queue[NumPorts][$];

  // Output, ejection and management queue model
  int credits     [NumTorus][NumVcs];
  int init_credits[NumTorus];
  bit auto_return [NumTorus][NumVcs];
  bit mark        [NumTorus];
  bit serving     [NumTorus];
  int ej_count;
  int mq_count;
  int ej_pop_percent;
  int mq_pop_percent;
  int return_min;
  int return_max;
  bit tok_m[NumPorts];

  typedef struct {
    int due;
    int port;
    int vc;
    bit bubble;
  } credit_return_t;
  credit_return_t returns[$];

  // Per-cycle record of departures: input, bank and slot of each output's grant
  int                  owner_in  [NumPorts];
  int                  owner_bank[NumPorts];
  int                  owner_slot[NumPorts];
  bit                  dep_valid [NumPorts][NumBanks];
  int                  dep_slot  [NumPorts][NumBanks];
  logic [NumPorts-1:0] dep_mask  [NumPorts][NumBanks];

  // State of the previous cycle
  logic [NumPorts-1:0][NumBanks-1:0]                 prev_rd_valid;
  logic [NumPorts-1:0][NumBanks-1:0][SlotWidth-1:0]  prev_rd_slot;
  logic [NumPorts-1:0]                               prev_pend [NumPorts][NumSlots];
  logic [NumPorts-1:0]                               prev_hint [NumPorts][NumSlots];
  int                                                prev_owner_in  [NumPorts];
  int                                                prev_owner_slot[NumPorts];
  logic [NumTorus-1:0]                               prev_entering;

  // Owed model of the output stages, per output, group and requester
  // (input * NumBanks + bank). Order bit [g][a][b] set means a is above b.
  localparam int unsigned ModelReqs = NumPorts * NumBanks;

  bit owe_above[NumPorts][NumVcs][ModelReqs][ModelReqs];
  bit owe_owed [NumPorts][NumVcs][ModelReqs];
  bit owe_armed[NumPorts][NumVcs][ModelReqs];

  // Statistics
  int unsigned serial;
  int          busy       [NumPorts];
  int          served     [NumPorts][NumPorts];
  int          wait_count [NumPorts][NumSlots][NumPorts];
  int          idle_count [NumPorts];
  int          longest_wait;
  int          vc2_in_seq [NumPorts];
  int          vc2_out_seq[NumPorts];
  int          cov_multicast;
  int          cov_two_banks;
  int          cov_ignored;
  int          cov_kept_out;
  int          cov_mark_taken;
  int          cov_mark_refused;
  int          cov_serving_straight;
  int          cov_token_block;
  int          cov_enter_wait;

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
      $display("TEST FAILED: %s: cycle %0d: %s", test_name, cycle, reason);
      $stop;
    end
  endtask

  task automatic pass();
    finished = 1'b1;
    $display("longest wait of a branch with room %0d cycles", longest_wait);
    $display("TEST PASSED: %s", test_name);
    $finish;
  endtask

  // Branch rules
  function automatic bit straight(int in_port, int out_port);
    case (in_port)
      PortEast:  return out_port == PortWest;
      PortWest:  return out_port == PortEast;
      PortNorth: return out_port == PortSouth;
      PortSouth: return out_port == PortNorth;
      default:   return 1'b0;
    endcase
  endfunction

  function automatic int branch_vc(int i, int s, int o);
    if (s >= Vc2Base) return 2;
    if (o < NumTorus) return drv_vc1[i][s][o] ? 1 : 0;
    return s / PoolSlots;
  endfunction

  // Room of a branch by the values driven in this cycle, without the token
  function automatic bit has_room(int i, int s, int o);
    int v;
    v = branch_vc(i, s, o);
    if (o == LocalOut) return (v == 2) ? (is_response(drv_flit[i][s]) || drv_mq_room) : drv_ej_room;
    if (v < 2) return drv_avail[o][v];
    return straight(i, o) ? drv_avail[o][2] : drv_nonmark[o];
  endfunction

  function automatic logic [NumPorts-1:0] room_mask(int i, int s);
    logic [NumPorts-1:0] mask;
    mask = '0;
    for (int o = 0; o < NumPorts; o++) mask[o] = drv_pend[i][s][o] && has_room(i, s, o);
    return mask;
  endfunction

  // Group of a nomination at an output, VC at a torus output, spike or
  // management at the local output
  function automatic int nom_group(int i, int b, int o);
    if (o == LocalOut) return (nom_pool[i][b] == VcWidth'(2)) ? 1 : 0;
    return int'(nom_vc[i][b][o]);
  endfunction

  // Room of a requester's group, as the output stage sees it
  function automatic bit group_room(int o, int g, int r);
    int i;
    i = r / NumBanks;
    if (i == o && o != LocalOut) return 1'b0;
    if (o == LocalOut) return (g == 0) ? drv_ej_room : (nom_resp[i][r%NumBanks] || drv_mq_room);
    if (g < 2) return drv_avail[o][g];
    return straight(i, o) ? drv_avail[o][2] : drv_nonmark[o];
  endfunction

  // A requester kept out of a group by an armed owed requester above it
  function automatic bit kept_out(int o, int g, int r);
    for (int q = 0; q < ModelReqs; q++) begin
      if (owe_armed[o][g][q] && group_room(o, g, q) && owe_above[o][g][q][r]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void owe_reset();
    for (int o = 0; o < NumPorts; o++) begin
      for (int g = 0; g < NumVcs; g++) begin
        for (int a = 0; a < ModelReqs; a++) begin
          owe_owed[o][g][a]  = 1'b0;
          owe_armed[o][g][a] = 1'b0;
          for (int b = 0; b < ModelReqs; b++) owe_above[o][g][a][b] = a < b;
        end
      end
    end
  endfunction

  // Next state after this cycle's grants. A held nomination that is not
  // granted, for want of room or because another group won, makes its
  // requester owed, and the flag is armed a cycle later. A grant in the
  // group clears both and moves the winner below all others.
  function automatic void owe_update();
    for (int o = 0; o < NumPorts; o++) begin
      int win_req;
      int win_group;
      bit next_owed[NumVcs][ModelReqs];
      win_req   = -1;
      win_group = -1;
      if (owner_in[o] >= 0) begin
        win_req   = owner_in[o] * NumBanks + owner_bank[o];
        win_group = nom_group(owner_in[o], owner_bank[o], o);
      end
      for (int g = 0; g < NumVcs; g++) begin
        for (int r = 0; r < ModelReqs; r++) next_owed[g][r] = owe_owed[o][g][r];
      end
      for (int r = 0; r < ModelReqs; r++) begin
        int i;
        int b;
        int g;
        bit room;
        i = r / NumBanks;
        b = r % NumBanks;
        if (!nom_valid[i][b] || !nom_branch[i][b][o] || !nom_held[i][b][o] || drv_tok[o]) continue;
        if (prev_owner_in[o] == i && prev_owner_slot[o] == int'(nom_slot[i][b])) continue;
        g    = nom_group(i, b, o);
        room = group_room(o, g, r);
        if (!room || (!kept_out(o, g, r) && win_group != g)) next_owed[g][r] = 1'b1;
      end
      for (int g = 0; g < NumVcs; g++) begin
        for (int r = 0; r < ModelReqs; r++) begin
          bit won;
          won = (r == win_req && g == win_group);
          owe_armed[o][g][r] = owe_owed[o][g][r] && !won;
          owe_owed[o][g][r]  = next_owed[g][r] && !won;
        end
      end
      if (win_req >= 0) begin
        for (int r = 0; r < ModelReqs; r++) begin
          if (r == win_req) continue;
          owe_above[o][win_group][win_req][r] = 1'b0;
          owe_above[o][win_group][r][win_req] = 1'b1;
        end
      end
    end
  endfunction

  function automatic bit eligible(int i, int s, int o);
    return drv_pend[i][s][o] && !drv_tok[o] && has_room(i, s, o);
  endfunction

  // Slot states the route unit can produce: legal branches and their VCs
  function automatic logic [NumPorts-1:0] legal_branches(int i, int pool);
    logic [NumPorts-1:0] mask;
    for (int o = 0; o < NumPorts; o++) begin
      mask[o] = spike_branch(PortWidth'(i), pool == 1, PortWidth'(o),
                             is_dateline(cfg, PortWidth'(o))).legal;
    end
    return mask;
  endfunction

  function automatic logic [NumTorus-1:0] rule_vc1(int i, int pool);
    logic [NumTorus-1:0] vc1;
    for (int o = 0; o < NumTorus; o++) begin
      vc1[o] = spike_branch(PortWidth'(i), pool == 1, PortWidth'(o),
                            is_dateline(cfg, PortWidth'(o))).vc1;
    end
    return vc1;
  endfunction

  // Management flits go X first, so a Y input sends straight on or to local
  function automatic bit legal_mgmt(int i, int o);
    if (i == PortLocal) return 1'b1;
    if (o == PortLocal || o == int'(opposite_port(PortWidth'(i)))) return 1'b1;
    return is_x_port(PortWidth'(i)) && is_y_port(PortWidth'(o));
  endfunction

  // Flits
  function automatic logic [FlitWidth-1:0] make_spike();
    logic [FlitWidth-1:0] flit;
    serial++;
    flit = {rand32(), serial};
    flit[63:61] = FlitSpike;
    return flit;
  endfunction

  function automatic logic [FlitWidth-1:0] make_mgmt(int i, bit response);
    logic [FlitWidth-1:0] flit;
    flit = {rand32(), 4'(i), 28'(vc2_in_seq[i])};
    vc2_in_seq[i]++;
    if (response) flit[63:61] = 3'(4 + below(4));
    else flit[63:61] = 3'(2 + below(2));
    return flit;
  endfunction

  // Slot writes. A slot freed at an edge is not written at the next one,
  // because the input port's free vector is a register.
  function automatic bit slot_free(int i, int s);
    return !occupied[i][s] && freed_at[i][s] < cycle;
  endfunction

  function automatic int free_in_bank(int i, int pool, int bank);
    for (int s = pool * PoolSlots + bank; s < (pool + 1) * PoolSlots; s += 2) begin
      if (slot_free(i, s)) return s;
    end
    return -1;
  endfunction

  // Lowest free slot of the pool in the bank with fewer occupied slots
  function automatic int free_slot(int i, int pool);
    int used[NumBanks];
    int first[NumBanks];
    used[0] = 0;
    used[1] = 0;
    for (int s = 0; s < NumSlots; s++) if (occupied[i][s]) used[s%2]++;
    first[0] = free_in_bank(i, pool, 0);
    first[1] = free_in_bank(i, pool, 1);
    if (first[0] < 0) return first[1];
    if (first[1] < 0) return first[0];
    return (used[1] < used[0]) ? first[1] : first[0];
  endfunction

  function automatic void fill_slot(int i, int s, logic [NumPorts-1:0] branches,
                                    logic [NumTorus-1:0] vc1, logic [FlitWidth-1:0] flit);
    occupied[i][s] = 1'b1;
    pend_m[i][s]   = branches;
    vc1_m[i][s]    = vc1;
    flit_m[i][s]   = flit;
  endfunction

  function automatic bit put_spike(int i, int pool, logic [NumPorts-1:0] branches);
    int s;
    if ((branches & ~legal_branches(i, pool)) != '0) $fatal(1, "bench: illegal branches %b", branches);
    s = free_slot(i, pool);
    if (s < 0 || branches == '0) return 1'b0;
    fill_slot(i, s, branches, rule_vc1(i, pool), make_spike());
    return 1'b1;
  endfunction

  function automatic int put_spike_bank(int i, int pool, int bank, logic [NumPorts-1:0] branches);
    int s;
    if ((branches & ~legal_branches(i, pool)) != '0) $fatal(1, "bench: illegal branches %b", branches);
    s = free_in_bank(i, pool, bank);
    if (s < 0 || branches == '0) return -1;
    fill_slot(i, s, branches, rule_vc1(i, pool), make_spike());
    return s;
  endfunction

  function automatic int put_mgmt(int i, int o, bit response);
    int s;
    if (!legal_mgmt(i, o)) $fatal(1, "bench: no management route from %0d to %0d", i, o);
    s = free_slot(i, 2);
    if (s < 0) return -1;
    fill_slot(i, s, NumPorts'(1) << o, '0, make_mgmt(i, response));
    vc2_queue[i].push_back(s);
    return s;
  endfunction

  // Only the oldest VC2 slot shows its branches
  function automatic logic [NumPorts-1:0] exposed_pend(int i, int s);
    if (!occupied[i][s]) return '0;
    if (s >= Vc2Base && (vc2_queue[i].size() == 0 || vc2_queue[i][0] != s)) return '0;
    return pend_m[i][s];
  endfunction

  function automatic bit input_empty(int i);
    for (int s = 0; s < NumSlots; s++) if (occupied[i][s]) return 1'b0;
    return 1'b1;
  endfunction

  // Model reset
  task automatic clear_model();
    for (int i = 0; i < NumPorts; i++) begin
      for (int s = 0; s < NumSlots; s++) begin
        occupied[i][s] = 1'b0;
        pend_m[i][s]   = '0;
        vc1_m[i][s]    = '0;
        flit_m[i][s]   = '0;
      end
      vc2_queue[i].delete();
      tok_m[i] = 1'b0;
    end
    for (int o = 0; o < NumTorus; o++) begin
      init_credits[o] = MaxCredits;
      for (int v = 0; v < NumVcs; v++) begin
        credits[o][v]     = MaxCredits;
        auto_return[o][v] = 1'b1;
      end
      mark[o]    = 1'b0;
      serving[o] = 1'b0;
    end
    returns.delete();
    ej_count       = 0;
    mq_count       = 0;
    ej_pop_percent = 100;
    mq_pop_percent = 100;
    return_min     = 1;
    return_max     = 4;
  endtask

  task automatic set_credits(int o, int count, bit marked);
    init_credits[o] = count;
    for (int v = 0; v < NumVcs; v++) credits[o][v] = count;
    mark[o]    = marked;
    serving[o] = 1'b0;
  endtask

  // Drive values from the model
  task automatic publish();
    for (int i = 0; i < NumPorts; i++) begin
      for (int s = 0; s < NumSlots; s++) begin
        nxt_pend[i][s] = exposed_pend(i, s);
        nxt_vc1[i][s]  = vc1_m[i][s];
        nxt_flit[i][s] = flit_m[i][s];
      end
      if (vc2_queue[i].size() != 0) begin
        nxt_vc2_resp[i] = is_response(flit_m[i][vc2_queue[i][0]]);
        nxt_vc2_wait[i] = pend_m[i][vc2_queue[i][0]];
      end else begin
        nxt_vc2_resp[i] = 1'b0;
        nxt_vc2_wait[i] = '0;
      end
      nxt_tok[i] = tok_m[i];
    end
    for (int o = 0; o < NumTorus; o++) begin
      for (int v = 0; v < NumVcs; v++) nxt_avail[o][v] = credits[o][v] != 0;
      nxt_nonmark[o]      = credits[o][2] > int'(mark[o] || serving[o]);
      nxt_mark_last[o]    = mark[o] && credits[o][2] == 1;
      nxt_init_credits[o] = CreditWidth'(init_credits[o]);
    end
    nxt_ej_room = ej_count < EjDepth;
    nxt_mq_room = mq_count < MqDepth;
  endtask

  // The slot memories read the words of this cycle's nominations at the edge
  task automatic drive();
    for (int i = 0; i < NumPorts; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (prev_rd_valid[i][b] && int'(prev_rd_slot[i][b]) < NumSlots)
          drv_read[i][b] <= drv_flit[i][prev_rd_slot[i][b]];
      end
    end
    drv_pend         <= nxt_pend;
    drv_vc1          <= nxt_vc1;
    drv_vc2_resp     <= nxt_vc2_resp;
    drv_vc2_wait     <= nxt_vc2_wait;
    drv_flit         <= nxt_flit;
    drv_avail        <= nxt_avail;
    drv_nonmark      <= nxt_nonmark;
    drv_mark_last    <= nxt_mark_last;
    drv_ej_room      <= nxt_ej_room;
    drv_mq_room      <= nxt_mq_room;
    drv_tok          <= nxt_tok;
    drv_init_credits <= nxt_init_credits;
  endtask

  // Checks of one cycle
  task automatic check_cycle();
    bit                  elig    [NumPorts][NumSlots][NumPorts];
    logic [NumPorts-1:0] hint    [NumPorts][NumSlots];
    bit                  waiting [NumPorts];
    logic [NumTorus-1:0] entering;
    bit                  expect_bubble;
    bit                  expect_mark;
    int                  s;
    int                  v;

    for (int o = 0; o < NumPorts; o++) waiting[o] = 1'b0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int t = 0; t < NumSlots; t++) begin
        hint[i][t] = room_mask(i, t);
        for (int o = 0; o < NumPorts; o++) begin
          elig[i][t][o] = eligible(i, t, o);
          if (elig[i][t][o]) waiting[o] = 1'b1;
        end
      end
    end

    // Nominations of this cycle, seen as the slot memory read addresses
    for (int i = 0; i < NumPorts; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!rd_valid[i][b]) continue;
        s = int'(rd_slot[i][b]);
        if (s >= NumSlots || s % 2 != b) begin
          fail($sformatf("input %0d bank %0d reads slot %0d, not a slot of its bank", i, b, s));
          return;
        end
        if (hint[i][s] == '0) begin
          fail($sformatf("input %0d bank %0d nominates slot %0d, pending %b, which has no branch with room",
                         i, b, s, drv_pend[i][s]));
          return;
        end
      end
    end

    // Nomination registers
    for (int i = 0; i < NumPorts; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (nom_valid[i][b] !== prev_rd_valid[i][b] ||
            (nom_valid[i][b] && nom_slot[i][b] !== prev_rd_slot[i][b])) begin
          fail($sformatf("input %0d bank %0d nomination register %0b slot %0d, last cycle's read %0b slot %0d",
                         i, b, nom_valid[i][b], nom_slot[i][b], prev_rd_valid[i][b],
                         prev_rd_slot[i][b]));
          return;
        end
        if (!nom_valid[i][b]) continue;
        s = int'(nom_slot[i][b]);
        if (nom_branch[i][b] == '0 || (nom_branch[i][b] & ~prev_hint[i][s]) != '0) begin
          fail($sformatf("input %0d bank %0d nominates slot %0d for %b, last cycle it had branches %b with room %b",
                         i, b, s, nom_branch[i][b], prev_pend[i][s], prev_hint[i][s]));
          return;
        end
      end
      if (nom_valid[i] == '1 && (nom_branch[i][0] & nom_branch[i][1]) != '0) begin
        fail($sformatf("input %0d banks nominate overlapping outputs %b and %b", i,
                       nom_branch[i][0], nom_branch[i][1]));
        return;
      end
    end

    // Departures: last cycle's nomination, still pending, with room now
    for (int i = 0; i < NumPorts; i++) begin
      expect_bubble = 1'b0;
      for (int b = 0; b < NumBanks; b++) begin
        dep_valid[i][b] = sel_valid[i][b] && depart[i][b] != '0;
        dep_slot[i][b]  = int'(sel_slot[i][b]);
        dep_mask[i][b]  = dep_valid[i][b] ? depart[i][b] : '0;
        if (!dep_valid[i][b]) continue;
        s = dep_slot[i][b];
        if (s >= NumSlots || s % 2 != b) begin
          fail($sformatf("input %0d bank %0d departs slot %0d, not a slot of its bank", i, b, s));
          return;
        end
        if (!prev_rd_valid[i][b] || int'(prev_rd_slot[i][b]) != s) begin
          fail($sformatf("input %0d bank %0d slot %0d departs without a nomination in the previous cycle",
                         i, b, s));
          return;
        end
        if ((depart[i][b] & ~nom_branch[i][b]) != '0) begin
          fail($sformatf("input %0d slot %0d departs on %b, nominated for %b", i, s, depart[i][b],
                         nom_branch[i][b]));
          return;
        end
        if ((depart[i][b] & ~drv_pend[i][s]) != '0) begin
          fail($sformatf("input %0d slot %0d departs on %b outside its pending branches %b", i, s,
                         depart[i][b], drv_pend[i][s]));
          return;
        end
        for (int o = 0; o < NumPorts; o++) begin
          if (!depart[i][b][o]) continue;
          if (!elig[i][s][o]) begin
            fail($sformatf("input %0d slot %0d left on output %0d on VC%0d without room (token %0b, credits %b, nonmark %0b, ej room %0b, mq room %0b)",
                           i, s, o, branch_vc(i, s, o), drv_tok[o],
                           (o < NumTorus) ? drv_avail[o] : 3'b0,
                           (o < NumTorus) ? drv_nonmark[o] : 1'b0, drv_ej_room, drv_mq_room));
            return;
          end
          if (prev_owner_in[o] == i && prev_owner_slot[o] == s) begin
            fail($sformatf("output %0d granted input %0d slot %0d in two cycles in a row", o, i, s));
            return;
          end
          if (s >= Vc2Base && o < NumTorus && straight(i, o) && drv_mark_last[o])
            expect_bubble = 1'b1;
        end
      end
      if (dep_valid[i][0] && dep_valid[i][1] && (dep_mask[i][0] & dep_mask[i][1]) != '0) begin
        fail($sformatf("input %0d banks depart on overlapping outputs %b and %b", i,
                       dep_mask[i][0], dep_mask[i][1]));
        return;
      end
      if (bubble[i] !== expect_bubble) begin
        fail($sformatf("input %0d bubble %0b, expected %0b (departures %b %b)", i, bubble[i],
                       expect_bubble, dep_mask[i][0], dep_mask[i][1]));
        return;
      end
    end

    // One input per output, the grant lines and the column
    for (int o = 0; o < NumPorts; o++) begin
      logic [NumPorts-1:0] expect_grant;
      owner_in[o]   = -1;
      owner_bank[o] = -1;
      owner_slot[o] = -1;
      expect_grant  = '0;
      for (int i = 0; i < NumPorts; i++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (!dep_mask[i][b][o]) continue;
          if (owner_in[o] >= 0) begin
            fail($sformatf("inputs %0d and %0d both left on output %0d", owner_in[o], i, o));
            return;
          end
          owner_in[o]     = i;
          owner_bank[o]   = b;
          owner_slot[o]   = dep_slot[i][b];
          expect_grant[i] = 1'b1;
        end
      end
      expect_mark = owner_in[o] >= 0 && o < NumTorus && owner_slot[o] >= Vc2Base &&
                    straight(owner_in[o], o) && drv_mark_last[o];
      if (grant_bits[o] !== expect_grant || grant_mark[o] !== expect_mark) begin
        fail($sformatf("output %0d grant %b mark %0b, departures give %b mark %0b", o,
                       grant_bits[o], grant_mark[o], expect_grant, expect_mark));
        return;
      end
    end

    for (int o = 0; o < NumTorus; o++) begin
      logic [FlitWidth-1:0] flit;
      if (send_valid[o] !== (owner_in[o] >= 0)) begin
        fail($sformatf("output %0d send_valid %0b with departing input %0d", o, send_valid[o],
                       owner_in[o]));
        return;
      end
      if (owner_in[o] < 0) continue;
      flit = drv_flit[owner_in[o]][owner_slot[o]];
      v    = branch_vc(owner_in[o], owner_slot[o], o);
      if (int'(send_vc[o]) != v || send_flit[o] !== flit) begin
        fail($sformatf("output %0d carries VC%0d flit %h, expected VC%0d flit %h of input %0d slot %0d",
                       o, send_vc[o], send_flit[o], v, flit, owner_in[o], owner_slot[o]));
        return;
      end
    end

    begin
      bit                   expect_ej;
      bit                   expect_mq;
      logic [FlitWidth-1:0] local_flit;
      expect_ej  = 1'b0;
      expect_mq  = 1'b0;
      local_flit = '0;
      if (owner_in[LocalOut] >= 0) begin
        s          = owner_slot[LocalOut];
        local_flit = drv_flit[owner_in[LocalOut]][s];
        expect_ej  = s < Vc2Base;
        expect_mq  = s >= Vc2Base;
      end
      if (ej.push_valid !== expect_ej || (expect_ej && ej.push_flit !== local_flit)) begin
        fail($sformatf("ej push %0b flit %h, expected %0b flit %h", ej.push_valid, ej.push_flit,
                       expect_ej, local_flit));
        return;
      end
      if (mq.push_valid !== expect_mq || (expect_mq && mq.push_flit !== local_flit)) begin
        fail($sformatf("mq push %0b flit %h, expected %0b flit %h", mq.push_valid, mq.push_flit,
                       expect_mq, local_flit));
        return;
      end
    end

    // An output with a live nomination that has room grants one
    for (int o = 0; o < NumPorts; o++) begin
      int live_in;
      live_in = -1;
      for (int i = 0; i < NumPorts; i++) begin
        for (int b = 0; b < NumBanks; b++) begin
          if (!nom_valid[i][b] || !nom_branch[i][b][o]) continue;
          s = int'(nom_slot[i][b]);
          if (prev_owner_in[o] == i && prev_owner_slot[o] == s) begin
            cov_ignored++;
            continue;
          end
          if (!elig[i][s][o]) continue;
          if (kept_out(o, nom_group(i, b, o), i * NumBanks + b)) begin
            cov_kept_out++;
            continue;
          end
          live_in = i;
        end
      end
      if (live_in >= 0 && owner_in[o] < 0) begin
        fail($sformatf("output %0d grants nothing while input %0d nominated it with room", o,
                       live_in));
        return;
      end
    end

    // Handoff wait: a VC2 head that would enter the ring, allowing one register stage
    entering = '0;
    for (int i = 0; i < NumPorts; i++) begin
      for (int o = 0; o < NumTorus; o++) begin
        if (drv_vc2_wait[i][o] && !straight(i, o)) entering[o] = 1'b1;
      end
    end
    for (int o = 0; o < NumTorus; o++) begin
      if (entering[o] && prev_entering[o] && !enter_wait[o]) begin
        fail($sformatf("output %0d enter_wait low while a VC2 head has waited to enter for two cycles",
                       o));
        return;
      end
      if (!entering[o] && !prev_entering[o] && enter_wait[o]) begin
        fail($sformatf("output %0d enter_wait high with no VC2 head waiting to enter", o));
        return;
      end
      if (enter_wait[o]) cov_enter_wait++;
    end

    // Long waits of branches with room, and outputs idle while one waits
    for (int i = 0; i < NumPorts; i++) begin
      for (int t = 0; t < NumSlots; t++) begin
        for (int o = 0; o < NumPorts; o++) begin
          if (!drv_pend[i][t][o] || owner_in[o] == i && owner_slot[o] == t) wait_count[i][t][o] = 0;
          else if (elig[i][t][o]) wait_count[i][t][o]++;
          if (wait_count[i][t][o] > longest_wait) longest_wait = wait_count[i][t][o];
          if (wait_count[i][t][o] > starve_limit) begin
            fail($sformatf("input %0d slot %0d branch to output %0d had room for %0d cycles without leaving",
                           i, t, o, starve_limit));
            return;
          end
        end
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      if (owner_in[o] >= 0 || !waiting[o]) idle_count[o] = 0;
      else idle_count[o]++;
      if (idle_count[o] > starve_limit) begin
        fail($sformatf("output %0d idle for %0d cycles while a branch with room waits", o,
                       starve_limit));
        return;
      end
    end

    // Coverage
    for (int i = 0; i < NumPorts; i++) begin
      if (dep_valid[i][0] && dep_valid[i][1]) cov_two_banks++;
      for (int b = 0; b < NumBanks; b++) if ($countones(dep_mask[i][b]) > 1) cov_multicast++;
    end
    for (int o = 0; o < NumTorus; o++) begin
      if (drv_tok[o]) begin
        for (int i = 0; i < NumPorts; i++) begin
          for (int t = 0; t < Vc2Base; t++) if (hint[i][t][o]) cov_token_block++;
        end
      end
      if (drv_avail[o][2] && !drv_nonmark[o] && !drv_tok[o]) begin
        for (int i = 0; i < NumPorts; i++) begin
          if (entering[o] && drv_vc2_wait[i][o] && !straight(i, o)) cov_mark_refused++;
        end
      end
      if (owner_in[o] >= 0 && owner_slot[o] >= Vc2Base && straight(owner_in[o], o) &&
          !drv_nonmark[o] && !drv_mark_last[o])
        cov_serving_straight++;
    end

    owe_update();

    // Remember this cycle
    prev_rd_valid = rd_valid;
    prev_rd_slot  = rd_slot;
    prev_entering = entering;
    for (int i = 0; i < NumPorts; i++) begin
      for (int t = 0; t < NumSlots; t++) begin
        prev_pend[i][t] = drv_pend[i][t];
        prev_hint[i][t] = hint[i][t];
      end
    end
    for (int o = 0; o < NumPorts; o++) begin
      prev_owner_in[o]   = owner_in[o];
      prev_owner_slot[o] = owner_slot[o];
    end
  endtask

  task automatic schedule_return(int o, int v, bit with_bubble);
    credit_return_t entry;
    if (!auto_return[o][v]) return;
    entry.due    = cycle + return_min + below(return_max - return_min + 1);
    entry.port   = o;
    entry.vc     = v;
    entry.bubble = with_bubble;
    returns.push_back(entry);
  endtask

  // Model update after the checks of a cycle
  task automatic apply_cycle();
    int s;
    int v;
    logic [FlitWidth-1:0] flit;

    for (int i = 0; i < NumPorts; i++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (!dep_valid[i][b]) continue;
        s    = dep_slot[i][b];
        flit = drv_flit[i][s];
        if (s >= Vc2Base) begin
          if (int'(flit[27:0]) != vc2_out_seq[i] % (1 << 28) || int'(flit[31:28]) != i) begin
            fail($sformatf("input %0d sent VC2 flit %h out of order, expected sequence %0d", i,
                           flit, vc2_out_seq[i]));
            return;
          end
          vc2_out_seq[i]++;
        end
        for (int o = 0; o < NumPorts; o++) if (depart[i][b][o]) served[i][o]++;
        pend_m[i][s] &= ~depart[i][b];
        if (pend_m[i][s] == '0) begin
          occupied[i][s] = 1'b0;
          freed_at[i][s] = cycle;
          if (s >= Vc2Base) void'(vc2_queue[i].pop_front());
        end
      end
    end

    // Credits of sent flits and tokens
    for (int o = 0; o < NumTorus; o++) begin
      if (drv_tok[o]) begin
        credits[o][0]--;
        schedule_return(o, 0, 1'b0);
      end
      if (owner_in[o] >= 0) begin
        busy[o]++;
        v = branch_vc(owner_in[o], owner_slot[o], o);
        credits[o][v]--;
        if (credits[o][v] < 0) begin
          fail($sformatf("output %0d VC%0d credit counter below zero", o, v));
          return;
        end
        if (v == 2 && drv_mark_last[o]) begin
          mark[o] = 1'b0;
          cov_mark_taken++;
        end
        schedule_return(o, v, v == 2 && drv_mark_last[o]);
      end
    end

    // Local output queues
    if (owner_in[LocalOut] >= 0) busy[LocalOut]++;
    if (ej.push_valid || drv_tok[LocalOut]) ej_count++;
    if (mq.push_valid && !is_response(mq.push_flit)) mq_count++;
    if (ej_count > 0 && chance(ej_pop_percent)) ej_count--;
    if (mq_count > 0 && chance(mq_pop_percent)) mq_count--;

    // Credit returns that are due
    for (int n = returns.size() - 1; n >= 0; n--) begin
      if (returns[n].due <= cycle) begin
        credits[returns[n].port][returns[n].vc]++;
        if (returns[n].bubble) mark[returns[n].port] = 1'b1;
        returns.delete(n);
      end
    end

    for (int o = 0; o < NumPorts; o++) tok_m[o] = 1'b0;
  endtask

  // Checks and model update at every falling edge, drive at every rising edge
  int checked_cycle;
  bit running;

  always @(negedge clk) begin
    if (running && !finished) begin
      cycle++;
      if (cycle > max_cycles) fail($sformatf("watchdog after %0d cycles", max_cycles));
      check_cycle();
      if (!finished) apply_cycle();
      checked_cycle = cycle;
    end
  end

  always @(posedge clk) begin
    publish();
    drive();
  end

  // Test code runs after the checks and sets up the next cycle
  task automatic next_cycle();
    int target;
    target = cycle + 1;
    wait (checked_cycle >= target);
  endtask

  // Marks are dropped while draining, because an entering VC2 flit behind a
  // marked single credit would otherwise wait for a bubble that never comes.
  task automatic drain(int limit);
    int  waited = 0;
    bit  empty;
    do begin
      next_cycle();
      for (int o = 0; o < NumTorus; o++) begin
        mark[o]    = 1'b0;
        serving[o] = 1'b0;
      end
      waited++;
      empty = 1'b1;
      for (int i = 0; i < NumPorts; i++) if (!input_empty(i)) empty = 1'b0;
    end while (!empty && waited < limit && !finished);
    if (!empty) fail($sformatf("slots still pending after %0d drain cycles", limit));
  endtask

  // Departure of this cycle from input i on output o, or -1
  function automatic int left_on(int i, int o);
    return (owner_in[o] == i) ? owner_slot[o] : -1;
  endfunction

  // Random traffic
  function automatic logic [NumPorts-1:0] random_branches(int i, int pool);
    logic [NumPorts-1:0] branches;
    do branches = NumPorts'(rand32()) & legal_branches(i, pool); while (branches == '0);
    return branches;
  endfunction

  function automatic int random_mgmt_output(int i);
    int o;
    do o = below(NumPorts); while (!legal_mgmt(i, o));
    return o;
  endfunction

  task automatic random_fill(int fill_percent, int vc2_percent);
    for (int i = 0; i < NumPorts; i++) begin
      if (!chance(fill_percent)) continue;
      if (chance(vc2_percent)) begin
        void'(put_mgmt(i, random_mgmt_output(i), chance(50)));
      end else begin
        int pool;
        pool = (i == PortLocal) ? 0 : below(2);
        void'(put_spike(i, pool, random_branches(i, pool)));
      end
    end
  endtask

  task automatic random_tokens(int percent);
    for (int o = 0; o < NumTorus; o++) begin
      tok_m[o] = credits[o][0] > 0 && chance(percent);
    end
    tok_m[PortLocal] = ej_count < EjDepth && chance(percent);
  endtask

  // Another output's request is served on the last VC2 credit now and then
  task automatic random_serving(int percent);
    for (int o = 0; o < NumTorus; o++) begin
      if (serving[o]) serving[o] = !chance(20);
      else serving[o] = chance(percent);
    end
  endtask

  // Tests
  task automatic test_eligibility();
    int fill_percent;
    int vc2_percent;
    int token_percent;
    int serve_percent;
    for (int phase = 0; phase < 10 && !finished; phase++) begin
      for (int o = 0; o < NumTorus; o++) set_credits(o, 1 + below(MaxCredits), chance(50));
      fill_percent   = 10 + below(91);
      vc2_percent    = below(60);
      token_percent  = below(8);
      serve_percent  = below(6);
      ej_pop_percent = 5 + below(96);
      mq_pop_percent = 5 + below(96);
      return_min     = 1;
      return_max     = 1 + below(12);
      repeat (2000) begin
        next_cycle();
        random_fill(fill_percent, vc2_percent);
        random_tokens(token_percent);
        random_serving(serve_percent);
      end
      ej_pop_percent = 100;
      mq_pop_percent = 100;
      drain(2000);
      returns.delete();
      for (int o = 0; o < NumTorus; o++) set_credits(o, MaxCredits, 1'b0);
    end
    $display("slots leaving on several outputs %0d, inputs leaving from both banks %0d, nominations of a just-granted slot %0d, nominations kept out by an owed requester %0d",
             cov_multicast, cov_two_banks, cov_ignored, cov_kept_out);
    $display("VC2 marks taken %0d, entering VC2 heads refused the mark %0d, straight VC2 flits on a served request's credit %0d, token blocks %0d, enter_wait cycles %0d",
             cov_mark_taken, cov_mark_refused, cov_serving_straight, cov_token_block,
             cov_enter_wait);
    if (cov_multicast == 0 || cov_two_banks == 0 || cov_ignored == 0 || cov_mark_taken == 0 ||
        cov_mark_refused == 0 || cov_token_block == 0 || cov_enter_wait == 0)
      fail("stimulus did not reach multicast, both banks, repeated nomination, mark, handoff wait and token cases");
  endtask

  // West input, slot A to east on VC1 and north, slot B to east on VC0
  task automatic test_r1_case();
    int covered;
    int a_left;
    int s;

    clear_model();
    set_credits(PortEast, MaxCredits, 1'b0);
    set_credits(PortNorth, 2, 1'b0);
    credits[PortEast][1] = 0;
    return_min = 1;
    return_max = 10;
    covered = 0;
    for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 1, 5'b00101));
    for (int cyc = 0; cyc < 600 && !finished; cyc++) begin
      next_cycle();
      s = left_on(PortWest, PortEast);
      if (s >= 0) begin
        if (s >= PoolSlots) begin
          fail("slot A left on east without an east VC1 credit");
          return;
        end
        for (int t = PoolSlots; t < 2 * PoolSlots; t++) if (pend_m[PortWest][t][PortEast]) covered++;
      end
      while (put_spike(PortWest, 0, 5'b00001)) begin
      end
      if (cyc == 300) for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 1, 5'b00101));
      credits[PortEast][1] = 0;
    end
    if (covered == 0) begin
      fail("east never granted west for slot B while slot A waited for east");
      return;
    end
    for (int t = PoolSlots; t < 2 * PoolSlots; t++) begin
      if (!occupied[PortWest][t] || pend_m[PortWest][t] != 5'b00001) begin
        fail($sformatf("slot %0d should hold only its east branch, pending %b", t,
                       pend_m[PortWest][t]));
        return;
      end
    end

    // East VC1 credit appears
    credits[PortEast][1] = 1;
    a_left = 0;
    for (int cyc = 0; cyc < 400 && a_left < 8 && !finished; cyc++) begin
      next_cycle();
      if (left_on(PortWest, PortEast) >= int'(PoolSlots)) a_left++;
      while (put_spike(PortWest, 0, 5'b00001)) begin
      end
    end
    if (a_left != 8) begin
      fail($sformatf("only %0d of 8 A slots left on east after the VC1 credit returned", a_left));
      return;
    end
    drain(200);
    $display("torus variant: %0d cycles with B on east while A waited", covered);

    // Local variant: slot A to local and north with a full ejection queue
    clear_model();
    set_credits(PortNorth, 2, 1'b0);
    return_min = 1;
    return_max = 10;
    ej_count = EjDepth;
    ej_pop_percent = 0;
    covered = 0;
    for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 0, 5'b10100));
    for (int cyc = 0; cyc < 600 && !finished; cyc++) begin
      next_cycle();
      s = left_on(PortWest, LocalOut);
      if (s >= 0) begin
        if (s < Vc2Base) begin
          fail("slot A left on local with the ejection queue full");
          return;
        end
        for (int t = 0; t < PoolSlots; t++) if (pend_m[PortWest][t][PortLocal]) covered++;
      end
      while (put_mgmt(PortWest, PortLocal, chance(50)) >= 0) begin
      end
      if (cyc == 300) for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 0, 5'b10100));
    end
    if (covered == 0) begin
      fail("local never granted west for a VC2 flit while slot A waited for local");
      return;
    end
    for (int t = 0; t < PoolSlots; t++) begin
      if (!occupied[PortWest][t] || pend_m[PortWest][t] != 5'b10000) begin
        fail($sformatf("slot %0d should hold only its local branch, pending %b", t,
                       pend_m[PortWest][t]));
        return;
      end
    end
    ej_pop_percent = 100;
    a_left = 0;
    for (int cyc = 0; cyc < 400 && a_left < 8 && !finished; cyc++) begin
      next_cycle();
      s = left_on(PortWest, LocalOut);
      if (s >= 0 && s < Vc2Base) a_left++;
      while (put_mgmt(PortWest, PortLocal, chance(50)) >= 0) begin
      end
    end
    if (a_left != 8) begin
      fail($sformatf("only %0d of 8 A slots left on local after the queue drained", a_left));
      return;
    end
    drain(200);
    $display("local variant: %0d cycles with a VC2 flit on local while A waited", covered);
  endtask

  // North output with VC0 from east and west and VC1 straight from south.
  // One VC0 credit returns to north in every second cycle and stays until a
  // flit takes it. The group arbiter alternates VC0 and VC1 while both ask.
  // South's two banks take north in turn, and a south slot that loses to VC0
  // is held. When the held slot loses again its bank is owed and keeps the
  // other bank out of VC1 for one cycle, so south can go two cycles in a row
  // without a grant (lost to VC0, then kept out) and is served in the third.
  // East and west must stay inside the bound of 8.
  task automatic starvation_s5();
    int last[NumPorts];
    int gap[NumPorts];
    int limit[NumPorts];
    int watched[3] = '{PortEast, PortWest, PortSouth};

    clear_model();
    limit[PortEast]  = 8;
    limit[PortWest]  = 8;
    limit[PortSouth] = 3;
    for (int i = 0; i < NumPorts; i++) begin
      last[i] = 0;
      gap[i]  = 0;
    end
    credits[PortNorth][0] = 0;
    credits[PortNorth][2] = 0;
    auto_return[PortNorth][0] = 1'b0;
    auto_return[PortNorth][1] = 1'b0;
    for (int cyc = 0; cyc < 4000 && !finished; cyc++) begin
      next_cycle();
      for (int i = 0; i < NumPorts; i++) if (left_on(i, PortNorth) >= 0) last[i] = cyc;
      if (cyc > 20) begin
        foreach (watched[n]) begin
          int i = watched[n];
          if (cyc - last[i] > gap[i]) gap[i] = cyc - last[i];
          if (cyc - last[i] >= limit[i]) begin
            fail($sformatf("input %0d not served on north for %0d cycles (bound %0d)", i,
                           cyc - last[i], limit[i]));
            return;
          end
        end
      end
      while (put_spike(PortEast, 0, 5'b00100)) begin
      end
      while (put_spike(PortWest, 0, 5'b00100)) begin
      end
      while (put_spike(PortSouth, 1, 5'b00100)) begin
      end
      if (cycle % 2 == 1 && credits[PortNorth][0] < init_credits[PortNorth]) credits[PortNorth][0]++;
      credits[PortNorth][1] = MaxCredits;
      credits[PortNorth][2] = 0;
    end
    auto_return[PortNorth][0] = 1'b1;
    auto_return[PortNorth][1] = 1'b1;
    set_credits(PortNorth, MaxCredits, 1'b0);
    drain(400);
    $display("north grants: east %0d, west %0d, south %0d; longest waits %0d, %0d, %0d cycles",
             served[PortEast][PortNorth], served[PortWest][PortNorth],
             served[PortSouth][PortNorth], gap[PortEast], gap[PortWest], gap[PortSouth]);
  endtask

  // West holds a single flit for north while east and south keep north busy
  // in every cycle, first a spike on VC0, then a VC2 head against both spike VCs
  task automatic starvation_p6();
    int single;
    int put_cycle;
    int longest;
    int rounds;
    int waited;
    bit vc2;

    clear_model();
    return_min = 1;
    return_max = 3;
    longest = 0;
    rounds = 0;
    single = -1;
    put_cycle = 0;
    for (int cyc = 0; cyc < 6000 && !finished; cyc++) begin
      next_cycle();
      vc2 = cyc >= 3000;
      if (single >= 0) begin
        waited = cycle - put_cycle;
        if (left_on(PortWest, PortNorth) == single) begin
          if (waited > longest) longest = waited;
          rounds++;
          single = -1;
        end else if (waited > starve_limit) begin
          fail($sformatf("west %s in slot %0d waited %0d cycles for north, which east and south keep busy",
                         vc2 ? "VC2 head" : "spike", single, waited));
          return;
        end
      end
      if (single < 0 && input_empty(PortWest) && chance(30)) begin
        single = vc2 ? put_mgmt(PortWest, PortNorth, chance(50))
                     : put_spike_bank(PortWest, 0, below(2), 5'b00100);
        put_cycle = cycle + 1;
      end
      while (put_spike(PortEast, 0, 5'b00100)) begin
      end
      while (put_spike(PortSouth, 1, 5'b00100)) begin
      end
    end
    $display("west single flits served on north %0d, longest wait %0d cycles", rounds, longest);
    if (rounds < 100) fail($sformatf("only %0d single west flits were served", rounds));
  endtask

  task automatic test_starvation_case();
    starvation_s5();
    if (!finished) starvation_p6();
  endtask

  // A multicast slot with one output that never has room
  task automatic test_blocked_sibling();
    int i;
    int blocked;
    int pool;
    int slot_index;
    int others;
    logic [NumPorts-1:0] siblings;
    logic [NumTorus-1:0] vc1;
    logic [NumPorts-1:0] legal;

    for (int round = 0; round < 40 && !finished; round++) begin
      clear_model();
      return_min = 1;
      return_max = 6;
      i     = below(NumPorts);
      pool  = (i == PortLocal) ? 0 : below(2);
      legal = legal_branches(i, pool);
      do blocked = below(NumPorts); while (!legal[blocked]);
      do siblings = NumPorts'(rand32()) & legal & ~(NumPorts'(1) << blocked); while (siblings == '0);
      vc1 = rule_vc1(i, pool);
      if (blocked != PortLocal) credits[blocked][int'(vc1[blocked])] = 0;
      slot_index = free_slot(i, pool);
      void'(put_spike(i, pool, siblings | (NumPorts'(1) << blocked)));
      if (blocked == PortLocal) begin
        ej_count = EjDepth;
        ej_pop_percent = 0;
      end

      others = 0;
      for (int cyc = 0; cyc < 300 && !finished; cyc++) begin
        next_cycle();
        for (int b = 0; b < NumBanks; b++) if (dep_valid[i][b] && dep_slot[i][b] != slot_index) others++;
        if (cyc == 150 && pend_m[i][slot_index] != (NumPorts'(1) << blocked)) begin
          fail($sformatf("round %0d: input %0d slot %0d still pending %b after 150 cycles, only output %0d is blocked",
                         round, i, slot_index, pend_m[i][slot_index], blocked));
          return;
        end
        if (blocked != PortLocal) credits[blocked][int'(vc1[blocked])] = 0;
        for (int j = 0; j < NumPorts; j++) begin
          logic [NumPorts-1:0] branches;
          int                  other_pool;
          other_pool = (j == PortLocal) ? 0 : below(2);
          branches   = NumPorts'(rand32()) & legal_branches(j, other_pool) & ~(NumPorts'(1) << blocked);
          if (branches != '0) void'(put_spike(j, other_pool, branches));
        end
      end
      // The other slots of a Y input have one output left, shared with up to
      // four other inputs, so the rate figure holds only for the other inputs.
      if (others < (is_y_port(PortWidth'(i)) ? 1 : 60)) begin
        fail($sformatf("round %0d: other slots of input %0d left only %0d times in 300 cycles",
                       round, i, others));
        return;
      end

      // Room returns
      ej_pop_percent = 100;
      if (blocked != PortLocal) credits[blocked][int'(vc1[blocked])] = init_credits[blocked];
      drain(400);
    end
  endtask

  // VC2 flits of every input with few VC2 credits and the critical bubble
  task automatic test_vc2_order();
    int o;
    for (int phase = 0; phase < 5 && !finished; phase++) begin
      clear_model();
      for (int t = 0; t < NumTorus; t++) set_credits(t, 1 + below(3), chance(50));
      return_min     = 1;
      return_max     = 2 + below(10);
      mq_pop_percent = 20 + below(81);
      repeat (3000) begin
        next_cycle();
        for (int i = 0; i < NumPorts; i++) begin
          if (chance(60)) begin
            o = random_mgmt_output(i);
            void'(put_mgmt(i, o, chance(40)));
          end
          if (chance(20)) void'(put_spike(i, 0, random_branches(i, 0)));
        end
      end
      mq_pop_percent = 100;
      drain(2000);
    end
    $display("VC2 marks taken by continuing flits %0d, entering heads refused the mark %0d",
             cov_mark_taken, cov_mark_refused);
    for (int i = 0; i < NumPorts; i++) begin
      if (vc2_out_seq[i] != vc2_in_seq[i]) begin
        fail($sformatf("input %0d sent %0d of %0d VC2 flits", i, vc2_out_seq[i], vc2_in_seq[i]));
        return;
      end
    end
    if (cov_mark_taken == 0 || cov_mark_refused == 0) fail("the critical bubble was never exercised");
  endtask

  // Saturation traffic with every input full. Every output must be busy in
  // 70% of the cycles, the requirement of the saturation load.
  task automatic test_throughput();
    int window;
    int pick;
    real share;
    logic [NumPorts-1:0] branch;
    string names[NumPorts] = '{"east", "west", "north", "south", "local"};

    clear_model();
    return_min = 4;
    return_max = 4;
    window = 20000;
    for (int cyc = 0; cyc < 200 + window && !finished; cyc++) begin
      next_cycle();
      if (cyc == 200) for (int o = 0; o < NumPorts; o++) busy[o] = 0;
      for (int i = 0; i < NumPorts; i++) begin
        do begin
          pick = below(4);
          case (i)
            PortEast:  branch = (pick < 2) ? 5'b00010 : (pick == 2) ? 5'b00100 : 5'b01000;
            PortWest:  branch = (pick < 2) ? 5'b00001 : (pick == 2) ? 5'b00100 : 5'b01000;
            PortNorth: branch = (pick < 2) ? 5'b01000 : 5'b10000;
            PortSouth: branch = (pick < 2) ? 5'b00100 : 5'b10000;
            default:   branch = (pick < 2) ? 5'b00001 : 5'b00010;
          endcase
        end while (put_spike(i, 0, branch));
      end
    end
    $display("output busy over %0d cycles: east %0.3f, west %0.3f, north %0.3f, south %0.3f, local %0.3f",
             window, real'(busy[PortEast]) / window, real'(busy[PortWest]) / window,
             real'(busy[PortNorth]) / window, real'(busy[PortSouth]) / window,
             real'(busy[PortLocal]) / window);
    for (int o = 0; o < NumPorts; o++) begin
      share = real'(busy[o]) / window;
      if (share < 0.70) begin
        fail($sformatf("%s busy in %0.3f of the cycles, below 0.70", names[o], share));
        return;
      end
    end
  endtask

  // Two outputs that both want the same input in every cycle are served in turn
  task automatic test_accept_rotation();
    int total;
    clear_model();
    for (int cyc = 0; cyc < 2000 && !finished; cyc++) begin
      next_cycle();
      while (put_spike(PortEast, 0, 5'b00010)) begin
      end
      while (put_spike(PortEast, 1, 5'b00100)) begin
      end
    end
    total = served[PortEast][PortWest] + served[PortEast][PortNorth];
    $display("east input served west %0d and north %0d times", served[PortEast][PortWest],
             served[PortEast][PortNorth]);
    if (served[PortEast][PortWest] * 10 < total * 4 || served[PortEast][PortNorth] * 10 < total * 4)
      fail($sformatf("east input served west %0d and north %0d times, expected turns",
                     served[PortEast][PortWest], served[PortEast][PortNorth]));
  endtask

  // Both banks of west hold spikes only for north while east keeps north busy.
  // First the slots go where the input port would put them, then one bank is
  // kept full and the other gets one slot at a time. While a slot of one bank
  // waits, the other bank may be granted north only once.
  task automatic test_bank_order();
    int bank_served[NumBanks];
    int watched;
    int watched_bank;
    int visible;
    int other_grants;
    int most_other;
    int longest;
    int rounds;
    int s;

    clear_model();
    return_min = 2;
    return_max = 2;
    bank_served[0] = 0;
    bank_served[1] = 0;
    for (int cyc = 0; cyc < 3000 && !finished; cyc++) begin
      next_cycle();
      s = left_on(PortWest, PortNorth);
      if (s >= 0) bank_served[s%2]++;
      while (put_spike(PortWest, 0, 5'b00100)) begin
      end
      while (put_spike(PortEast, 0, 5'b00100)) begin
      end
    end
    $display("west on north from bank 0 %0d times, from bank 1 %0d times", bank_served[0],
             bank_served[1]);
    if (bank_served[0] == 0 || bank_served[1] == 0) begin
      fail($sformatf("west served north from bank 0 %0d and bank 1 %0d times", bank_served[0],
                     bank_served[1]));
      return;
    end
    drain(400);

    most_other = 0;
    longest = 0;
    rounds = 0;
    for (int half = 0; half < 2 && !finished; half++) begin
      watched_bank = 1 - half;
      watched = -1;
      visible = 0;
      other_grants = 0;
      for (int cyc = 0; cyc < 3000 && !finished; cyc++) begin
        next_cycle();
        s = left_on(PortWest, PortNorth);
        if (watched >= 0) begin
          if (s == watched) begin
            if (cycle - visible > longest) longest = cycle - visible;
            rounds++;
            watched = -1;
          end else begin
            if (s >= 0 && cycle > visible) other_grants++;
            if (other_grants > most_other) most_other = other_grants;
            if (other_grants > 1) begin
              fail($sformatf("west bank %0d was granted north %0d times while slot %0d of bank %0d waited with room since cycle %0d",
                             1 - watched_bank, other_grants, watched, watched_bank, visible));
              return;
            end
          end
        end
        if (watched < 0 && chance(40)) begin
          watched = put_spike_bank(PortWest, 0, watched_bank, 5'b00100);
          visible = cycle + 1;
          other_grants = 0;
        end
        while (put_spike_bank(PortWest, 0, 1 - watched_bank, 5'b00100) >= 0) begin
        end
        while (put_spike(PortEast, 0, 5'b00100)) begin
        end
      end
      drain(400);
    end
    $display("single slots served %0d, longest wait %0d cycles, most grants of the other bank during a wait %0d",
             rounds, longest, most_other);
    if (rounds < 100) fail($sformatf("only %0d single slots were served", rounds));
  endtask

  // West bank 0 holds one VC0-pool spike for local next to a steady stream of
  // VC1-pool spikes of the same bank for local, and east bank 0 asks for local
  // in every cycle. Both pools share the ejection queue, so a grant of the
  // stream must not end the owed flag of the held spike. The spike must leave
  // within 200 cycles, far inside the progress bound, in every round.
  task automatic test_local_pool_starvation();
    int limit;
    int tracked;
    int put_cycle;
    int waited;
    int longest;
    int offset;
    int west_stream;
    int east_stream;

    clear_model();
    limit = 200;
    longest = 0;
    west_stream = 0;
    east_stream = 0;
    for (int round = 0; round < 16 && !finished; round++) begin
      tracked = -1;
      offset = 1 + below(8);
      for (int cyc = 0; !finished; cyc++) begin
        next_cycle();
        if (left_on(PortEast, LocalOut) >= 0) east_stream++;
        if (left_on(PortWest, LocalOut) >= int'(PoolSlots)) west_stream++;

        // Tracked spike
        if (tracked >= 0) begin
          waited = cycle - put_cycle;
          if (left_on(PortWest, LocalOut) == tracked) begin
            if (waited > longest) longest = waited;
            break;
          end
          if (waited >= limit) begin
            fail($sformatf("round %0d: west slot %0d (VC0 pool, local only) waited %0d cycles for local beside the VC1-pool stream of its bank, limit %0d",
                           round, tracked, waited, limit));
            return;
          end
        end else if (cyc == offset) begin
          tracked = put_spike_bank(PortWest, 0, 0, 5'b10000);
          if (tracked < 0) begin
            fail("no free VC0-pool slot in west bank 0");
            return;
          end
          put_cycle = cycle + 1;
        end

        // Streams, refilled as soon as a slot is free
        while (put_spike_bank(PortWest, 1, 0, 5'b10000) >= 0) begin
        end
        while (put_spike_bank(PortEast, 0, 0, 5'b10000) >= 0) begin
        end
      end
    end
    drain(400);
    $display("tracked west spikes served on local in 16 rounds, longest wait %0d cycles; stream grants: west VC1 pool %0d, east %0d",
             longest, west_stream, east_stream);
    if (!finished && (west_stream == 0 || east_stream == 0))
      fail("the west VC1-pool stream or the east stream was never granted local");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "eligibility";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("starve_limit=%d", starve_limit)) starve_limit = 1000;
    rng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    if (rng_state == 0) rng_state = 1;
    finished      = 1'b0;
    cycle         = 0;
    checked_cycle = 0;
    serial        = 0;
    prev_rd_valid = '0;
    prev_rd_slot  = '0;
    prev_entering = '0;
    drv_read      = '0;
    for (int i = 0; i < NumPorts; i++) begin
      vc2_in_seq[i]  = 0;
      vc2_out_seq[i] = 0;
      busy[i]        = 0;
      idle_count[i]  = 0;
      prev_owner_in[i]   = -1;
      prev_owner_slot[i] = -1;
      for (int o = 0; o < NumPorts; o++) served[i][o] = 0;
      for (int s = 0; s < NumSlots; s++) begin
        freed_at[i][s]  = -10;
        prev_pend[i][s] = '0;
        prev_hint[i][s] = '0;
        for (int o = 0; o < NumPorts; o++) wait_count[i][s][o] = 0;
      end
    end
    owe_reset();
    longest_wait         = 0;
    cov_multicast        = 0;
    cov_two_banks        = 0;
    cov_ignored          = 0;
    cov_kept_out         = 0;
    cov_mark_taken       = 0;
    cov_mark_refused     = 0;
    cov_serving_straight = 0;
    cov_token_block      = 0;
    cov_enter_wait       = 0;
    running = 1'b0;
    clear_model();

    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    running <= 1'b1;
    next_cycle();

    case (test_name)
      "eligibility":           test_eligibility();
      "r1_case":               test_r1_case();
      "starvation_case":       test_starvation_case();
      "blocked_sibling":       test_blocked_sibling();
      "vc2_order":             test_vc2_order();
      "throughput":            test_throughput();
      "accept_rotation":       test_accept_rotation();
      "bank_order":            test_bank_order();
      "local_pool_starvation": test_local_pool_starvation();
      default:                 fail("unknown test");
    endcase
    if (!finished) pass();
  end

endmodule
