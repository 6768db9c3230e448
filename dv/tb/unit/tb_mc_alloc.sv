// Unit testbench of the multicast allocator and the crossbar

module tb_mc_alloc;
  import fa_pkg::*;

  localparam int unsigned PoolSlots = SlotsPerVc;
  localparam int unsigned Vc2Base = 2 * SlotsPerVc;
  localparam int unsigned EjDepth = 4;
  localparam int unsigned MqDepth = 4;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Design under test
  fa_slot_if slot[NumPorts] ();
  fa_out_if  out [NumTorus] ();
  fa_ej_if   ej ();
  fa_mq_if   mq ();
  fa_tok_if  tok ();
  fa_xbar_if xbar ();

  fa_mc_alloc u_mc_alloc (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot),
      .out  (out),
      .ej   (ej),
      .mq   (mq),
      .tok  (tok),
      .xbar (xbar)
  );

  fa_crossbar u_crossbar (
      .xbar(xbar),
      .slot(slot),
      .out (out),
      .ej  (ej),
      .mq  (mq)
  );

  // Values seen by the design, changed only at the rising edge
  logic [NumPorts-1:0][NumSlots-1:0][NumPorts-1:0] drv_pend;
  logic [NumPorts-1:0][NumSlots-1:0][NumTorus-1:0] drv_vc1;
  logic [NumPorts-1:0]                             drv_vc2_resp;
  logic [FlitWidth-1:0]                            drv_flit     [NumPorts][NumSlots];
  logic [NumTorus-1:0][NumVcs-1:0]                 drv_avail;
  logic [NumTorus-1:0]                             drv_nonmark;
  logic [NumTorus-1:0]                             drv_mark_last;
  logic                                            drv_ej_room;
  logic                                            drv_mq_room;
  logic [NumPorts-1:0]                             drv_tok;

  // Next values, computed at the falling edge
  logic [NumPorts-1:0][NumSlots-1:0][NumPorts-1:0] nxt_pend;
  logic [NumPorts-1:0][NumSlots-1:0][NumTorus-1:0] nxt_vc1;
  logic [NumPorts-1:0]                             nxt_vc2_resp;
  logic [FlitWidth-1:0]                            nxt_flit     [NumPorts][NumSlots];
  logic [NumTorus-1:0][NumVcs-1:0]                 nxt_avail;
  logic [NumTorus-1:0]                             nxt_nonmark;
  logic [NumTorus-1:0]                             nxt_mark_last;
  logic                                            nxt_ej_room;
  logic                                            nxt_mq_room;
  logic [NumPorts-1:0]                             nxt_tok;

  // Design outputs
  logic [NumPorts-1:0]                             sel_valid;
  logic [NumPorts-1:0][SlotWidth-1:0]              sel_slot;
  logic [NumPorts-1:0][NumPorts-1:0]               depart;
  logic [NumPorts-1:0]                             bubble;
  logic [NumTorus-1:0]                             send_valid;
  logic [NumTorus-1:0][VcWidth-1:0]                send_vc;
  logic [NumTorus-1:0][FlitWidth-1:0]              send_flit;

  for (genvar i = 0; i < NumPorts; i++) begin : g_slot
    assign slot[i].pend     = drv_pend[i];
    assign slot[i].vc1      = drv_vc1[i];
    assign slot[i].vc2_resp = drv_vc2_resp[i];
    assign slot[i].sel_flit = drv_flit[i][slot[i].sel_slot];
    assign sel_valid[i]     = slot[i].sel_valid;
    assign sel_slot[i]      = slot[i].sel_slot;
    assign depart[i]        = slot[i].depart;
    assign bubble[i]        = slot[i].bubble;
  end

  for (genvar o = 0; o < NumTorus; o++) begin : g_out
    assign out[o].cred_avail   = drv_avail[o];
    assign out[o].cred_nonmark = drv_nonmark[o];
    assign out[o].mark_last = drv_mark_last[o];
    assign send_valid[o]       = out[o].send_valid;
    assign send_vc[o]          = out[o].send_vc;
    assign send_flit[o]        = out[o].send_flit;
  end

  assign ej.room    = drv_ej_room;
  assign mq.room    = drv_mq_room;
  assign tok.valid  = drv_tok;
  assign tok.vc1    = '0;
  assign tok.parity = 1'b0;

  // Test control
  string       test_name;
  int unsigned seed;
  int          cycle;
  int          max_cycles;
  int          starve_limit;
  bit          finished;
  logic [63:0] rng_state;

  // Slot model per input
  bit                   occupied[NumPorts][NumSlots];
  logic [NumPorts-1:0]  pend_m  [NumPorts][NumSlots];
  logic [NumTorus-1:0]  vc1_m   [NumPorts][NumSlots];
  logic [FlitWidth-1:0] flit_m  [NumPorts][NumSlots];
  int                   vc2_head [NumPorts];
  int                   vc2_count[NumPorts];

  // Output, ejection and management queue model
  int credits     [NumTorus][NumVcs];
  int init_credits[NumTorus];
  bit mark        [NumTorus];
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

  // Per-cycle record of departures
  bit                  dep_valid[NumPorts];
  int                  dep_slot [NumPorts];
  logic [NumPorts-1:0] dep_mask [NumPorts];
  logic [FlitWidth-1:0] dep_flit[NumPorts];

  // Statistics
  int unsigned serial;
  int          busy        [NumPorts];
  int          served      [NumPorts][NumPorts];
  int          wait_count  [NumPorts][NumSlots][NumPorts];
  int          vc2_in_seq  [NumPorts];
  int          vc2_out_seq [NumPorts];
  int          cov_multicast;
  int          cov_mark_taken;
  int          cov_mark_refused;
  int          cov_token_block;
  int          cov_ride_along;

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

  // Branch eligibility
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

  function automatic bit eligible(int i, int s, int o);
    int v;
    if (!drv_pend[i][s][o] || drv_tok[o]) return 1'b0;
    v = branch_vc(i, s, o);
    if (o == PortLocal) return (v == 2) ? (drv_vc2_resp[i] || drv_mq_room) : drv_ej_room;
    if (v < 2) return drv_avail[o][v];
    return straight(i, o) ? drv_avail[o][2] : drv_nonmark[o];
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

  // Slot writes
  function automatic int free_slot(int i, int pool);
    for (int index = 0; index < PoolSlots; index++) begin
      if (!occupied[i][pool*PoolSlots+index]) return pool * PoolSlots + index;
    end
    return -1;
  endfunction

  function automatic bit put_spike(int i, int pool, logic [NumPorts-1:0] branches,
                                   logic [NumTorus-1:0] vc1);
    int s;
    s = free_slot(i, pool);
    if (s < 0 || branches == '0) return 1'b0;
    occupied[i][s] = 1'b1;
    pend_m[i][s]   = branches;
    vc1_m[i][s]    = vc1;
    flit_m[i][s]   = make_spike();
    return 1'b1;
  endfunction

  function automatic bit put_mgmt(int i, int o, bit response);
    int s;
    if (vc2_count[i] == PoolSlots) return 1'b0;
    s = Vc2Base + (vc2_head[i] + vc2_count[i]) % PoolSlots;
    vc2_count[i]++;
    occupied[i][s] = 1'b1;
    pend_m[i][s]   = NumPorts'(1) << o;
    vc1_m[i][s]    = '0;
    flit_m[i][s]   = make_mgmt(i, response);
    return 1'b1;
  endfunction

  function automatic logic [NumPorts-1:0] exposed_pend(int i, int s);
    if (!occupied[i][s]) return '0;
    if (s >= Vc2Base && s != Vc2Base + vc2_head[i]) return '0;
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
      vc2_head[i]  = 0;
      vc2_count[i] = 0;
      tok_m[i]     = 1'b0;
    end
    for (int o = 0; o < NumTorus; o++) begin
      init_credits[o] = MaxCredits;
      for (int v = 0; v < NumVcs; v++) credits[o][v] = MaxCredits;
      mark[o] = 1'b0;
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
    mark[o] = marked;
  endtask

  // Drive values from the model
  task automatic publish();
    for (int i = 0; i < NumPorts; i++) begin
      for (int s = 0; s < NumSlots; s++) begin
        nxt_pend[i][s] = exposed_pend(i, s);
        nxt_vc1[i][s]  = vc1_m[i][s];
        nxt_flit[i][s] = flit_m[i][s];
      end
      nxt_vc2_resp[i] = vc2_count[i] != 0 && flit_m[i][Vc2Base+vc2_head[i]][63];
      nxt_tok[i]      = tok_m[i];
    end
    for (int o = 0; o < NumTorus; o++) begin
      for (int v = 0; v < NumVcs; v++) nxt_avail[o][v] = credits[o][v] != 0;
      nxt_nonmark[o] = credits[o][2] > int'(mark[o]);
      nxt_mark_last[o] = mark[o] && credits[o][2] == 1;
    end
    nxt_ej_room = ej_count < EjDepth;
    nxt_mq_room = mq_count < MqDepth;
  endtask

  task automatic drive();
    drv_pend     <= nxt_pend;
    drv_vc1      <= nxt_vc1;
    drv_vc2_resp <= nxt_vc2_resp;
    drv_flit     <= nxt_flit;
    drv_avail    <= nxt_avail;
    drv_nonmark  <= nxt_nonmark;
    drv_mark_last <= nxt_mark_last;
    drv_ej_room  <= nxt_ej_room;
    drv_mq_room  <= nxt_mq_room;
    drv_tok      <= nxt_tok;
  endtask

  // Checks of one cycle
  task automatic check_cycle();
    bit                  elig       [NumPorts][NumSlots][NumPorts];
    logic [NumPorts-1:0] requesters [NumPorts];
    logic [NumVcs-1:0]   vcs_wanted [NumPorts];
    bit                  any_eligible;
    bit                  expect_bubble;
    int                  owner;
    int                  s;
    int                  v;

    any_eligible = 1'b0;
    for (int o = 0; o < NumPorts; o++) begin
      requesters[o] = '0;
      vcs_wanted[o] = '0;
    end
    for (int i = 0; i < NumPorts; i++) begin
      for (int t = 0; t < NumSlots; t++) begin
        for (int o = 0; o < NumPorts; o++) begin
          elig[i][t][o] = eligible(i, t, o);
          if (elig[i][t][o]) begin
            requesters[o][i] = 1'b1;
            vcs_wanted[o][branch_vc(i, t, o)] = 1'b1;
            any_eligible = 1'b1;
          end
        end
      end
    end

    // Selections and departures
    for (int i = 0; i < NumPorts; i++) begin
      if (!sel_valid[i]) continue;
      s = int'(sel_slot[i]);
      if (s >= NumSlots) begin
        fail($sformatf("input %0d selected slot %0d out of range", i, s));
        return;
      end
      if (drv_pend[i][s] == '0) begin
        fail($sformatf("input %0d selected slot %0d with no pending branch", i, s));
        return;
      end
      if (depart[i] == '0) begin
        fail($sformatf("input %0d selected slot %0d with an empty depart", i, s));
        return;
      end
      if ((depart[i] & ~drv_pend[i][s]) != '0) begin
        fail($sformatf("input %0d slot %0d depart %b outside pending %b", i, s, depart[i],
                       drv_pend[i][s]));
        return;
      end
      for (int o = 0; o < NumPorts; o++) begin
        if (depart[i][o] && !elig[i][s][o]) begin
          fail($sformatf("input %0d slot %0d left on output %0d on VC%0d while not eligible (token %0b, credits %b, nonmark %0b, ej room %0b, mq room %0b)",
                         i, s, o, branch_vc(i, s, o), drv_tok[o],
                         (o < NumTorus) ? drv_avail[o] : 3'b0,
                         (o < NumTorus) ? drv_nonmark[o] : 1'b0, drv_ej_room, drv_mq_room));
          return;
        end
      end
      expect_bubble = 1'b0;
      if (s >= Vc2Base) begin
        for (int o = 0; o < NumTorus; o++) begin
          if (depart[i][o] && straight(i, o) && !drv_nonmark[o]) expect_bubble = 1'b1;
        end
      end
      if (bubble[i] !== expect_bubble) begin
        fail($sformatf("input %0d slot %0d bubble %0b, expected %0b", i, s, bubble[i],
                       expect_bubble));
        return;
      end
    end

    // Crossbar routing and the one-input-per-output rule
    for (int o = 0; o < NumPorts; o++) begin
      owner = -1;
      for (int i = 0; i < NumPorts; i++) begin
        if (sel_valid[i] && depart[i][o]) begin
          if (owner >= 0) begin
            fail($sformatf("inputs %0d and %0d both left on output %0d", owner, i, o));
            return;
          end
          owner = i;
        end
      end
      if (xbar.valid[o] !== (owner >= 0)) begin
        fail($sformatf("xbar.valid[%0d] %0b with departing input %0d", o, xbar.valid[o], owner));
        return;
      end
      if (owner < 0) continue;
      if (int'(xbar.src[o]) != owner) begin
        fail($sformatf("xbar.src[%0d] is %0d, departing input %0d", o, xbar.src[o], owner));
        return;
      end
      s = int'(sel_slot[owner]);
      v = branch_vc(owner, s, o);
      if (o < NumTorus) begin
        if (int'(xbar.vc[o]) != v) begin
          fail($sformatf("xbar.vc[%0d] is %0d, branch of input %0d slot %0d is on VC%0d", o,
                         xbar.vc[o], owner, s, v));
          return;
        end
      end
    end

    for (int o = 0; o < NumTorus; o++) begin
      if (send_valid[o] !== xbar.valid[o]) begin
        fail($sformatf("out[%0d].send_valid %0b, xbar.valid %0b", o, send_valid[o],
                       xbar.valid[o]));
        return;
      end
      if (!send_valid[o]) continue;
      s = int'(sel_slot[xbar.src[o]]);
      if (send_vc[o] !== xbar.vc[o] || send_flit[o] !== drv_flit[xbar.src[o]][s]) begin
        fail($sformatf("out[%0d] carries VC%0d flit %h, expected VC%0d flit %h of input %0d slot %0d",
                       o, send_vc[o], send_flit[o], xbar.vc[o], drv_flit[xbar.src[o]][s],
                       xbar.src[o], s));
        return;
      end
    end

    begin
      bit expect_ej;
      bit expect_mq;
      logic [FlitWidth-1:0] local_flit;
      expect_ej  = 1'b0;
      expect_mq  = 1'b0;
      local_flit = '0;
      if (xbar.valid[PortLocal]) begin
        s          = int'(sel_slot[xbar.src[PortLocal]]);
        local_flit = drv_flit[xbar.src[PortLocal]][s];
        expect_ej  = s < Vc2Base;
        expect_mq  = s >= Vc2Base;
      end
      if (ej.push_valid !== expect_ej || (expect_ej && ej.push_flit !== local_flit)) begin
        fail($sformatf("ej push %0b flit %h, expected %0b flit %h", ej.push_valid,
                       ej.push_flit, expect_ej, local_flit));
        return;
      end
      if (mq.push_valid !== expect_mq || (expect_mq && mq.push_flit !== local_flit)) begin
        fail($sformatf("mq push %0b flit %h, expected %0b flit %h", mq.push_valid,
                       mq.push_flit, expect_mq, local_flit));
        return;
      end
    end

    // Progress: an output with requesters grants one of them, and a granted input departs
    if (any_eligible && sel_valid == '0) begin
      fail("eligible branches exist but no input departs");
      return;
    end
    for (int o = 0; o < NumPorts; o++) begin
      for (int i = 0; i < NumPorts; i++) begin
        if (requesters[o] == (NumPorts'(1) << i) && !sel_valid[i]) begin
          fail($sformatf("input %0d is the only requester of output %0d but does not depart",
                         i, o));
          return;
        end
      end
    end

    // Ride-along: an uncontested output on the slot's own VC must be used
    for (int i = 0; i < NumPorts; i++) begin
      if (!sel_valid[i]) continue;
      s = int'(sel_slot[i]);
      for (int o = 0; o < NumPorts; o++) begin
        if (!elig[i][s][o]) continue;
        v = branch_vc(i, s, o);
        if (requesters[o] != (NumPorts'(1) << i) || vcs_wanted[o] != (NumVcs'(1) << v)) continue;
        if (!depart[i][o]) begin
          fail($sformatf("input %0d slot %0d left on %b but not on uncontested output %0d",
                         i, s, depart[i], o));
          return;
        end
        if ($countones(depart[i]) > 1) cov_ride_along++;
      end
    end

    // Long waits of eligible branches
    for (int i = 0; i < NumPorts; i++) begin
      for (int t = 0; t < NumSlots; t++) begin
        for (int o = 0; o < NumPorts; o++) begin
          if (!drv_pend[i][t][o] || (sel_valid[i] && int'(sel_slot[i]) == t && depart[i][o]))
            wait_count[i][t][o] = 0;
          else if (elig[i][t][o]) wait_count[i][t][o]++;
          if (wait_count[i][t][o] > starve_limit) begin
            fail($sformatf("input %0d slot %0d branch to output %0d eligible for %0d cycles without leaving",
                           i, t, o, starve_limit));
            return;
          end
        end
      end
    end

    // Coverage
    for (int o = 0; o < NumTorus; o++) begin
      if (drv_tok[o]) begin
        for (int i = 0; i < NumPorts; i++) begin
          for (int t = 0; t < Vc2Base; t++) begin
            if (drv_pend[i][t][o] && drv_avail[o][branch_vc(i, t, o)]) cov_token_block++;
          end
        end
      end
      if (drv_avail[o][2] && !drv_nonmark[o] && !drv_tok[o]) begin
        for (int i = 0; i < NumPorts; i++) begin
          if (drv_pend[i][Vc2Base+vc2_head[i]][o] && !straight(i, o)) cov_mark_refused++;
        end
      end
    end
  endtask

  task automatic schedule_return(int o, int v, bit with_bubble);
    credit_return_t entry;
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

    for (int i = 0; i < NumPorts; i++) begin
      dep_valid[i] = sel_valid[i];
      dep_slot[i]  = int'(sel_slot[i]);
      dep_mask[i]  = sel_valid[i] ? depart[i] : '0;
      dep_flit[i]  = sel_valid[i] ? drv_flit[i][sel_slot[i]] : '0;
      if (!sel_valid[i]) continue;
      s = dep_slot[i];
      if ($countones(depart[i]) > 1) cov_multicast++;
      if (s >= Vc2Base) begin
        if (int'(dep_flit[i][27:0]) != vc2_out_seq[i] % (1 << 28) ||
            int'(dep_flit[i][31:28]) != i) begin
          fail($sformatf("input %0d sent VC2 flit %h out of order, expected sequence %0d", i,
                         dep_flit[i], vc2_out_seq[i]));
          return;
        end
        vc2_out_seq[i]++;
      end
      for (int o = 0; o < NumPorts; o++) if (depart[i][o]) served[i][o]++;
      pend_m[i][s] &= ~depart[i];
      if (pend_m[i][s] == '0) begin
        occupied[i][s] = 1'b0;
        if (s >= Vc2Base) begin
          vc2_head[i]  = (vc2_head[i] + 1) % PoolSlots;
          vc2_count[i] = vc2_count[i] - 1;
        end
      end
    end

    // Credits of sent flits and tokens
    for (int o = 0; o < NumTorus; o++) begin
      if (drv_tok[o]) begin
        credits[o][0]--;
        schedule_return(o, 0, 1'b0);
      end
      if (xbar.valid[o]) begin
        busy[o]++;
        v = int'(xbar.vc[o]);
        credits[o][v]--;
        if (credits[o][v] < 0) begin
          fail($sformatf("output %0d VC%0d credit counter below zero", o, v));
          return;
        end
        if (v == 2 && !drv_nonmark[o]) begin
          mark[o] = 1'b0;
          cov_mark_taken++;
        end
        schedule_return(o, v, v == 2 && !drv_nonmark[o]);
      end
    end

    // Local output queues
    if (xbar.valid[PortLocal]) busy[PortLocal]++;
    if (ej.push_valid || drv_tok[PortLocal]) ej_count++;
    if (mq.push_valid && !mq.push_flit[63]) mq_count++;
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
      apply_cycle();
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
    int waited = 0;
    bit empty;
    do begin
      next_cycle();
      for (int o = 0; o < NumTorus; o++) mark[o] = 1'b0;
      waited++;
      empty = 1'b1;
      for (int i = 0; i < NumPorts; i++) if (!input_empty(i)) empty = 1'b0;
    end while (!empty && waited < limit);
    if (!empty) fail($sformatf("slots still pending after %0d drain cycles", limit));
  endtask

  // Random traffic
  function automatic logic [NumPorts-1:0] random_branches();
    logic [NumPorts-1:0] branches;
    do branches = NumPorts'(rand32()); while (branches == '0);
    return branches;
  endfunction

  task automatic random_fill(int fill_percent, int vc2_percent);
    for (int i = 0; i < NumPorts; i++) begin
      if (!chance(fill_percent)) continue;
      if (chance(vc2_percent)) begin
        void'(put_mgmt(i, below(NumPorts), chance(50)));
      end else begin
        void'(put_spike(i, (i == PortLocal) ? 0 : below(2), random_branches(),
                        NumTorus'(rand32())));
      end
    end
  endtask

  task automatic random_tokens(int percent);
    for (int o = 0; o < NumTorus; o++) begin
      tok_m[o] = credits[o][0] > 0 && chance(percent);
    end
    tok_m[PortLocal] = ej_count < EjDepth && chance(percent);
  endtask

  // Tests
  task automatic test_eligibility();
    int fill_percent;
    int vc2_percent;
    int token_percent;
    for (int phase = 0; phase < 10; phase++) begin
      for (int o = 0; o < NumTorus; o++) set_credits(o, 1 + below(MaxCredits), chance(50));
      fill_percent   = 10 + below(91);
      vc2_percent    = below(60);
      token_percent  = below(8);
      ej_pop_percent = 5 + below(96);
      mq_pop_percent = 5 + below(96);
      return_min     = 1;
      return_max     = 1 + below(12);
      repeat (2000) begin
        next_cycle();
        random_fill(fill_percent, vc2_percent);
        random_tokens(token_percent);
      end
      ej_pop_percent = 100;
      mq_pop_percent = 100;
      drain(2000);
      returns.delete();
      for (int o = 0; o < NumTorus; o++) set_credits(o, MaxCredits, 1'b0);
    end
    $display("departures on several outputs %0d (%0d with ride-along checked), VC2 marks taken %0d, entering VC2 flits refused the mark %0d, token blocks %0d",
             cov_multicast, cov_ride_along, cov_mark_taken, cov_mark_refused, cov_token_block);
    if (cov_multicast == 0 || cov_mark_taken == 0 || cov_mark_refused == 0 ||
        cov_token_block == 0)
      fail("stimulus did not reach multicast, mark and token cases");
  endtask

  // West input, slot A to east on VC1 and north, slot B to east on VC0
  task automatic test_r1_case();
    int a_slots[$];
    int covered;
    int a_left;

    clear_model();
    set_credits(PortEast, MaxCredits, 1'b0);
    set_credits(PortNorth, 2, 1'b0);
    credits[PortEast][1] = 0;
    return_min = 1;
    return_max = 10;
    covered = 0;
    for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 1, 5'b00101, 4'b0001));
    for (int cyc = 0; cyc < 600; cyc++) begin
      next_cycle();
      if (dep_valid[PortWest] && dep_mask[PortWest][PortEast]) begin
        if (dep_slot[PortWest] >= PoolSlots) begin
          fail("slot A left on east without an east VC1 credit");
          return;
        end
        for (int t = PoolSlots; t < 2 * PoolSlots; t++) if (pend_m[PortWest][t][PortEast]) covered++;
      end
      while (put_spike(PortWest, 0, 5'b00001, 4'b0000)) begin
      end
      if (cyc == 300) for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 1, 5'b00101, 4'b0001));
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
    for (int cyc = 0; cyc < 400 && a_left < 8; cyc++) begin
      next_cycle();
      if (dep_valid[PortWest] && dep_slot[PortWest] >= PoolSlots && dep_mask[PortWest][PortEast])
        a_left++;
      while (put_spike(PortWest, 0, 5'b00001, 4'b0000)) begin
      end
    end
    if (a_left != 8) begin
      fail($sformatf("only %0d of 8 A slots left on east after the VC1 credit returned",
                     a_left));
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
    for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 0, 5'b10100, 4'b0000));
    for (int cyc = 0; cyc < 600; cyc++) begin
      next_cycle();
      if (dep_valid[PortWest] && dep_mask[PortWest][PortLocal]) begin
        if (dep_slot[PortWest] < Vc2Base) begin
          fail("slot A left on local with the ejection queue full");
          return;
        end
        for (int t = 0; t < PoolSlots; t++) if (pend_m[PortWest][t][PortLocal]) covered++;
      end
      while (put_mgmt(PortWest, PortLocal, chance(50))) begin
      end
      if (cyc == 300) for (int n = 0; n < 4; n++) void'(put_spike(PortWest, 0, 5'b10100, 4'b0000));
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
    for (int cyc = 0; cyc < 400 && a_left < 8; cyc++) begin
      next_cycle();
      if (dep_valid[PortWest] && dep_slot[PortWest] < Vc2Base && dep_mask[PortWest][PortLocal])
        a_left++;
      while (put_mgmt(PortWest, PortLocal, chance(50))) begin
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
  // North's VC0 credit is visible only in even cycles. VC0 requests in an
  // even cycle get their VC within 2 output grants, and west gets VC0 within 2
  // VC0 grants, so west waits at most 4 even cycles (8 cycles). South is the
  // only requester in odd cycles, so it waits at most 2.
  task automatic test_starvation_case();
    int last[NumPorts];
    int gap[NumPorts];
    int limit[NumPorts];
    int watched[3] = '{PortEast, PortWest, PortSouth};

    clear_model();
    limit[PortEast]  = 8;
    limit[PortWest]  = 8;
    limit[PortSouth] = 2;
    for (int i = 0; i < NumPorts; i++) begin
      last[i] = 0;
      gap[i]  = 0;
    end
    for (int cyc = 0; cyc < 4000; cyc++) begin
      next_cycle();
      for (int i = 0; i < NumPorts; i++) if (dep_valid[i] && dep_mask[i][PortNorth]) last[i] = cyc;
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
      while (put_spike(PortEast, 0, 5'b00100, 4'b0000)) begin
      end
      while (put_spike(PortWest, 0, 5'b00100, 4'b0000)) begin
      end
      while (put_spike(PortSouth, 1, 5'b00100, 4'b0100)) begin
      end
      credits[PortNorth][0] = (cycle % 2 == 1) ? 1 : 0;
      credits[PortNorth][1] = MaxCredits;
      credits[PortNorth][2] = 0;
    end
    $display("north grants: east %0d, west %0d, south %0d; longest waits %0d, %0d, %0d cycles",
             served[PortEast][PortNorth], served[PortWest][PortNorth],
             served[PortSouth][PortNorth], gap[PortEast], gap[PortWest], gap[PortSouth]);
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
    logic [NumPorts-1:0] allowed;

    for (int round = 0; round < 40; round++) begin
      clear_model();
      return_min = 1;
      return_max = 6;
      i = below(NumPorts);
      do blocked = below(NumPorts); while (blocked == i);
      allowed = ~(NumPorts'(1) << blocked);
      if (i != PortLocal) allowed[i] = 1'b0;
      do siblings = NumPorts'(rand32()) & allowed; while (siblings == '0);
      pool = (i == PortLocal) ? 0 : below(2);
      vc1  = NumTorus'(rand32());
      if (blocked != PortLocal) credits[blocked][int'(vc1[blocked])] = 0;
      void'(put_spike(i, pool, siblings | (NumPorts'(1) << blocked), vc1));
      slot_index = pool * PoolSlots;
      if (blocked == PortLocal) begin
        ej_count = EjDepth;
        ej_pop_percent = 0;
      end

      others = 0;
      for (int cyc = 0; cyc < 300; cyc++) begin
        next_cycle();
        if (dep_valid[i] && dep_slot[i] != slot_index) others++;
        if (cyc == 150 && pend_m[i][slot_index] != (NumPorts'(1) << blocked)) begin
          fail($sformatf("round %0d: input %0d slot %0d still pending %b after 150 cycles, only output %0d is blocked",
                         round, i, slot_index, pend_m[i][slot_index], blocked));
          return;
        end
        if (blocked != PortLocal) credits[blocked][int'(vc1[blocked])] = 0;
        for (int j = 0; j < NumPorts; j++) begin
          logic [NumPorts-1:0] branches;
          branches = NumPorts'(rand32()) & allowed;
          if (branches != '0) void'(put_spike(j, (j == PortLocal) ? 0 : below(2), branches,
                                              NumTorus'(rand32())));
        end
      end
      if (others < 60) begin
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
    for (int phase = 0; phase < 5; phase++) begin
      clear_model();
      for (int t = 0; t < NumTorus; t++) set_credits(t, 1 + below(3), chance(50));
      return_min     = 1;
      return_max     = 2 + below(10);
      mq_pop_percent = 20 + below(81);
      repeat (3000) begin
        next_cycle();
        for (int i = 0; i < NumPorts; i++) begin
          if (chance(60)) begin
            do o = below(NumPorts); while (o == i && i != PortLocal);
            void'(put_mgmt(i, o, chance(40)));
          end
          if (chance(20)) void'(put_spike(i, 0, random_branches(), NumTorus'(rand32())));
        end
      end
      mq_pop_percent = 100;
      drain(2000);
    end
    $display("VC2 marks taken by continuing flits %0d, entering flits refused the mark %0d",
             cov_mark_taken, cov_mark_refused);
    for (int i = 0; i < NumPorts; i++) begin
      if (vc2_out_seq[i] != vc2_in_seq[i]) begin
        fail($sformatf("input %0d sent %0d of %0d VC2 flits", i, vc2_out_seq[i], vc2_in_seq[i]));
        return;
      end
    end
    if (cov_mark_taken == 0 || cov_mark_refused == 0) fail("the critical bubble was never exercised");
  endtask

  // Saturation traffic with every input full
  task automatic test_throughput();
    int window;
    int pick;
    logic [NumPorts-1:0] branch;

    clear_model();
    return_min = 4;
    return_max = 4;
    window = 20000;
    for (int cyc = 0; cyc < 200 + window; cyc++) begin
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
        end while (put_spike(i, 0, branch, 4'b0000));
      end
    end
    $display("output busy over %0d cycles: east %0.3f, west %0.3f, north %0.3f, south %0.3f, local %0.3f",
             window, real'(busy[PortEast]) / window, real'(busy[PortWest]) / window,
             real'(busy[PortNorth]) / window, real'(busy[PortSouth]) / window,
             real'(busy[PortLocal]) / window);
  endtask

  // Two outputs that grant the same input in every cycle are accepted in turn
  task automatic test_accept_rotation();
    int total;
    clear_model();
    for (int cyc = 0; cyc < 2000; cyc++) begin
      next_cycle();
      while (put_spike(PortEast, 0, 5'b00010, 4'b0000)) begin
      end
      while (put_spike(PortEast, 1, 5'b00100, 4'b0100)) begin
      end
    end
    total = served[PortEast][PortWest] + served[PortEast][PortNorth];
    $display("east input served west %0d and north %0d times", served[PortEast][PortWest],
             served[PortEast][PortNorth]);
    if (served[PortEast][PortWest] * 10 < total * 4 || served[PortEast][PortNorth] * 10 < total * 4)
      fail($sformatf("east input served west %0d and north %0d times, expected turns",
                     served[PortEast][PortWest], served[PortEast][PortNorth]));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "eligibility";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    if (!$value$plusargs("starve_limit=%d", starve_limit)) starve_limit = 1000;
    rng_state = {32'h9e37_79b9, seed} ^ 64'h2545_f491_4f6c_dd1d;
    if (rng_state == 0) rng_state = 1;
    finished = 1'b0;
    cycle    = 0;
    checked_cycle = 0;
    serial   = 0;
    for (int i = 0; i < NumPorts; i++) begin
      vc2_in_seq[i]  = 0;
      vc2_out_seq[i] = 0;
      busy[i]        = 0;
      for (int o = 0; o < NumPorts; o++) served[i][o] = 0;
      for (int s = 0; s < NumSlots; s++) for (int o = 0; o < NumPorts; o++) wait_count[i][s][o] = 0;
    end
    cov_multicast    = 0;
    cov_mark_taken   = 0;
    cov_mark_refused = 0;
    cov_token_block  = 0;
    cov_ride_along   = 0;
    running = 1'b0;
    clear_model();

    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    running <= 1'b1;
    next_cycle();

    case (test_name)
      "eligibility":     test_eligibility();
      "r1_case":         test_r1_case();
      "starvation_case": test_starvation_case();
      "blocked_sibling": test_blocked_sibling();
      "vc2_order":       test_vc2_order();
      "throughput":      test_throughput();
      "accept_rotation": test_accept_rotation();
      default:           fail("unknown test");
    endcase
    if (!finished) pass();
  end

endmodule
