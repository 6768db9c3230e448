// Tests of tb_mgmt

  //--------------------------------------------------------------------------
  // Registers of one router
  //--------------------------------------------------------------------------

  task automatic test_apb_registers();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] credits;
    int unmapped[$] = '{'h00F, 'h011, 'h01F, 'h02D, 'h03F, 'h100, 'h3FF, 'h800, 'hBFF, 'hFFF};
    int read_only[$] = '{RegId, RegFlushFlags, RegRemoteStatus, RegRemoteRdata};
    solo_reset();

    // Reset values
    solo_expect(RegId, IdValue, '1, "reset");
    solo_expect(RegCtrl, 0, 32'h1, "reset");
    solo_expect(RegPosition, 0, 32'hFFFF, "reset");
    solo_expect(RegSize, 0, 32'hFFFF, "reset");
    solo_expect(RegPortEnable, 0, 32'hF, "reset");
    solo_expect(RegCredits, 32'h8888, 32'hFFFF, "reset");
    solo_expect(RegFlush, 32'h4, 32'h01FF_000F, "reset");
    solo_expect(RegFlushFlags, 0, 32'h01FF_01FF, "reset");
    solo_expect(RegRemoteCmd, 0, '1, "reset");
    solo_expect(RegRemoteStatus, 0, 32'hFF, "reset");
    solo_expect(RegRemoteTimeout, 32'h10000, 32'hFF_FFFF, "reset");
    solo_expect(RegErrStatus, 0, 32'h1FFF, "reset");
    for (int n = 0; n < NumErrClasses; n++) solo_expect(RegErrCount + n, 0, 32'hFFFF, "reset");
    if (solo_apb.last_wait_cycles != 0)
      fail("solo", $sformatf("control register read waited %0d cycles", solo_apb.last_wait_cycles));

    // Read and write of every writable field
    for (int round = 0; round < 4; round++) begin
      value = $urandom;
      solo_write(RegCtrl, value, 4'hF, 0, "rw");
      solo_expect(RegCtrl, value, 32'h1, "rw");
      value = $urandom;
      solo_write(RegPosition, value, 4'hF, 0, "rw");
      solo_expect(RegPosition, value, 32'hFFFF, "rw");
      value = $urandom;
      solo_write(RegSize, value, 4'hF, 0, "rw");
      solo_expect(RegSize, value, 32'hFFFF, "rw");
      value = $urandom;
      solo_write(RegPortEnable, value, 4'hF, 0, "rw");
      solo_expect(RegPortEnable, value, 32'hF, "rw");
      solo_write(RegPortEnable, 0, 4'hF, 0, "rw");
      credits = 0;
      for (int p = 0; p < 4; p++) credits |= 32'(pick(1, 8)) << (4 * p);
      solo_write(RegCredits, credits | 32'($urandom) & 32'hFFFF_0000, 4'hF, 0, "rw");
      solo_expect(RegCredits, credits, 32'hFFFF, "rw");
      value = $urandom;
      solo_write(RegRemoteDest, value, 4'hF, 0, "rw");
      solo_expect(RegRemoteDest, value, 32'hFFFF, "rw");
      value = $urandom;
      solo_write(RegRemoteAddr, value, 4'hF, 0, "rw");
      solo_expect(RegRemoteAddr, value, 32'hFFF, "rw");
      value = $urandom;
      solo_write(RegRemoteWdata, value, 4'hF, 0, "rw");
      solo_expect(RegRemoteWdata, value, '1, "rw");
      value = $urandom;
      solo_write(RegRemoteTimeout, value, 4'hF, 0, "rw");
      solo_expect(RegRemoteTimeout, value, 32'hFF_FFFF, "rw");
      value = 32'(round & 1);
      solo_write(RegFlush, value, 4'hF, 0, "rw");
      solo_expect(RegFlush, value | value << 3 | 32'h4, 32'h01FF_000F, "rw");
    end
    solo_write(RegRemoteTimeout, 32'h10000);
    solo_write(RegCtrl, 0);
    solo_write(RegFlush, 0);

    // Table window, with the extra cycles of the table
    for (int round = 0; round < 6; round++) begin
      int word = round == 0 ? 'h400 : round == 1 ? 'h7FF : pick('h400, 'h7FF);
      value = $urandom;
      solo_write(word, value, 4'hF, 0, "table");
      if (solo_apb.last_wait_cycles < 1)
        fail("solo", $sformatf("table write completed after %0d wait cycles, expected at least 1",
                               solo_apb.last_wait_cycles));
      solo_expect(word, value & 32'h1F1F1F1F, '1, "table");
      if (solo_apb.last_wait_cycles < 2)
        fail("solo", $sformatf("table read completed after %0d wait cycles, expected at least 2",
                               solo_apb.last_wait_cycles));
      data = $urandom;
      solo_write(word, data, 4'b0101, 0, "table strobes");
      solo_expect(word, (data & 32'h00FF00FF | value & 32'hFF00FF00) & 32'h1F1F1F1F, '1,
                  "table strobes");
    end

    // Unmapped addresses and read-only registers
    solo_write('h400, 32'h01020304);
    foreach (unmapped[i]) begin
      solo_read(unmapped[i], data, 1, "unmapped");
      solo_write(unmapped[i], 32'h1F1F1F1F, 4'hF, 1, "unmapped");
    end
    solo_expect('h400, 32'h01020304, '1, "after unmapped writes");
    solo_write(RegRemoteWdata, 32'h600D_F00D);
    foreach (read_only[i]) begin
      solo_read(read_only[i], value);
      solo_write(read_only[i], ~value, 4'hF, 1, "read-only");
      solo_expect(read_only[i], value, '1, "read-only");
    end
    solo_expect(RegRemoteWdata, 32'h600D_F00D, '1, "after read-only writes");

    // Strobes
    solo_write(RegRemoteWdata, 32'h11223344);
    solo_write(RegRemoteWdata, 32'hAABBCCDD, 4'b0101, 0, "strobes");
    solo_expect(RegRemoteWdata, 32'h11BB33DD, '1, "strobes");
    solo_write(RegRemoteWdata, 32'h55667788, 4'b0000, 0, "strobes");
    solo_expect(RegRemoteWdata, 32'h11BB33DD, '1, "strobes");
    solo_write(RegPosition, 32'h0000_0203);
    solo_write(RegPosition, 32'h0000_0700, 4'b0010, 0, "strobes");
    solo_expect(RegPosition, 32'h0703, 32'hFFFF, "strobes");
    solo_write(RegRemoteTimeout, 32'h0012_3456);
    solo_write(RegRemoteTimeout, 32'h00AB_0000, 4'b0100, 0, "strobes");
    solo_expect(RegRemoteTimeout, 32'h00AB_3456, 32'hFF_FFFF, "strobes");
    solo_write(RegRemoteTimeout, 32'h10000);

    // Lock A
    solo_write(RegPosition, 32'h0102);
    solo_write(RegSize, 32'h0303);
    solo_write(RegPortEnable, 32'h1);
    solo_write(RegPosition, 32'h0000_0304, 4'hF, 1, "lock A");
    solo_write(RegPosition, 32'h0000_0300, 4'b0010, 1, "lock A byte 1");
    solo_write(RegPosition, 32'h0000_0004, 4'b0001, 1, "lock A byte 0");
    solo_write(RegPosition, 32'hFFFF_0000, 4'b1100, 0, "lock A upper bytes");
    solo_write(RegSize, 32'h0000_0505, 4'hF, 1, "lock A");
    solo_write(RegSize, 32'hFFFF_0000, 4'b1100, 0, "lock A upper bytes");
    solo_expect(RegPosition, 32'h0102, 32'hFFFF, "lock A");
    solo_expect(RegSize, 32'h0303, 32'hFFFF, "lock A");

    // Lock B, east enabled
    solo_write(RegPortEnable, 0);
    solo_write(RegCredits, 32'h4321);
    solo_write(RegPortEnable, 32'h1);
    solo_write(RegCredits, 32'h4322, 4'hF, 1, "lock B enabled field");
    solo_write(RegCredits, 32'h4351, 4'hF, 0, "lock B disabled field");
    solo_expect(RegCredits, 32'h4351, 32'hFFFF, "lock B");
    solo_write(RegCredits, 32'h4301, 4'hF, 1, "lock B zero");
    solo_write(RegCredits, 32'h4391, 4'hF, 1, "lock B nine");
    solo_write(RegCredits, 32'h0081, 4'b0001, 0, "lock B strobes");
    solo_write(RegCredits, 32'h8800, 4'b0010, 0, "lock B strobes");
    solo_write(RegCredits, 32'h0000, 4'b0000, 0, "lock B no strobes");
    solo_expect(RegCredits, 32'h8881, 32'hFFFF, "lock B");
    solo_write(RegCredits, 32'h0007, 4'b0001, 1, "lock B strobed byte");
    solo_write(RegCredits, 32'h0900, 4'b0010, 1, "lock B strobed nine");
    solo_expect(RegCredits, 32'h8881, 32'hFFFF, "lock B");
    solo_write(RegPortEnable, 0);
    solo_write(RegCredits, 32'h8088, 4'hF, 1, "lock B zero, all disabled");
    solo_expect(RegCredits, 32'h8881, 32'hFFFF, "lock B");

    // Lock C, with a port enabled and with a slot in use
    solo_write(RegPortEnable, 32'h4);
    solo_write(RegFlush, 32'h1, 4'hF, 1, "lock C enabled port");
    solo_write(RegFlush, 32'hFFFF_FFFF, 4'b1110, 0, "lock C upper bytes");
    solo_expect(RegFlush, 32'h4, 32'h0000_000F, "lock C");
    solo_write(RegPortEnable, 0);
    solo_write(RegTable + 1, 32'h0000_0010);
    solo_write(RegCtrl, 1);
    @(negedge clk);
    solo_ej_tready = 0;
    for (int i = 0; i < 7; i++) solo_inject(make_spike(0, 4, 0, 0, 32'h100 + i));
    wait_cycles(10);
    solo_expect(RegFlush, 0, 32'h4, "local slots in use");
    solo_write(RegFlush, 32'h1, 4'hF, 1, "lock C slots in use");
    @(negedge clk);
    solo_ej_tready = 1;
    wait_cycles(30);
    if (solo_ejected.size() != 7)
      fail("solo", $sformatf("%0d of 7 local spikes ejected", solo_ejected.size()));
    solo_expect(RegFlush, 32'h4, 32'h0000_000F, "slots free again");
    solo_write(RegFlush, 32'h1, 4'hF, 0, "lock C free");
    solo_expect(RegFlush, 32'hD, 32'h0000_000F, "parity written");

    // Counters: several events in one cycle, write clears, saturation
    @(negedge clk);
    for (int p = 0; p < 4; p++) begin
      drive_on[p] = 1;
      drive_valid[p] = 1;
      drive_vc[p] = 1;
      drive_flit[p] = make_spike(1, 4, 0, 0, 1);
    end
    wait_cycles(10);
    @(negedge clk);
    foreach (drive_valid[p]) drive_valid[p] = 0;
    wait_cycles(8);
    solo_expect(RegErrCount + ErrDeadChannel, 40, '1, "four dead flits per cycle");
    for (int p = 0; p < 4; p++)
      for (int v = 0; v < 3; v++)
        if (solo_credit_pulses[p][v] != 0)
          fail("solo", $sformatf("credit returned on disabled %s port", port_name(p)));
    solo_inject(make_spike(0, 4, 0, 0, 32'h200));
    wait_cycles(8);
    solo_expect(RegErrCount + ErrInjParity, 1, '1, "wrong parity");
    solo_expect(RegErrStatus, 32'h0820, '1, "two classes");
    solo_write(RegErrCount + ErrDeadChannel, 32'h0, 4'b0000, 0, "count clear");
    solo_expect(RegErrCount + ErrDeadChannel, 0, '1, "count cleared without strobes");
    solo_expect(RegErrStatus, 32'h0820, '1, "count clear keeps status");
    solo_write(RegErrStatus, 32'h0, 4'hF, 0, "status zero");
    solo_write(RegErrStatus, 32'hFFFF_FFFF, 4'b0010, 0, "status byte 1");
    solo_expect(RegErrStatus, 32'h0020, '1, "W1C byte 1 only");
    solo_write(RegErrStatus, 32'h0000_0020, 4'hF, 0, "status clear");
    solo_expect(RegErrStatus, 32'h0000, '1, "W1C");
    solo_expect(RegErrCount + ErrInjParity, 1, '1, "status clear keeps count");

    @(negedge clk);
    foreach (drive_valid[p]) drive_valid[p] = 1;
    wait_cycles(16400);
    @(negedge clk);
    foreach (drive_valid[p]) drive_valid[p] = 0;
    wait_cycles(8);
    solo_expect(RegErrCount + ErrDeadChannel, 32'hFFFF, '1, "saturation");
    foreach (drive_on[p]) drive_on[p] = 0;

    // Remote command rules; the read to (1,0) cannot leave, so it stays busy
    solo_write(RegPosition, 0);
    solo_write(RegSize, 32'h0303);
    solo_write(RegRemoteTimeout, 0);
    solo_write(RegRemoteDest, 32'h0001);
    solo_write(RegRemoteAddr, RegId);
    solo_write(RegRemoteCmd, 32'h3, 4'hF, 1, "both start bits");
    solo_expect(RegRemoteStatus, 0, 32'hFF, "both start bits");
    solo_write(RegRemoteCmd, 32'h2, 4'b1110, 0, "start without strobe 0");
    solo_expect(RegRemoteStatus, 0, 32'hFF, "start without strobe 0");
    solo_write(RegRemoteCmd, 32'h2, 4'hF, 0, "start read");
    solo_expect(RegRemoteStatus, StatusBusy, 32'hFF, "read in flight");
    solo_write(RegRemoteCmd, 32'h1, 4'hF, 1, "start while busy");
    solo_write(RegRemoteCmd, 32'h6, 4'hF, 0, "abort and start");
    solo_expect(RegRemoteStatus, StatusBusy | 32'h10, 32'hFF, "abort and start");
    solo_write(RegRemoteCmd, 32'h4, 4'hF, 0, "abort");
    solo_expect(RegRemoteStatus, 0, 32'h01, "abort");
    solo_expect(RegRemoteStatus, 32'h30, 32'hF0, "abort holds the tags of both reads");
    solo_expect(RegErrCount + ErrUndeliverable, 2, '1, "reads through a disabled port");

    // Free by mask. Both reads were dropped here and every port is disabled,
    // so no response can come.
    solo_write(RegRemoteCmd, 32'h8, 4'hF, 0, "bit 3");
    solo_expect(RegRemoteStatus, 32'h30, 32'hF0, "bit 3 frees nothing");
    solo_write(RegRemoteCmd, 32'h10, 4'b1110, 0, "free without strobe 0");
    solo_expect(RegRemoteStatus, 32'h30, 32'hF0, "free without strobe 0");
    solo_write(RegRemoteCmd, 32'h50, 4'hF, 0, "free tags 0 and 2");
    solo_expect(RegRemoteStatus, 32'h20, 32'hF0, "free tags 0 and 2");
    solo_expect(RegRemoteCmd, 0, '1, "REMOTE_CMD reads as 0");
    solo_write(RegRemoteCmd, 32'hF0, 4'hF, 0, "free all");
    solo_expect(RegRemoteStatus, 0, 32'hFF, "free all");
  endtask

  //--------------------------------------------------------------------------
  // First cycle after reset
  //--------------------------------------------------------------------------

  task automatic test_first_cycle_access();
    logic [31:0] rdata;
    logic err;
    bit ready_seen = 0;
    int expected[NumErrClasses] = '{default: 0};
    @(negedge clk);
    solo_rst_n = 0;
    wait_cycles(5);

    // Right after the last edge in reset: release, and present all three
    @(posedge clk);
    solo_rst_n <= 1;
    drive_on[East] = 1;
    drive_valid[East] <= 1;
    drive_vc[East] <= 0;
    drive_flit[East] <= make_spike(0, 3, 1, 0, 32'h77);
    solo_inj_tvalid <= 1;
    solo_inj_tdata <= make_spike(0, 3, 0, 0, 32'h78);
    fork
      solo_apb.transfer(1, 14'(RegRemoteWdata << 2), 32'hC0FF_EE01, 4'hF, rdata, err, 1);
    join_none
    @(posedge clk);
    if (solo_inj_tready) ready_seen = 1;
    drive_valid[East] <= 0;
    repeat (30) begin
      @(posedge clk);
      if (solo_inj_tready) ready_seen = 1;
    end
    wait fork;
    @(negedge clk);
    solo_inj_tvalid = 0;
    drive_on[East] = 0;

    if (err) fail("solo", "pslverr on the APB write in the first cycle after reset");
    if (solo_apb.last_wait_cycles != 0)
      fail("solo", $sformatf("first-cycle APB write waited %0d cycles", solo_apb.last_wait_cycles));
    if (ready_seen) fail("solo", "inj_tready high after reset while CTRL.ENABLE is clear");
    for (int v = 0; v < 3; v++)
      if (solo_credit_pulses[East][v] != 0)
        fail("solo", "credit returned for the flit of the first cycle");
    if (solo_ejected.size() != 0 || solo_out_flits[West] + solo_out_flits[North] +
        solo_out_flits[South] + solo_out_flits[East] != 0)
      fail("solo", "a flit left the router after the first cycle");
    solo_expect(RegRemoteWdata, 32'hC0FF_EE01, '1, "first-cycle write");
    expected[ErrDeadChannel] = 1;
    solo_check_errors(expected, "first cycle");
    solo_expect(RegFlush, 32'h4, 32'h01FF_000F, "after the first cycle");
  endtask

  //--------------------------------------------------------------------------
  // Error classes at the ports of one router at (0,0) of a 4x4 torus
  //--------------------------------------------------------------------------

  flit_t expect_local[$];
  flit_t expect_east[$];
  int unsigned solo_id = 32'h1000;

  function automatic flit_t solo_spike(int tree, int parity = 0);
    solo_id++;
    return make_spike(parity, tree, 0, 0, solo_id);
  endfunction

  // Spikes from the west neighbour to local and east, around every error
  task automatic good_traffic(int count);
    repeat (count) begin
      flit_t flit = solo_spike(1);
      peer_west.send(1, flit);
      expect_local.push_back(flit);
      expect_east.push_back(flit);
    end
  endtask

  task automatic error_step(int expected[NumErrClasses], string what);
    good_traffic(2);
    solo_settle();
    solo_check_errors(expected, what);
  endtask

  function automatic bit take(ref flit_t list[$], input flit_t flit);
    foreach (list[i])
      if (list[i] == flit) begin
        list.delete(i);
        return 1;
      end
    return 0;
  endfunction

  task automatic test_errors();
    int expected[NumErrClasses] = '{default: 0};
    flit_t flit;
    flit_t lost;
    longint earlier;
    longint east_credits;
    logic [31:0] data;
    solo_reset();
    expect_local.delete();
    expect_east.delete();
    peer_east.arrivals.delete();
    peer_west.arrivals.delete();
    peer_south.arrivals.delete();
    peer_north.arrivals.delete();

    // Trees: 1 local and east, 2 east and local, 3 north and local, 4 empty,
    // 5 south, 6 east, 7 local
    solo_write(RegPosition, 0);
    solo_write(RegSize, 32'h0303);
    solo_write(RegCredits, 32'h8888);
    solo_write(RegTable + 0, 32'h1411_1100);
    solo_write(RegTable + 1, 32'h1001_0800);
    solo_write(RegPortEnable, 32'hB);
    peer_east.start(8, 8, 0, 0);
    peer_west.start(8, 8, 1, 1);
    peer_south.start(8, 8, 1, 1);
    solo_write(RegCtrl, 1);
    error_step(expected, "no error");

    // U-turn on the east input
    flit = solo_spike(2);
    peer_east.send(0, flit);
    expect_local.push_back(flit);
    expected[ErrTurn]++;
    error_step(expected, "TURN");

    // Branch to the disabled north port
    flit = solo_spike(3);
    solo_inject(flit);
    expect_local.push_back(flit);
    expected[ErrDisabledBranch]++;
    error_step(expected, "DISABLED_BRANCH");

    // Empty entry
    peer_east.send(0, solo_spike(4));
    expected[ErrNoBranch]++;
    error_step(expected, "NO_BRANCH");

    // VC 3 takes no slot and returns no credit
    east_credits = solo_credit_pulses[East][0] + solo_credit_pulses[East][1] +
        solo_credit_pulses[East][2];
    peer_east.force_send(3, solo_spike(7));
    expected[ErrBadVc]++;
    wait_cycles(30);
    if (solo_credit_pulses[East][0] + solo_credit_pulses[East][1] + solo_credit_pulses[East][2] !=
        east_credits)
      fail("solo", "credit returned for a VC3 flit");
    error_step(expected, "BAD_VC");

    // Wrong types on the link and from the core
    peer_east.send(0, make_mgmt(TypeWrite, 0, 0, RegRemoteWdata, 0, 32'hBAD0_0001));
    peer_east.send(2, solo_spike(7));
    solo_inject(make_mgmt(TypeWrite, 0, 0, RegRemoteWdata, 0, 32'hBAD0_0002));
    expected[ErrBadType] += 3;
    error_step(expected, "BAD_TYPE");
    solo_read(RegRemoteWdata, data);
    if (data[31:16] == 16'hBAD0) fail("solo", "a dropped management write took effect");

    // Disabled port (no credit) and VC0 of the dateline input (slot taken, credit returned)
    peer_north.force_send(0, solo_spike(7));
    peer_west.allow_dead = 1;
    peer_west.send(0, solo_spike(7));
    expected[ErrDeadChannel] += 2;
    wait_cycles(40);
    if (peer_west.tx_count[0] != 8)
      fail("solo", $sformatf("west VC0 holds %0d of 8 credits after the dead-channel flit",
                             peer_west.tx_count[0]));
    for (int v = 0; v < 3; v++)
      if (solo_credit_pulses[North][v] != 0) fail("solo", "credit returned on the disabled port");
    peer_west.allow_dead = 0;
    error_step(expected, "DEAD_CHANNEL");

    // Management flits outside the torus and through the disabled port
    peer_east.send(2, make_mgmt(TypeWrite, 7, 0, RegRemoteWdata, 0, 32'h1));
    peer_east.send(2, make_mgmt(TypeWrite, 0, 1, RegRemoteWdata, 0, 32'h2));
    expected[ErrUndeliverable] += 2;
    error_step(expected, "UNDELIVERABLE");

    // A credit above the initial count, then the counter still stops at 8
    peer_east.spurious[0] = 1;
    expected[ErrCreditOverflow]++;
    wait_cycles(20);
    earlier = peer_east.received[0];
    peer_east.credit_hold[0] = 1;
    for (int i = 0; i < 10; i++) begin
      flit = solo_spike(6);
      solo_inject(flit);
      expect_east.push_back(with_source(flit, 0, 0));
    end
    wait_cycles(100);
    if (peer_east.received[0] - earlier != 8)
      fail("solo", $sformatf("%0d VC0 flits left east with 8 credits after a credit overflow",
                             peer_east.received[0] - earlier));
    peer_east.credit_hold[0] = 0;
    error_step(expected, "CREDIT_OVERFLOW");

    // Second token of one parity on one channel
    peer_east.send(0, make_token(0));
    peer_east.send(0, make_token(0));
    expected[ErrTokenRepeat]++;
    error_step(expected, "TOKEN_REPEAT");
    solo_expect(RegFlushFlags, 32'h1, 32'h01FF_01FF, "token flag of east VC0");

    // Fill the east VC0 slots behind a blocked south output, then one more
    earlier = peer_south.received[1];
    peer_south.credit_hold[1] = 1;
    for (int i = 0; i < 16; i++) peer_east.send(0, solo_spike(5));
    begin
      longint start = cycle;
      while ((peer_east.tx_pending() != 0 || peer_east.tx_count[0] != 0) && cycle - start < 2000)
        @(posedge clk);
    end
    wait_cycles(10);
    if (peer_south.received[1] - earlier != 8)
      fail("solo", $sformatf("%0d flits left south with 8 credits", peer_south.received[1] - earlier));
    lost = solo_spike(5);
    peer_east.force_send(0, lost);
    expected[ErrSlotOverflow]++;
    good_traffic(4);
    wait_cycles(60);
    peer_south.credit_hold[1] = 0;
    error_step(expected, "SLOT_OVERFLOW");
    if (peer_south.received[1] - earlier != 16)
      fail("solo", $sformatf("%0d of 16 spikes left south", peer_south.received[1] - earlier));
    foreach (peer_south.arrivals[i])
      if (peer_south.arrivals[i].flit == lost) fail("solo", "the overflowing flit was forwarded");

    // Response with no read in flight
    solo_read(RegRemoteRdata, data);
    peer_east.send(2, make_mgmt(TypeResponse + 1, 0, 0, RegRemoteRdata, 0, 32'h3));
    expected[ErrStrayResponse]++;
    error_step(expected, "STRAY_RESPONSE");
    solo_expect(RegRemoteRdata, data, '1, "stray response data");

    // Spike and token of the wrong parity from the core
    solo_inject(solo_spike(7, 1));
    solo_inject(make_token(1));
    expected[ErrInjParity] += 2;
    flit = solo_spike(7);
    solo_inject(flit);
    expect_local.push_back(flit);
    error_step(expected, "INJ_PARITY");
    solo_expect(RegFlush, 32'h4, 32'hF, "no hold after a dropped token");

    // Remote writes that APB would refuse, and one that it takes
    peer_east.send(2, make_mgmt(TypeWrite, 0, 0, RegId, 0, 32'h1));
    peer_east.send(2, make_mgmt(TypeWrite, 0, 0, RegPosition, 0, 32'h0101));
    peer_east.send(2, make_mgmt(TypeWrite, 0, 0, 'h0FF, 0, 32'h1));
    peer_east.send(2, make_mgmt(TypeWrite, 0, 0, RegRemoteWdata, 0, 32'h5A5A_0003));
    expected[ErrRemoteReject] += 3;
    error_step(expected, "REMOTE_REJECT");
    solo_expect(RegPosition, 0, 32'hFFFF, "rejected write");
    solo_expect(RegRemoteWdata, 32'h5A5A_0003, '1, "accepted remote write");

    // Traffic around the errors
    peer_east.check_quiet();
    peer_west.check_quiet();
    peer_south.check_quiet();
    foreach (solo_ejected[i])
      if (!take(expect_local, solo_ejected[i]))
        fail("solo", $sformatf("unexpected ejection 0x%016h", solo_ejected[i]));
    if (expect_local.size() != 0)
      fail("solo", $sformatf("%0d expected local deliveries missing", expect_local.size()));
    foreach (peer_east.arrivals[i])
      if (!take(expect_east, peer_east.arrivals[i].flit))
        fail("solo", $sformatf("unexpected flit 0x%016h on east", peer_east.arrivals[i].flit));
    if (expect_east.size() != 0)
      fail("solo", $sformatf("%0d expected east flits missing", expect_east.size()));
    if (peer_west.arrivals.size() != 0 || solo_out_flits[North] != 0)
      fail("solo", "flits left west or north");
  endtask

  //--------------------------------------------------------------------------
  // Remote access on the torus
  //--------------------------------------------------------------------------

  task automatic test_remote_rw();
    logic [31:0] data;
    logic [31:0] status;
    prepare_torus(4, 4);
    bring_up();
    for (int t = 0; t < tile_count; t++) tile_expect(t, RegRemoteStatus, 0, 32'hFF, "after reset");

    // Every pair, one requester per destination in each round
    for (int round = 0; round < tile_count; round++) begin
      for (int s = 0; s < tile_count; s++) begin
        automatic int source = s;
        automatic int dest = (s + round) % tile_count;
        fork
          begin
            logic [31:0] position;
            logic [31:0] result;
            remote_write_check(source, dest, RegTable + 16 + source, "remote_rw");
            remote_access(source, 1, tile_x[dest], tile_y[dest], RegPosition, '0, position, result);
            if (result !== StatusDone || position[15:0] !== 16'(tile_x[dest] | tile_y[dest] << 8))
              fail(tile_name(source), $sformatf("POSITION of %s reads 0x%08h with status 0x%02h",
                                                tile_name(dest), position, result));
          end
        join_none
      end
      wait fork;
    end

    // Error response, and a rejected posted write
    remote_access(5, 1, 2, 2, 'h0FF, '0, data, status);
    if (status !== (StatusDone | StatusError) || data !== 0)
      fail("tile(1,1)", $sformatf("read of an unmapped word: status 0x%02h data 0x%08h", status, data));
    remote_access(5, 0, 2, 2, RegId, 32'h1234, data, status);
    if (status !== StatusDone)
      fail("tile(1,1)", $sformatf("write to ID: status 0x%02h", status));
    remote_access(5, 1, 2, 2, RegId, '0, data, status);
    if (status !== StatusDone || data !== IdValue)
      fail("tile(1,1)", $sformatf("read of ID: status 0x%02h data 0x%08h", status, data));
    extra_errors[10][ErrRemoteReject] = 1;
    check_torus(0, "remote_rw");
  endtask

  task automatic test_remote_table_dateline();
    int source;
    int target;
    int above;
    int tree = 9;
    int word = RegTable + 2;
    logic [31:0] data;
    logic [31:0] status;
    logic [7:0] apb_byte;
    prepare_torus(4, 4);
    source = tile_of(3, 0);
    target = tile_of(0, 0);
    above = tile_of(0, 1);
    set_mask(3, 0, tree, 1 << East);
    set_mask(0, 0, tree, 1 << Local);
    set_mask(0, 1, tree, 1 << Local);
    set_mask(0, 0, 8, 1 << South);
    set_mask(0, 0, 10, 1 << West);
    set_mask(0, 0, 11, 1 << North);
    bring_up();

    // Before: the spikes end at (0,0)
    add_spikes(source, 0, tree, 3);
    run_steps_all(0, 1);
    check_torus(1, "before the table write");
    if (fa_ref_errors(0, 0, ErrNoBranch) != 0) fail("model", "unexpected NO_BRANCH");

    // Remote write of entry 9 only, across the x dateline, while APB at
    // (0,0) keeps writing entry 8 of the same word
    fork
      remote_access(source, 0, 0, 0, word, 32'h7F5F_841F, data, status);
      begin
        logic [31:0] unused;
        logic err;
        for (int i = 0; i < 48; i++) begin
          apb_byte = 8'(i % 2 == 0 ? 1 << Local : 1 << South);
          tile_apb(target, 1, word, {24'h0, apb_byte}, 4'b0001, unused, err);
          if (err) fail(tile_name(target), "pslverr on a table byte write");
        end
      end
    join
    if (status !== StatusDone)
      fail(tile_name(source), $sformatf("remote table write ends with status 0x%02h", status));
    wait_cycles(50);
    tile_expect(target, word, {8'h04, 8'h02, 8'h04, apb_byte}, '1, "both table updates kept");
    remote_access(source, 1, 0, 0, word, '0, data, status);
    if (status !== StatusDone || data !== {8'h04, 8'h02, 8'h04, apb_byte})
      fail(tile_name(source), $sformatf("remote read of the word gives 0x%08h status 0x%02h", data,
                                        status));
    table_mask[target][tree] = 5'(1 << North);
    table_mask[target][8] = 5'(apb_byte);
    fa_ref_set_entry(0, 0, tree, 1 << North);
    fa_ref_set_entry(0, 0, 8, int'(apb_byte));

    // After: the spikes turn north at (0,0) and end at (0,1)
    add_spikes(source, 1, tree, 3);
    run_steps_all(1, 1);
    check_torus(2, "after the table write");
    if (fa_ref_pending(0, 1, 1) != 0) fail("model", "spikes still expected at (0,1)");
  endtask

  task automatic test_refused_destination();
    int dests[$] = '{4, 0, 0, 4, 200, 1, 3, 9};
    prepare_torus(4, 4);
    bring_up();
    foreach (dests[i]) begin
      if (i % 2 == 1) continue;
      for (int t = 0; t < tile_count; t += 5) begin
        longint sent_before = 0;
        longint sent_after = 0;
        logic [31:0] data;
        logic [31:0] status;
        for (int k = 0; k < tile_count; k++) sent_before += vc2_sent[k];
        for (int read = 0; read < 2; read++) begin
          remote_access(t, read, dests[i], dests[i+1], RegRemoteWdata, 32'h1, data, status);
          if (status !== (StatusDone | StatusError))
            fail(tile_name(t), $sformatf("%s to (%0d,%0d) outside the torus: status 0x%02h",
                                         read != 0 ? "read " : "write", dests[i], dests[i+1], status));
        end
        wait_cycles(40);
        for (int k = 0; k < tile_count; k++) sent_after += vc2_sent[k];
        if (sent_after != sent_before)
          fail(tile_name(t), "a VC2 flit was sent for a refused command");
        remote_access(t, 0, 1, 1, RegRemoteWdata, 32'h1, data, status);
        if (status !== StatusDone)
          fail(tile_name(t), $sformatf("write after a refused one ends with status 0x%02h", status));
        wait_cycles(40);
      end
    end
    check_torus(0, "refused_destination");
  endtask

  task automatic test_late_response();
    int requester;
    int slow;
    int other;
    int held_tag;
    longint sent_before;
    logic [31:0] held_before;
    logic [31:0] held_after;
    logic [31:0] strays_before;
    logic [31:0] strays_after;
    logic [31:0] data;
    logic [31:0] status;
    prepare_torus(4, 4);
    requester = tile_of(0, 0);
    slow = tile_of(2, 0);
    other = tile_of(3, 0);

    // Responses from (2,0) and (3,0) come back over the slow (3,0) east link;
    // requests to (3,0) leave over the slow (0,0) west link
    link_flit_delay[other][East] = 60;
    link_flit_delay[requester][West] = 60;
    bring_up();

    // A read that times out, then a read of the same address elsewhere
    tile_write(requester, RegRemoteTimeout, 20);
    remote_access(requester, 1, 2, 0, RegPosition, '0, data, status);
    if ((status & 32'hF) !== (StatusDone | StatusTimeout) || $countones(status[7:4]) != 1)
      fail(tile_name(requester), $sformatf("timed-out read ends with status 0x%02h", status));
    held_tag = 0;
    while (held_tag < 3 && !status[4+held_tag]) held_tag++;
    tile_write(requester, RegRemoteTimeout, 32'h10000);
    remote_access(requester, 1, 3, 0, RegPosition, '0, data, status);
    if (status !== StatusDone || data[15:0] !== 16'h0003)
      fail(tile_name(requester), $sformatf(
           "second read returns 0x%08h with status 0x%02h, expected 0x0003 with 0x02", data, status));
    tile_expect(requester, RegErrCount + ErrStrayResponse, 1, '1, "late response");
    $display("late response of tag %0d counted as stray", held_tag);

    // Four held tags, a refused read, then abort
    tile_write(requester, RegRemoteTimeout, 2);
    for (int i = 0; i < 4; i++) begin
      remote_access(requester, 1, 3, 0, RegPosition, '0, data, status);
      if ((status & 32'hF) !== (StatusDone | StatusTimeout))
        fail(tile_name(requester), $sformatf("read %0d of four ends with status 0x%02h", i, status));
    end
    if (status[7:4] !== 4'hF)
      fail(tile_name(requester), $sformatf("held tags 0x%0h after four timeouts", status[7:4]));
    wait_cycles(5);
    sent_before = vc2_sent[requester];
    remote_access(requester, 1, 3, 0, RegPosition, '0, data, status);
    if (status !== (32'hF0 | StatusDone | StatusError))
      fail(tile_name(requester), $sformatf("read with four held tags ends with status 0x%02h",
                                           status));
    wait_cycles(30);
    if (vc2_sent[requester] != sent_before)
      fail(tile_name(requester), "the refused read sent a flit");
    // Abort frees no tag. A tag may only clear between the two status reads
    // by a late response, and strays are read before and after them.
    tile_read(requester, RegErrCount + ErrStrayResponse, strays_before);
    tile_read(requester, RegRemoteStatus, held_before);
    tile_write(requester, RegRemoteCmd, 32'h4);
    tile_read(requester, RegRemoteStatus, held_after);
    tile_read(requester, RegErrCount + ErrStrayResponse, strays_after);
    if (held_before[7:4] == 0 || (held_after[7:4] & ~held_before[7:4]) != 0 ||
        $countones(held_before[7:4] & ~held_after[7:4]) > strays_after - strays_before)
      fail(tile_name(requester), $sformatf("abort: tags 0x%0h held before and 0x%0h after, with %0d late responses between",
                                           held_before[7:4], held_after[7:4], strays_after - strays_before));

    // The four late responses are stray and free their tags
    wait_cycles(400);
    tile_expect(requester, RegErrCount + ErrStrayResponse, 5, '1, "late responses");
    tile_expect(requester, RegRemoteStatus, 0, 32'hF0, "tags after the late responses");
    tile_write(requester, RegRemoteTimeout, 32'h10000);
    remote_access(requester, 1, 3, 0, RegPosition, '0, data, status);
    if (status !== StatusDone || data[15:0] !== 16'h0003)
      fail(tile_name(requester), $sformatf("read after the late responses returns 0x%08h with status 0x%02h",
                                           data, status));
    extra_errors[requester][ErrStrayResponse] = 5;
    check_torus(0, "late_response");
  endtask

  //--------------------------------------------------------------------------
  // Late responses of aborted and timed-out reads at one router at (1,1)
  //--------------------------------------------------------------------------

  localparam int ReuseWord = 'h0AB;

  task automatic reuse_setup();
    solo_reset();
    peer_east.arrivals.delete();
    peer_west.arrivals.delete();
    solo_write(RegPosition, 32'h0101);
    solo_write(RegSize, 32'h0303);
    solo_write(RegCredits, 32'h8888);
    solo_write(RegPortEnable, 32'h3);
    peer_east.start(8, 8, 0, 0);
    peer_west.start(8, 8, 0, 0);
    solo_write(RegCtrl, 1);
    solo_write(RegRemoteTimeout, 0);
  endtask

  // (2,1) is one hop east and (0,1) one hop west, so a request leaves on that
  // port and its response comes back in on it
  function automatic int reuse_flits(bit east);
    return east ? peer_east.arrivals.size() : peer_west.arrivals.size();
  endfunction

  // The first flit on the link after the seen ones is the request
  task automatic reuse_request(bit east, int seen, flit_t expected, string what,
                               output flit_t flit);
    longint start = cycle;
    flit_t mask = ftype(expected) == TypeRead ? ~64'h3 : '1;
    while (reuse_flits(east) == seen && cycle - start < 200) @(posedge clk);
    flit = '0;
    if (reuse_flits(east) == seen) begin
      fail("solo", $sformatf("%s: no request left %s", what, east ? "east" : "west"));
      return;
    end
    flit = east ? peer_east.arrivals[seen].flit : peer_west.arrivals[seen].flit;
    if ((flit & mask) !== (expected & mask))
      fail("solo", $sformatf("%s: request 0x%016h, expected 0x%016h", what, flit, expected));
  endtask

  // Starts a read and returns the tag its request carries
  task automatic reuse_read(int dest_x, int word, string what, output int tag);
    flit_t flit;
    int seen = reuse_flits(dest_x == 2);
    solo_write(RegRemoteDest, 32'(dest_x) | 32'h100);
    solo_write(RegRemoteAddr, 32'(word));
    solo_write(RegRemoteCmd, 32'h2, 4'hF, 0, what);
    reuse_request(dest_x == 2, seen, make_read(dest_x, 1, word, 1, 1, 0), what, flit);
    tag = int'(flit[1:0]);
  endtask

  task automatic reuse_write(logic [31:0] data, string what);
    flit_t flit;
    logic [31:0] status;
    int seen = reuse_flits(1);
    solo_write(RegRemoteDest, 32'h0102);
    solo_write(RegRemoteAddr, ReuseWord);
    solo_write(RegRemoteWdata, data);
    solo_write(RegRemoteCmd, 32'h1, 4'hF, 0, what);
    reuse_request(1, seen, make_mgmt(TypeWrite, 2, 1, ReuseWord, 0, data), what, flit);
    reuse_wait(status);
    if (status[3:0] !== StatusDone)
      fail("solo", $sformatf("%s: status 0x%02h, expected 0x02", what, status[3:0]));
  endtask

  function automatic void reuse_answer(bit east, int tag, int word, logic [31:0] data);
    flit_t flit = make_mgmt(TypeResponse + tag, 1, 1, word, 0, data);
    if (east) peer_east.send(2, flit);
    else peer_west.send(2, flit);
  endfunction

  task automatic reuse_wait(output logic [31:0] status);
    longint start = cycle;
    do solo_read(RegRemoteStatus, status); while (status[0] && cycle - start < 500);
  endtask

  // Three reads of (0,1), each answered at once, use up the other tags
  task automatic reuse_other_reads(string what);
    for (int i = 0; i < 3; i++) begin
      int tag;
      logic [31:0] status;
      logic [31:0] value = 32'h0D20_0000 + 32'(i);
      reuse_read(0, RegPosition, what, tag);
      reuse_answer(0, tag, RegPosition, value);
      reuse_wait(status);
      if (status[3:0] !== StatusDone)
        fail("solo", $sformatf("%s: read %0d of (0,1) ends with status 0x%02h", what, i,
                               status[7:0]));
      solo_expect(RegRemoteRdata, value, '1, what);
    end
  endtask

  // Read "old" of word 0x0AB of (2,1) was abandoned. Software writes the word
  // and reads it back with a fencing read, and (2,1) answers the old read
  // (old data) and then the fencing read (new data). The old response arrives
  // while the fencing read waits and must be dropped as stray.
  task automatic reuse_fence(int old_tag, logic [31:0] old_data, logic [31:0] new_data,
                             int strays_before, string what);
    int tag;
    logic [31:0] mid_status;
    logic [31:0] end_status;
    logic [31:0] rdata;
    logic [31:0] strays_mid;
    logic [31:0] strays_end;
    reuse_write(new_data, what);
    reuse_read(2, ReuseWord, what, tag);
    reuse_answer(1, old_tag, ReuseWord, old_data);
    wait_cycles(40);
    solo_read(RegRemoteStatus, mid_status);
    solo_read(RegErrCount + ErrStrayResponse, strays_mid);
    reuse_answer(1, tag, ReuseWord, new_data);
    reuse_wait(end_status);
    solo_read(RegRemoteRdata, rdata);
    wait_cycles(10);
    solo_read(RegErrCount + ErrStrayResponse, strays_end);
    $display("%s: old read tag %0d, fencing read tag %0d, status 0x%02h after the old response and 0x%02h at the end, REMOTE_RDATA 0x%08h, STRAY_RESPONSE %0d then %0d",
             what, old_tag, tag, mid_status[7:0], end_status[7:0], rdata, strays_mid, strays_end);

    if (rdata !== new_data)
      fail("solo", $sformatf("%s: fencing read returns 0x%08h, expected 0x%08h", what, rdata,
                             new_data));
    if (mid_status[7:0] !== StatusBusy)
      fail("solo", $sformatf("%s: status 0x%02h after the old read's response, expected 0x01",
                             what, mid_status[7:0]));
    if (tag == old_tag)
      fail("solo", $sformatf("%s: fencing read took tag %0d, still held by the old read", what,
                             tag));
    if (strays_mid !== 32'(strays_before + 1) || strays_end !== 32'(strays_before + 1))
      fail("solo", $sformatf("%s: STRAY_RESPONSE %0d after the old response and %0d at the end, expected %0d",
                             what, strays_mid, strays_end, strays_before + 1));
    if (end_status[7:0] !== StatusDone)
      fail("solo", $sformatf("%s: fencing read ends with status 0x%02h, expected 0x02", what,
                             end_status[7:0]));
  endtask

  // Four reads of (0,1): one must take the freed tag and none the held one
  task automatic reuse_check_tags(int freed, int held, string what);
    bit taken = 0;
    for (int i = 0; i < 4; i++) begin
      int tag;
      logic [31:0] status;
      reuse_read(0, RegPosition, what, tag);
      reuse_answer(0, tag, RegPosition, 32'h0D30_0000 + 32'(i));
      reuse_wait(status);
      if (status[3:0] !== StatusDone)
        fail("solo", $sformatf("%s: read %0d of (0,1) ends with status 0x%02h", what, i,
                               status[7:0]));
      if (tag == held) fail("solo", $sformatf("%s: a read took held tag %0d", what, tag));
      if (tag == freed) taken = 1;
    end
    if (!taken) fail("solo", $sformatf("%s: no read took freed tag %0d", what, freed));
  endtask

  // Read of (1,0), one hop south, answered by the south peer
  task automatic reuse_south_read(output int tag);
    flit_t flit;
    logic [31:0] status;
    longint start = cycle;
    int seen = peer_south.arrivals.size();
    solo_write(RegRemoteDest, 32'h0001);
    solo_write(RegRemoteAddr, RegId);
    solo_write(RegRemoteCmd, 32'h2, 4'hF, 0, "read of (1,0)");
    while (peer_south.arrivals.size() == seen && cycle - start < 200) @(posedge clk);
    tag = -1;
    if (peer_south.arrivals.size() == seen) begin
      fail("solo", "read of (1,0): no request left south");
      return;
    end
    flit = peer_south.arrivals[seen].flit;
    if ((flit & ~64'h3) !== (make_read(1, 0, RegId, 1, 1, 0) & ~64'h3))
      fail("solo", $sformatf("read of (1,0): request 0x%016h", flit));
    tag = int'(flit[1:0]);
    peer_south.send(2, make_mgmt(TypeResponse + tag, 1, 1, RegId, 0, IdValue));
    reuse_wait(status);
    if (status[3:0] !== StatusDone)
      fail("solo", $sformatf("read of (1,0) ends with status 0x%02h", status[7:0]));
  endtask

  task automatic test_late_response_reuse();
    int tag_a;
    int tag_b;
    int tag_g;
    int tag_h;
    int tag;
    logic [31:0] status;
    int expected[NumErrClasses] = '{default: 0};
    reuse_setup();

    // Read A, aborted while it waits, keeps its tag held
    reuse_read(2, ReuseWord, "read A", tag_a);
    solo_expect(RegRemoteStatus, StatusBusy, 32'hFF, "read A in flight");
    solo_write(RegRemoteCmd, 32'h4, 4'hF, 0, "abort of read A");
    solo_read(RegRemoteStatus, status);
    reuse_other_reads("after the abort");
    reuse_fence(tag_a, 32'h1111_1111, 32'h2222_2222, 0, "aborted read");
    if (status[7:0] !== 8'(1 << (4 + tag_a)))
      fail("solo", $sformatf("status 0x%02h after the abort of read A, expected tag %0d held",
                             status[7:0], tag_a));
    expected[ErrStrayResponse] = 1;

    // Read B times out. A later abort frees nothing.
    solo_write(RegRemoteTimeout, 40);
    reuse_read(2, ReuseWord, "read B", tag_b);
    reuse_wait(status);
    if (status[7:0] !== (StatusDone | StatusTimeout | 8'(1 << (4 + tag_b))))
      fail("solo", $sformatf("read B ends with status 0x%02h, expected a timeout with tag %0d held",
                             status[7:0], tag_b));
    solo_write(RegRemoteTimeout, 0);
    solo_write(RegRemoteCmd, 32'h4, 4'hF, 0, "abort after the timeout");
    solo_expect(RegRemoteStatus, StatusDone | StatusTimeout | 32'(1 << (4 + tag_b)), 32'hFF,
                "abort after the timeout");
    reuse_other_reads("after the timeout");
    reuse_fence(tag_b, 32'h2222_2222, 32'h3333_3333, 1, "timed-out read");
    expected[ErrStrayResponse] = 2;

    // Read G to (1,0) is dropped at the disabled south port, and (2,1) never
    // answers read H. Both time out and keep their tags.
    solo_write(RegRemoteTimeout, 40);
    solo_write(RegRemoteDest, 32'h0001);
    solo_write(RegRemoteAddr, ReuseWord);
    solo_write(RegRemoteCmd, 32'h2, 4'hF, 0, "read G");
    reuse_wait(status);
    tag_g = $clog2(int'(status[7:4]));
    if (status[3:0] !== (StatusDone | StatusTimeout) || $countones(status[7:4]) != 1)
      fail("solo", $sformatf("read G ends with status 0x%02h, expected a timeout with one tag held",
                             status[7:0]));
    expected[ErrUndeliverable] = 1;
    reuse_read(2, ReuseWord, "read H", tag_h);
    reuse_wait(status);
    if (status[7:0] !== (StatusDone | StatusTimeout | 8'(1 << (4 + tag_g)) | 8'(1 << (4 + tag_h))))
      fail("solo", $sformatf("read H ends with status 0x%02h, expected a timeout with tags %0d and %0d held",
                             status[7:0], tag_g, tag_h));
    solo_write(RegRemoteTimeout, 0);

    // A completed read of (2,1) fences H, so its tag alone is freed
    reuse_read(2, RegId, "fencing read of (2,1)", tag);
    reuse_answer(1, tag, RegId, IdValue);
    reuse_wait(status);
    if (status[3:0] !== StatusDone)
      fail("solo", $sformatf("fencing read of (2,1) ends with status 0x%02h", status[7:0]));
    solo_write(RegRemoteCmd, 32'h10 << tag_h, 4'hF, 0, "free of H's tag");
    solo_expect(RegRemoteStatus, StatusDone | 32'(1 << (4 + tag_g)), 32'hFF, "free of H's tag");
    reuse_check_tags(tag_h, tag_g, "after the free of H's tag");

    // With the south port enabled, a completed read of (1,0) fences G
    solo_write(RegPortEnable, 32'hB);
    peer_south.start(8, 8, 0, 0);
    reuse_south_read(tag);
    solo_write(RegRemoteCmd, 32'h10 << tag_g, 4'hF, 0, "free of G's tag");
    solo_expect(RegRemoteStatus, StatusDone, 32'hFF, "free of G's tag");
    reuse_check_tags(tag_g, -1, "after the free of G's tag");

    solo_settle();
    solo_check_errors(expected, "late_response_reuse");
    peer_east.check_quiet();
    peer_west.check_quiet();
    peer_south.check_quiet();
  endtask

  //--------------------------------------------------------------------------
  // VC2 with one credit, and the idle-ring bubble case
  //--------------------------------------------------------------------------

  // Write and read-back pairs from every tile to every tile in random order,
  // at most four requests outstanding toward one tile
  task automatic remote_load(int sources[$], int dests[$], string what);
    foreach (sources[i]) begin
      automatic int source = sources[i];
      fork
        begin
          int order[$] = dests;
          order.shuffle();
          foreach (order[j]) begin
            int dest = order[j];
            while (dest_load[dest] > 2) @(posedge clk);
            dest_load[dest] += 2;
            remote_write_check(source, dest, RegTable + 16 + source, what);
            dest_load[dest] -= 2;
          end
        end
      join_none
    end
    wait fork;
  endtask

  task automatic test_vc2_one_credit();
    int sizes[$] = '{8, 2, 3, 3, 2, 3, 7, 2, 1, 8};
    int only = -1;
    void'($value$plusargs("run=%d", only));
    for (int run = 0; run < sizes.size(); run += 2) begin
      int everyone[$];
      string what = $sformatf("vc2_one_credit %0dx%0d", sizes[run], sizes[run+1]);
      if (only >= 0 && run != 2 * only) continue;
      prepare_torus(sizes[run], sizes[run+1]);
      set_all_credits(1);
      legal_trees(16);
      random_spikes(0, 4, 3);
      bring_up();
      for (int t = 0; t < tile_count; t++) everyone.push_back(t);
      fork
        run_steps_all(0, 4);
        remote_load(everyone, everyone, what);
      join
      check_torus(4, what);
      $display("%s: %0d remote pairs done by cycle %0d", what, tile_count * tile_count, cycle);
    end
  endtask

  task automatic test_bubble_idle_ring();
    int source;
    int target;
    logic [31:0] data;
    logic [31:0] status;
    longint start;
    prepare_torus(4, 4);
    set_all_credits(1);
    bring_up();
    source = tile_of(3, 0);
    target = tile_of(0, 0);
    tile_write(target, RegTable + 'h30, 0);
    remote_access(source, 0, 0, 0, RegTable + 'h30, 32'h8585_8585, data, status);
    if (status !== StatusDone)
      fail(tile_name(source), $sformatf("posted write ends with status 0x%02h", status));
    start = cycle;
    do tile_read(target, RegTable + 'h30, data);
    while (data !== 32'h0505_0505 && cycle - start < 5000);
    if (data !== 32'h0505_0505)
      fail(tile_name(target), $sformatf(
           "write from (3,0) over the idle x dateline not arrived after %0d cycles (%0d VC2 flits left (3,0) east)",
           cycle - start, vc2_sent_port[source][East]));
    check_torus(0, "bubble_idle_ring");
    bubble_idle_sizes();
  endtask

  //--------------------------------------------------------------------------
  // Long credit loops
  //--------------------------------------------------------------------------

  task automatic test_long_credit_loop();
    int steps = 9;
    prepare_torus(4, 4);
    for (int t = 0; t < tile_count; t++)
      for (int p = 0; p < NumTorus; p++) begin
        link_flit_delay[t][p] = pick(10, 40);
        link_credit_delay[t][p] = pick(10, 40);
        link_credits[t][p] = pick(1, 8);
      end
    legal_trees(24);
    for (int t = 0; t < tile_count; t++) begin
      set_mask(tile_x[t], tile_y[t], 48 + t, 1 << East);
      table_mask[neighbour_of[t][East]][48 + t] = 5'(1 << Local);
    end
    bring_up();

    // Step 0 saturates every east link
    for (int t = 0; t < tile_count; t++) begin
      knob_gap[t] = 0;
      add_spikes(t, 0, 48 + t, 40);
    end
    run_steps_all(0, 1);
    $display("east link throughput in step 0 (informational):");
    $display("  link        credits  loop  flits  rate   credits/loop");
    for (int t = 0; t < tile_count; t++) begin
      int loop = link_flit_delay[t][East] + link_credit_delay[t][East] + 5;
      real rate = 0.0;
      if (link_spike_count[t][East] > 1)
        rate = real'(link_spike_count[t][East] - 1) /
            real'(link_spike_last[t][East] - link_spike_first[t][East]);
      $display("  %-10s  %7d  %4d  %5d  %5.3f  %5.3f", tile_name(t), link_credits[t][East], loop,
               link_spike_count[t][East], rate, real'(link_credits[t][East]) / real'(loop));
    end

    // Random steps with flush
    for (int t = 0; t < tile_count; t++) knob_gap[t] = 3;
    for (int t = 0; t < tile_count; t++) tree_users[t].delete();
    for (int k = 0; k < 24; k++)
      for (int t = 0; t < tile_count; t++) if (table_mask[t][k] != 0 && chance(50)) add_user(t, k);
    random_spikes(1, steps - 1, 5);
    run_steps_all(1, steps - 1);
    check_torus(steps, "long_credit_loop");
  endtask

  //--------------------------------------------------------------------------
  // Reset of one router and rejoin
  //--------------------------------------------------------------------------

  task automatic reset_one(int run_width, int run_height, int reset_x, int reset_y, int credits_min,
                           int credits_max, int delay_max, int earlier, int after, string what);
    int victim;
    int row[$];
    int column[$];
    int rings[$];
    int everyone[$];
    longint start;
    bit quiet;
    prepare_torus(run_width, run_height);
    for (int t = 0; t < tile_count; t++)
      for (int p = 0; p < NumTorus; p++) begin
        link_flit_delay[t][p] = pick(0, delay_max);
        link_credit_delay[t][p] = pick(0, delay_max);
        link_credits[t][p] = pick(credits_min, credits_max);
      end
    legal_trees(24);
    random_spikes(0, earlier, 5);
    bring_up();
    victim = tile_of(reset_x, reset_y);
    for (int t = 0; t < tile_count; t++) begin
      everyone.push_back(t);
      if (tile_y[t] == reset_y) row.push_back(t);
      if (tile_x[t] == reset_x) column.push_back(t);
      if (tile_y[t] == reset_y || tile_x[t] == reset_x) rings.push_back(t);
    end

    // Spikes and remote accesses up to the common release of step earlier-1
    for (int t = 0; t < tile_count; t++) knob_gap[t] = 1;
    fork
      run_steps_all(0, earlier);
      remote_load(everyone, rings, what);
    join

    // Wait for the credits of the last flits, so that the link checkers stay exact
    start = cycle;
    do begin
      @(posedge clk);
      quiet = 1;
      for (int t = 0; t < tile_count; t++)
        for (int p = 0; p < NumTorus; p++) if (!link_quiet[t][p]) quiet = 0;
    end while (!quiet && cycle - start < 2000);
    $display("%s: network quiet %0d cycles after the common release of step %0d", what,
             cycle - start, earlier - 1);

    // Disable the rings of the victim, reset and program it
    foreach (rings[i]) begin
      automatic int t = rings[i];
      automatic int mask = port_mask[t] & (tile_y[t] == reset_y ? 'hC : 'hF) &
          (tile_x[t] == reset_x ? 'h3 : 'hF);
      fork
        tile_write(t, RegPortEnable, 32'(mask));
      join_none
    end
    wait fork;
    @(negedge clk);
    tile_active[victim] = 0;
    wait_cycles(10);
    @(negedge clk);
    tile_active[victim] = 1;
    core_command(victim, CoreRestart, earlier, 0, '0);
    tile_expect(victim, RegPortEnable, 0, 32'hF, "after reset");
    tile_expect(victim, RegFlush, 32'h4, 32'h01FF_000F, "after reset");
    program_tile(victim);
    tile_write(victim, RegFlush, 32'(earlier % 2));
    tile_expect(victim, RegFlush, 32'(earlier % 2) * 32'h9 | 32'h4, 32'hF, "parity written");

    // Enable both sides of every link again, then injection
    foreach (rings[i]) begin
      automatic int t = rings[i];
      fork
        tile_write(t, RegPortEnable, 32'(port_mask[t]));
      join_none
    end
    wait fork;
    tile_write(victim, RegCtrl, 1);

    // Steps with releases everywhere, then remote accesses inside the rings
    random_spikes(earlier, after, 5);
    run_steps_all(earlier, after);
    remote_load(rings, rings, what);
    check_torus(earlier + after, what);
  endtask

  task automatic test_reset_mid_traffic();
    reset_one(4, 4, 1, 2, 2, 8, 3, 5, 5, "reset_mid_traffic");
  endtask

  task automatic test_rejoin();
    reset_one(8, 2, 5, 1, 2, 2, 2, 4, 6, "rejoin 8x2");
    reset_one(3, 3, 2, 0, 2, 2, 0, 3, 4, "rejoin 3x3");
  endtask

  //--------------------------------------------------------------------------
  // Several masters toward one tile within the outstanding-request rule
  //--------------------------------------------------------------------------

  localparam int TargetQueue = 4;
  localparam int RouteTree = 40;
  localparam int RouteWord = RegTable + RouteTree / 4;

  // Shared budget toward the target, handed out in request order so that a
  // large transaction is not starved by small ones
  int budget_free = TargetQueue;
  int budget_ticket = 0;
  int budget_turn = 0;
  int budget_peak = 0;

  // Expected target registers, with the bits that read back
  logic [31:0] target_value[int];
  logic [31:0] target_mask[int];
  int master_words[int][$];
  logic [4:0] route_mask[int];
  int masters_busy = 0;

  task automatic budget_take(int units, string who);
    int ticket;
    longint start = cycle;
    ticket = budget_ticket;
    budget_ticket++;
    while ((budget_turn != ticket || budget_free < units) && cycle - start < 100000)
      @(posedge clk);
    if (budget_turn != ticket || budget_free < units)
      fail(who, $sformatf("no budget of %0d toward the target within 100000 cycles", units));
    budget_free -= units;
    budget_turn++;
    if (TargetQueue - budget_free > budget_peak) budget_peak = TargetQueue - budget_free;
  endtask

  function automatic void budget_give(int units);
    budget_free += units;
  endfunction

  // Register state after a remote write: table bytes change only where bit 7 is set
  function automatic logic [31:0] remote_effect(int word, logic [31:0] old, logic [31:0] wdata);
    logic [31:0] merged = old;
    if (word < RegTable) return wdata & target_mask[word];
    for (int k = 0; k < 4; k++) if (wdata[8*k+7]) merged[8*k+:8] = {3'b000, wdata[8*k+:5]};
    return merged;
  endfunction

  function automatic logic [31:0] table_data(int word);
    logic [31:0] value = $urandom;
    if (word >= RegTable && chance(75)) value |= 32'h8080_8080;
    return value;
  endfunction

  // Known start values, written over the target's own APB
  task automatic target_init(int target, int word, logic [31:0] mask);
    logic [31:0] value = $urandom;
    if (word >= RegTable) value &= 32'h1F1F_1F1F;
    tile_write(target, word, value);
    target_value[word] = value & mask;
    target_mask[word] = mask;
  endtask

  task automatic check_remote_read(int t, int target, int word, logic [31:0] data,
                                   logic [31:0] status, logic [31:0] expected, logic [31:0] mask,
                                   string what);
    if (status !== StatusDone)
      fail(tile_name(t), $sformatf("%s: read of word 0x%03h of %s ends with status 0x%02h", what,
                                   word, tile_name(target), status));
    else if ((data & mask) !== (expected & mask))
      fail(tile_name(t), $sformatf(
           "%s: word 0x%03h of %s reads 0x%08h, expected 0x%08h (mask 0x%08h)", what, word,
           tile_name(target), data, expected, mask));
  endtask

  task automatic master_write(int t, int target, int word, logic [31:0] value, string what);
    logic [31:0] data;
    logic [31:0] status;
    remote_access(t, 0, tile_x[target], tile_y[target], word, value, data, status);
    if (status !== StatusDone)
      fail(tile_name(t), $sformatf("%s: write to word 0x%03h of %s ends with status 0x%02h", what,
                                   word, tile_name(target), status));
  endtask

  task automatic master_read(int t, int target, int word, logic [31:0] expected,
                             logic [31:0] mask, string what);
    logic [31:0] data;
    logic [31:0] status;
    remote_access(t, 1, tile_x[target], tile_y[target], word, '0, data, status);
    check_remote_read(t, target, word, data, status, expected, mask, what);
  endtask

  // One transaction of a master: a read alone, or up to three writes and the
  // read that fences them, with the budget held from the first command to the
  // read's completion
  task automatic master_transaction(int m, int t, int target, bit route_write, string what);
    int words[$] = master_words[m];
    int kind = route_write ? 3 : pick(0, 9);
    if (kind < 3) begin
      int word = words[pick(0, words.size() - 1)];
      budget_take(1, tile_name(t));
      master_read(t, target, word, target_value[word], target_mask[word], what);
      budget_give(1);
    end else if (kind == 3 && route_write) begin
      logic [31:0] value = $urandom & 32'h7F7F_7F7F;
      logic [4:0] mask = 5'(pick(1, 31));
      value[8*m+:8] = {3'b100, mask};
      budget_take(2, tile_name(t));
      master_write(t, target, RouteWord, value, what);
      master_read(t, target, RouteWord, 32'(mask) << (8 * m), 32'hFF << (8 * m), what);
      budget_give(2);
      route_mask[m] = mask;
    end else if (kind == 3) begin
      budget_take(2, tile_name(t));
      master_write(t, target, RegId, $urandom, what);
      extra_errors[target][ErrRemoteReject]++;
      master_read(t, target, RegId, IdValue, '1, what);
      budget_give(2);
    end else begin
      int writes = pick(1, TargetQueue - 1);
      int word = words[pick(0, words.size() - 1)];
      int written[$];
      bit same = chance(50);
      budget_take(writes + 1, tile_name(t));
      for (int i = 0; i < writes; i++) begin
        logic [31:0] value;
        if (!same) word = words[pick(0, words.size() - 1)];
        value = table_data(word);
        master_write(t, target, word, value, what);
        target_value[word] = remote_effect(word, target_value[word], value);
        written.push_back(word);
      end
      master_read(t, target, word, target_value[word], target_mask[word], what);

      // The fence has returned the budget, so the other words can be read one at a time
      written = written.unique();
      foreach (written[i])
        if (written[i] != word)
          master_read(t, target, written[i], target_value[written[i]], target_mask[written[i]],
                      what);
      budget_give(writes + 1);
    end
  endtask

  // Steps with random spikes on every tile until the masters are done. In odd
  // rounds the target also sends spikes on the trees that the masters rewrite.
  int busy_step = 0;

  task automatic steps_while_busy(int target, int route_trees, bit route_spikes);
    do begin
      random_spikes(busy_step, 1, 5);
      if (route_spikes)
        for (int m = 0; m < route_trees; m++) add_spikes(target, busy_step, RouteTree + m, 2);
      run_steps_all(busy_step, 1);
      busy_step++;
    end while (masters_busy != 0);
  endtask

  task automatic multi_master(int credits, string what);
    int target;
    int masters[$];
    int rounds = 6;
    longint start;
    int control_words[4] = '{RegRemoteWdata, RegRemoteTimeout, RegRemoteDest, RegRemoteAddr};
    logic [31:0] control_masks[4] = '{'1, 32'hFF_FFFF, 32'hFFFF, 32'hFFF};
    if (!$test$plusargs("watchdog=")) watchdog_cycles = cycle + 1_500_000;
    prepare_torus(4, 4);
    set_all_credits(credits);
    target = tile_of(0, 0);
    masters = '{tile_of(3, 0), tile_of(2, 2), tile_of(0, 3), tile_of(1, 1)};

    // Random trees, one more from every master, and the rewritten trees
    // from the target to itself and its neighbours
    legal_trees(24);
    foreach (masters[m]) legal_tree(24 + m, masters[m]);
    foreach (masters[m]) begin
      route_mask[m] = 5'(1 << Local);
      table_mask[target][RouteTree+m] = 5'(1 << Local);
      for (int p = 0; p < NumTorus; p++)
        table_mask[neighbour_of[target][p]][RouteTree+m] = 5'(1 << Local);
    end
    bring_up();

    // Every master owns four table words and one control register of the target
    target_value.delete();
    target_mask.delete();
    foreach (masters[m]) begin
      master_words[m] = '{};
      for (int k = 0; k < 4; k++) begin
        target_init(target, RegTable + 32 + 4 * m + k, '1);
        master_words[m].push_back(RegTable + 32 + 4 * m + k);
      end
      target_init(target, control_words[m], control_masks[m]);
      master_words[m].push_back(control_words[m]);
    end
    target_value[RegId] = IdValue;
    target_mask[RegId] = '1;
    budget_free = TargetQueue;
    budget_peak = 0;
    busy_step = 0;

    start = cycle;
    for (int round = 0; round < rounds; round++) begin
      masters_busy = masters.size();
      fork
        steps_while_busy(target, masters.size(), round % 2 == 1);
        begin
          foreach (masters[i]) begin
            automatic int m = i;
            fork
              begin
                int count = 10;
                int route_at = round % 2 == 0 ? pick(0, count - 1) : -1;
                for (int n = 0; n < count; n++)
                  master_transaction(m, masters[m], target, n == route_at, what);
                masters_busy--;
              end
            join_none
          end
          wait fork;
        end
      join

      // Read back every register of every master, still within the rule
      foreach (masters[i]) begin
        automatic int m = i;
        fork
          foreach (master_words[m][k]) begin
            int word = master_words[m][k];
            budget_take(1, tile_name(masters[m]));
            master_read(masters[m], target, word, target_value[word], target_mask[word],
                        $sformatf("%s read-back after round %0d", what, round));
            budget_give(1);
          end
        join_none
      end
      wait fork;
      if (budget_free != TargetQueue)
        fail(what, $sformatf("budget %0d after round %0d", budget_free, round));

      // The rewritten entries route the next round's spikes
      foreach (masters[m]) begin
        table_mask[target][RouteTree+m] = route_mask[m];
        fa_ref_set_entry(tile_x[target], tile_y[target], RouteTree + m, int'(route_mask[m]));
      end
      $display("%s: round %0d done at cycle %0d after step %0d", what, round, cycle,
               busy_step - 1);
    end
    tile_expect(target, RouteWord, {3'b000, route_mask[3], 3'b000, route_mask[2], 3'b000,
                                    route_mask[1], 3'b000, route_mask[0]}, '1, what);
    check_torus(busy_step, what);
    $display("%s: %0d steps, %0d cycles, at most %0d requests outstanding toward %s", what,
             busy_step, cycle - start, budget_peak, tile_name(target));
  endtask

  task automatic test_multi_master_1credit();
    multi_master(1, "multi_master_1credit");
  endtask

  task automatic test_multi_master_8credit();
    multi_master(8, "multi_master_8credit");
  endtask

  //--------------------------------------------------------------------------
  // A read right behind the same master's writes sees the last write
  //--------------------------------------------------------------------------

  // Start a command with the destination and address already in place
  task automatic remote_command(int t, bit read, output logic [31:0] status,
                                output logic [31:0] rdata);
    logic [31:0] unused;
    logic err;
    longint start;
    tile_apb(t, 1, RegRemoteCmd, read ? 32'h2 : 32'h1, 4'hF, unused, err);
    if (err) fail(tile_name(t), "pslverr on REMOTE_CMD");
    start = cycle;
    do tile_read(t, RegRemoteStatus, status);
    while (status[0] && cycle - start < 50000);
    if (status[0]) begin
      string kind;
      if (read) kind = "read";
      else kind = "write";
      fail(tile_name(t), $sformatf("remote %s still busy after 50000 cycles", kind));
      dump_vc2();
    end
    rdata = '0;
    if (read) tile_read(t, RegRemoteRdata, rdata);
  endtask

  // Writes back to back and right after them the read of the same word, within
  // the master's own share of the target's queue
  task automatic order_run(int t, int target, int budget, int count, int words[$], string what);
    for (int n = 0; n < count; n++) begin
      int word = words[pick(0, words.size() - 1)];
      int writes = pick(1, budget - 1);
      logic [31:0] data;
      logic [31:0] status;
      tile_write(t, RegRemoteDest, 32'(tile_x[target]) | 32'(tile_y[target]) << 8);
      tile_write(t, RegRemoteAddr, 32'(word));
      for (int i = 0; i < writes; i++) begin
        logic [31:0] value = table_data(word);
        tile_write(t, RegRemoteWdata, value);
        remote_command(t, 0, status, data);
        if (status !== StatusDone)
          fail(tile_name(t), $sformatf("%s: write %0d to word 0x%03h ends with status 0x%02h", what,
                                       n, word, status));
        target_value[word] = remote_effect(word, target_value[word], value);
      end
      remote_command(t, 1, status, data);
      check_remote_read(t, target, word, data, status, target_value[word], target_mask[word],
                        $sformatf("%s, read %0d after %0d writes", what, n, writes));
    end
  endtask

  task automatic test_write_read_order();
    int target;
    int far;
    int near;
    int far_words[$];
    int near_words[$];
    if (!$test$plusargs("watchdog=")) watchdog_cycles = cycle + 1_000_000;
    prepare_torus(4, 4);
    target = tile_of(0, 0);
    far = tile_of(2, 2);
    near = tile_of(1, 0);
    legal_trees(24);
    bring_up();
    target_value.delete();
    target_mask.delete();
    far_words = '{RegTable + 48, RegRemoteWdata};
    near_words = '{RegTable + 49, RegRemoteTimeout};
    target_init(target, RegTable + 48, '1);
    target_init(target, RegTable + 49, '1);
    target_init(target, RegRemoteWdata, '1);
    target_init(target, RegRemoteTimeout, 32'hFF_FFFF);
    busy_step = 0;
    masters_busy = 1;
    fork
      steps_while_busy(target, 0, 0);
      begin
        // One master with the whole queue, then two with half each
        order_run(far, target, TargetQueue, 150, far_words, "write_read_order alone");
        fork
          order_run(far, target, TargetQueue / 2, 150, far_words, "write_read_order far");
          order_run(near, target, TargetQueue / 2, 150, near_words, "write_read_order near");
        join
        masters_busy = 0;
      end
    join
    check_torus(busy_step, "write_read_order");
    $display("write_read_order: %0d steps, done at cycle %0d", busy_step, cycle);
  endtask
  // VC2 mark handoff
  //--------------------------------------------------------------------------

  // Remote write from the tile whose output holds a ring's mark to the next tile
  // across the dateline, on an idle ring, seen at the target over APB
  task automatic idle_ring_write(int source, int target, int word, string what);
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] value = $urandom & 32'h1F1F1F1F;
    longint start;
    tile_write(target, word, 0);
    remote_access(source, 0, tile_x[target], tile_y[target], word, value | 32'h80808080, data,
                  status);
    if (status !== StatusDone)
      fail(tile_name(source), $sformatf("%s: posted write ends with status 0x%02h", what, status));
    start = cycle;
    do tile_read(target, word, data); while (data !== value && cycle - start < 5000);
    if (data !== value)
      fail(tile_name(target), $sformatf(
           "%s: write from %s over the idle dateline not arrived after %0d cycles", what,
           tile_name(source), cycle - start));
  endtask

  // Every ring of several sizes with 1 initial credit: the tile behind each
  // dateline output, which holds that ring's mark, writes across it
  task automatic bubble_idle_sizes();
    int sizes[$] = '{2, 2, 3, 3, 8, 2, 7, 2, 1, 8, 2, 7};
    for (int run = 0; run < sizes.size(); run += 2) begin
      string what = $sformatf("bubble_idle_ring %0dx%0d", sizes[run], sizes[run+1]);
      int word = RegTable + 'h30;
      prepare_torus(sizes[run], sizes[run+1]);
      set_all_credits(1);
      bring_up();
      for (int p = 0; p < NumTorus; p++) begin
        int size = p < North ? width : height;
        int source;
        int target;
        if (size < 2) continue;
        // A ring of 2 sends everything east or north, the shorter way by its tie rule
        if (size == 2 && (p == West || p == South)) continue;
        case (p)
          East: source = tile_of(width - 1, 0);
          West: source = tile_of(0, 0);
          North: source = tile_of(0, height - 1);
          default: source = tile_of(0, 0);
        endcase
        target = neighbour_of[source][p];
        idle_ring_write(source, target, word, $sformatf("%s %s", what, port_name(p)));
        word++;
      end
      check_torus(0, what);
    end
  endtask

  // Solo router at (3,0) of a 4x4 torus with 1 credit on east and west. Its east
  // output is a dateline output and holds the mark of the eastward ring. The
  // west peer stands for the upstream output and holds its acknowledgements.
  task automatic mark_solo_setup();
    solo_reset();
    peer_east.arrivals.delete();
    peer_west.arrivals.delete();
    peer_west.mark_ack_hold = 1;
    solo_write(RegPosition, 32'h0003);
    solo_write(RegSize, 32'h0303);
    solo_write(RegCredits, 32'h8811);
    solo_write(RegPortEnable, 32'h3);
    peer_east.start(1, 1, 1, 1);
    peer_west.start(1, 1, 0, 0);
    solo_write(RegCtrl, 1);
    wait_cycles(5);
  endtask

  // A remote write from (3,0) to (1,0), which enters the eastward ring here
  task automatic mark_solo_enter();
    solo_write(RegRemoteDest, 32'h0001);
    solo_write(RegRemoteAddr, RegTable + 'h31);
    solo_write(RegRemoteWdata, 32'h8181_8181);
    solo_write(RegRemoteCmd, 32'h1);
    wait_cycles(20);
  endtask

  // Lets the west peer send one held acknowledgement
  task automatic release_one_ack();
    @(negedge clk);
    peer_west.mark_ack_hold = 0;
    while (peer_west.tx_mark_pending) @(posedge clk);
    @(negedge clk);
    peer_west.mark_ack_hold = 1;
  endtask

  // The mark leaves with a straight flit while the request is out and comes
  // back with a bubble from downstream, as it can round a ring of 2. The held
  // acknowledgement must then not clear it.
  task automatic test_mark_stale_ack();
    mark_solo_setup();
    mark_solo_enter();
    if (peer_west.tx_mark_requests != 1)
      fail("solo", $sformatf("%0d mark requests upstream, expected 1", peer_west.tx_mark_requests));
    if (peer_east.received[2] != 0) fail("solo", "entering flit left on the mark");

    // A straight flit takes the mark, and the downstream peer returns it
    peer_east.bubble_next = 1;
    peer_west.send(2, make_mgmt(TypeWrite, 0, 0, RegRemoteWdata, 0, 32'h5A5A_0001));
    wait_cycles(30);
    if (peer_east.received[2] != 1)
      fail("solo", $sformatf("%0d VC2 flits left east, expected the straight one only",
                             peer_east.received[2]));
    if (!peer_west.tx_mark) fail("solo", "no bubble upstream when the straight flit took the mark");

    // The stale acknowledgement keeps the mark, so the router asks again
    release_one_ack();
    wait_cycles(30);
    if (peer_east.received[2] != 1) fail("solo", "entering flit left on a stale acknowledgement");
    if (peer_west.tx_mark_requests != 2)
      fail("solo", $sformatf("%0d mark requests after the stale acknowledgement, expected 2",
                             peer_west.tx_mark_requests));
    peer_west.mark_ack_hold = 0;
    wait_cycles(30);
    if (peer_east.received[2] != 2)
      fail("solo", $sformatf("%0d VC2 flits left east after the second acknowledgement, expected 2",
                             peer_east.received[2]));
    solo_settle();
  endtask

  // The downstream peer asks this output for a mark while the output's own
  // request is out. It must be served at once, and the router's own request
  // then no longer clears the mark.
  task automatic test_mark_crossing_requests();
    mark_solo_setup();
    mark_solo_enter();
    if (peer_west.tx_mark_requests != 1)
      fail("solo", $sformatf("%0d mark requests upstream, expected 1", peer_west.tx_mark_requests));
    peer_east.ask_mark();
    wait_cycles(20);
    if (peer_east.rx_mark_acks != 1)
      fail("solo", "request from downstream not served while the output's own request is out");
    if (peer_east.received[2] != 0) fail("solo", "entering flit left on the mark");
    release_one_ack();
    wait_cycles(30);
    if (peer_east.received[2] != 0)
      fail("solo", "entering flit left on the acknowledgement of a request made stale by serving");
    if (peer_west.tx_mark_requests != 2)
      fail("solo", $sformatf("%0d mark requests, expected 2", peer_west.tx_mark_requests));
    peer_west.mark_ack_hold = 0;
    wait_cycles(30);
    if (peer_east.received[2] != 1)
      fail("solo", $sformatf("%0d VC2 flits left east, expected 1", peer_east.received[2]));
    solo_settle();
  endtask

  // Remote accesses from every tile with 1 credit and long links, so that
  // requests and acknowledgements race the flits that move the marks
  task automatic test_vc2_long_links();
    int sizes[$] = '{8, 2, 3, 3, 2, 2};
    int only = -1;
    void'($value$plusargs("run=%d", only));
    for (int run = 0; run < sizes.size(); run += 2) begin
      int everyone[$];
      string what = $sformatf("vc2_long_links %0dx%0d", sizes[run], sizes[run+1]);
      if (only >= 0 && run != 2 * only) continue;
      prepare_torus(sizes[run], sizes[run+1]);
      set_all_credits(1);
      for (int t = 0; t < tile_count; t++)
        for (int p = 0; p < NumTorus; p++) begin
          link_flit_delay[t][p] = pick(0, 40);
          link_credit_delay[t][p] = pick(0, 40);
        end
      legal_trees(16);
      random_spikes(0, 2, 3);
      bring_up();
      for (int t = 0; t < tile_count; t++) everyone.push_back(t);
      fork
        run_steps_all(0, 2);
        remote_load(everyone, everyone, what);
      join
      check_torus(2, what);
      $display("%s: %0d remote pairs done by cycle %0d", what, tile_count * tile_count, cycle);
    end
  endtask
