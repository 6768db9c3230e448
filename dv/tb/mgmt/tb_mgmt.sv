// Management, error, credit loop and reset tests on a small torus and on one router

module tb_mgmt;

  import fa_tb_pkg::*;
  import fa_ref_pkg::*;

  localparam int MaxTiles = 16;
  localparam int MaxTrees = 64;
  localparam int TableWords = MaxTrees / 4;

  // Clock, resets and run control
  logic   clk = 0;
  logic   rst_n = 0;
  logic   solo_rst_n = 0;
  longint cycle = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  string test_name = "";
  int unsigned seed = 1;
  longint watchdog_cycles = 2_000_000;
  bit finished = 0;

  // Torus geometry, tile t sits at (t mod width, t div width)
  int width = 1;
  int height = 1;
  int tile_count = 0;
  int tile_x[MaxTiles];
  int tile_y[MaxTiles];
  bit tile_used[MaxTiles];
  bit tile_active[MaxTiles];
  int neighbour_of[MaxTiles][4];
  int port_mask[MaxTiles];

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

  // Fabric nets
  logic out_valid[MaxTiles][4];
  logic [1:0] out_vc[MaxTiles][4];
  logic [63:0] out_flit[MaxTiles][4];
  logic [2:0] out_credit[MaxTiles][4];
  logic out_bubble[MaxTiles][4];
  logic in_valid[MaxTiles][4];
  logic [1:0] in_vc[MaxTiles][4];
  logic [63:0] in_flit[MaxTiles][4];
  logic [2:0] in_credit[MaxTiles][4];
  logic in_bubble[MaxTiles][4];
  logic link_valid[MaxTiles][4];
  logic [1:0] link_vc[MaxTiles][4];
  logic [63:0] link_flit[MaxTiles][4];
  logic [2:0] return_credit[MaxTiles][4];
  logic return_bubble[MaxTiles][4];
  logic out_mark_req[MaxTiles][4];
  logic out_mark_ack[MaxTiles][4];
  logic in_mark_req[MaxTiles][4];
  logic in_mark_ack[MaxTiles][4];
  logic link_mark_ack[MaxTiles][4];
  logic return_mark_req[MaxTiles][4];

  // Tile agents and monitors
  int apb_sequence[MaxTiles];
  bit apb_write_cmd[MaxTiles];
  int apb_word_cmd[MaxTiles];
  logic [31:0] apb_wdata_cmd[MaxTiles];
  logic [3:0] apb_strobe_cmd[MaxTiles];
  int apb_acknowledge[MaxTiles];
  logic [31:0] apb_rdata_reply[MaxTiles];
  logic apb_error_reply[MaxTiles];
  bit apb_lock[MaxTiles];

  int core_sequence[MaxTiles];
  int core_kind_cmd[MaxTiles];
  int core_step_cmd[MaxTiles];
  int core_count_cmd[MaxTiles];
  logic [63:0] core_flit_cmd[MaxTiles];
  int core_acknowledge[MaxTiles];
  bit core_lock[MaxTiles];

  int knob_ready[MaxTiles];
  bit knob_stall[MaxTiles];
  int knob_gap[MaxTiles];

  logic tile_rst_n[MaxTiles];
  logic tile_release[MaxTiles];
  logic tile_release_parity[MaxTiles];

  int releases_seen[MaxTiles];
  int extra_errors[MaxTiles][NumErrClasses];
  int dest_load[MaxTiles];
  longint vc2_sent[MaxTiles];
  longint vc2_sent_port[MaxTiles][4];

  // Route tables of the torus run
  logic [4:0] table_mask[MaxTiles][MaxTrees];
  int tree_users[MaxTiles][$];
  int unsigned next_id = 1;

  // Core command kinds, numbered as in the tile
  localparam int CoreSpike = 0;
  localparam int CoreRun = 1;
  localparam int CoreRaw = 2;
  localparam int CoreRestart = 3;

  // Remote status bits
  localparam logic [31:0] StatusBusy = 32'h1;
  localparam logic [31:0] StatusDone = 32'h2;
  localparam logic [31:0] StatusError = 32'h4;
  localparam logic [31:0] StatusTimeout = 32'h8;

  //--------------------------------------------------------------------------
  // Torus tiles and die links
  //--------------------------------------------------------------------------

  for (genvar gt = 0; gt < MaxTiles; gt++) begin : tile
    fa_tb_mgmt_tile tile (
        .clk(clk),
        .rst_n(rst_n),
        .x(tile_x[gt]),
        .y(tile_y[gt]),
        .active(tile_active[gt]),
        .gate_clock(!tile_used[gt]),
        .ready_percent(knob_ready[gt]),
        .ready_stall(knob_stall[gt]),
        .max_gap(knob_gap[gt]),
        .apb_sequence(apb_sequence[gt]),
        .apb_write(apb_write_cmd[gt]),
        .apb_word(apb_word_cmd[gt]),
        .apb_wdata(apb_wdata_cmd[gt]),
        .apb_strobe(apb_strobe_cmd[gt]),
        .apb_acknowledge(apb_acknowledge[gt]),
        .apb_rdata(apb_rdata_reply[gt]),
        .apb_error(apb_error_reply[gt]),
        .core_sequence(core_sequence[gt]),
        .core_kind(core_kind_cmd[gt]),
        .core_step(core_step_cmd[gt]),
        .core_count(core_count_cmd[gt]),
        .core_flit(core_flit_cmd[gt]),
        .core_acknowledge(core_acknowledge[gt]),
        .tile_rst_n(tile_rst_n[gt]),
        .release_strobe(tile_release[gt]),
        .release_parity(tile_release_parity[gt]),
        .in_valid(in_valid[gt]),
        .in_vc(in_vc[gt]),
        .in_flit(in_flit[gt]),
        .in_credit(in_credit[gt]),
        .in_bubble(in_bubble[gt]),
        .in_mark_req(in_mark_req[gt]),
        .in_mark_ack(in_mark_ack[gt]),
        .out_valid(out_valid[gt]),
        .out_vc(out_vc[gt]),
        .out_flit(out_flit[gt]),
        .out_credit(out_credit[gt]),
        .out_bubble(out_bubble[gt]),
        .out_mark_req(out_mark_req[gt]),
        .out_mark_ack(out_mark_ack[gt])
    );

    always @(posedge clk) begin
      if (tile_rst_n[gt]) begin
        if (tile_release[gt]) releases_seen[gt]++;
        for (int p = 0; p < NumTorus; p++)
        if (out_valid[gt][p] && out_vc[gt][p] == 2) begin
          vc2_sent[gt]++;
          vc2_sent_port[gt][p]++;
        end
      end
    end

    for (genvar gp = 0; gp < NumTorus; gp++) begin : port
      fa_tb_mgmt_link link (
          .clk(clk),
          .rst_n(rst_n),
          .x(tile_x[gt]),
          .y(tile_y[gt]),
          .port(gp),
          .flit_delay(link_flit_delay[gt][gp]),
          .credit_delay(link_credit_delay[gt][gp]),
          .credits(link_credits[gt][gp]),
          .enabled(link_enabled[gt][gp]),
          .dateline(link_dateline[gt][gp]),
          .up_valid(out_valid[gt][gp]),
          .up_vc(out_vc[gt][gp]),
          .up_flit(out_flit[gt][gp]),
          .up_credit(out_credit[gt][gp]),
          .up_bubble(out_bubble[gt][gp]),
          .up_mark_ack(out_mark_ack[gt][gp]),
          .up_mark_req(out_mark_req[gt][gp]),
          .down_valid(link_valid[gt][gp]),
          .down_vc(link_vc[gt][gp]),
          .down_flit(link_flit[gt][gp]),
          .down_credit(return_credit[gt][gp]),
          .down_bubble(return_bubble[gt][gp]),
          .down_mark_ack(link_mark_ack[gt][gp]),
          .down_mark_req(return_mark_req[gt][gp]),
          .quiet(link_quiet[gt][gp]),
          .spike_count(link_spike_count[gt][gp]),
          .spike_first(link_spike_first[gt][gp]),
          .spike_last(link_spike_last[gt][gp])
      );

      // An input takes the link that its neighbour sends on toward it
      always_comb begin
        int neighbour;
        neighbour = neighbour_of[gt][gp];
        in_valid[gt][gp] = link_valid[neighbour][opposite(gp)];
        in_vc[gt][gp] = link_vc[neighbour][opposite(gp)];
        in_flit[gt][gp] = link_flit[neighbour][opposite(gp)];
        return_credit[gt][gp] = in_credit[neighbour][opposite(gp)];
        return_bubble[gt][gp] = in_bubble[neighbour][opposite(gp)];
        in_mark_ack[gt][gp] = link_mark_ack[neighbour][opposite(gp)];
        return_mark_req[gt][gp] = in_mark_req[neighbour][opposite(gp)];
      end
    end
  end

  //--------------------------------------------------------------------------
  // Single router between four link peers, for port-level error tests
  //--------------------------------------------------------------------------

  logic solo_in_valid[4];
  logic [1:0] solo_in_vc[4];
  logic [63:0] solo_in_flit[4];
  logic [2:0] solo_in_credit[4];
  logic solo_in_bubble[4];
  logic solo_out_valid[4];
  logic [1:0] solo_out_vc[4];
  logic [63:0] solo_out_flit[4];
  logic [2:0] solo_out_credit[4];
  logic solo_out_bubble[4];
  logic solo_in_mark_req[4];
  logic solo_in_mark_ack[4];
  logic solo_out_mark_req[4];
  logic solo_out_mark_ack[4];

  logic peer_tx_valid[4];
  logic [1:0] peer_tx_vc[4];
  logic [63:0] peer_tx_flit[4];

  // Direct drive of a router input, for cycle-exact stimulus
  bit drive_on[4] = '{0, 0, 0, 0};
  logic drive_valid[4] = '{0, 0, 0, 0};
  logic [1:0] drive_vc[4] = '{0, 0, 0, 0};
  logic [63:0] drive_flit[4] = '{0, 0, 0, 0};

  always_comb
    for (int p = 0; p < 4; p++) begin
      solo_in_valid[p] = drive_on[p] ? drive_valid[p] : peer_tx_valid[p];
      solo_in_vc[p] = drive_on[p] ? drive_vc[p] : peer_tx_vc[p];
      solo_in_flit[p] = drive_on[p] ? drive_flit[p] : peer_tx_flit[p];
    end

  logic solo_inj_tvalid = 0;
  logic solo_inj_tready;
  logic [63:0] solo_inj_tdata = '0;
  logic solo_ej_tvalid;
  logic solo_ej_tready = 1;
  logic [63:0] solo_ej_tdata;
  logic solo_release;
  logic solo_release_parity;
  logic solo_psel;
  logic solo_penable;
  logic solo_pwrite;
  logic [13:0] solo_paddr;
  logic [31:0] solo_pwdata;
  logic [3:0] solo_pstrb;
  logic [2:0] solo_pprot;
  logic [31:0] solo_prdata;
  logic solo_pready;
  logic solo_pslverr;

  fa_tb_router_block solo (
      .clk(clk),
      .rst_n(solo_rst_n),
      .in_valid(solo_in_valid),
      .in_vc(solo_in_vc),
      .in_flit(solo_in_flit),
      .in_credit(solo_in_credit),
      .in_bubble(solo_in_bubble),
      .in_mark_req(solo_in_mark_req),
      .in_mark_ack(solo_in_mark_ack),
      .out_valid(solo_out_valid),
      .out_vc(solo_out_vc),
      .out_flit(solo_out_flit),
      .out_credit(solo_out_credit),
      .out_bubble(solo_out_bubble),
      .out_mark_req(solo_out_mark_req),
      .out_mark_ack(solo_out_mark_ack),
      .inj_tvalid(solo_inj_tvalid),
      .inj_tready(solo_inj_tready),
      .inj_tdata(solo_inj_tdata),
      .ej_tvalid(solo_ej_tvalid),
      .ej_tready(solo_ej_tready),
      .ej_tdata(solo_ej_tdata),
      .release_strobe(solo_release),
      .release_parity(solo_release_parity),
      .psel(solo_psel),
      .penable(solo_penable),
      .pwrite(solo_pwrite),
      .paddr(solo_paddr),
      .pwdata(solo_pwdata),
      .pstrb(solo_pstrb),
      .pprot(solo_pprot),
      .prdata(solo_prdata),
      .pready(solo_pready),
      .pslverr(solo_pslverr),
      .credit_count()
  );

  fa_tb_apb #(
      .Name("solo apb")
  ) solo_apb (
      .clk(clk),
      .rst_n(solo_rst_n),
      .psel(solo_psel),
      .penable(solo_penable),
      .pwrite(solo_pwrite),
      .paddr(solo_paddr),
      .pwdata(solo_pwdata),
      .pstrb(solo_pstrb),
      .pprot(solo_pprot),
      .prdata(solo_prdata),
      .pready(solo_pready),
      .pslverr(solo_pslverr)
  );

  fa_tb_link_peer #(
      .Name("peer east"),
      .Seed(11)
  ) peer_east (
      .clk(clk),
      .rst_n(solo_rst_n),
      .tx_valid(peer_tx_valid[East]),
      .tx_vc(peer_tx_vc[East]),
      .tx_flit(peer_tx_flit[East]),
      .tx_credit(solo_in_credit[East]),
      .tx_bubble(solo_in_bubble[East]),
      .tx_mark_req(solo_in_mark_req[East]),
      .tx_mark_ack(solo_in_mark_ack[East]),
      .rx_valid(solo_out_valid[East]),
      .rx_vc(solo_out_vc[East]),
      .rx_flit(solo_out_flit[East]),
      .rx_credit(solo_out_credit[East]),
      .rx_bubble(solo_out_bubble[East]),
      .rx_mark_req(solo_out_mark_req[East]),
      .rx_mark_ack(solo_out_mark_ack[East])
  );

  fa_tb_link_peer #(
      .Name("peer west"),
      .Seed(12)
  ) peer_west (
      .clk(clk),
      .rst_n(solo_rst_n),
      .tx_valid(peer_tx_valid[West]),
      .tx_vc(peer_tx_vc[West]),
      .tx_flit(peer_tx_flit[West]),
      .tx_credit(solo_in_credit[West]),
      .tx_bubble(solo_in_bubble[West]),
      .tx_mark_req(solo_in_mark_req[West]),
      .tx_mark_ack(solo_in_mark_ack[West]),
      .rx_valid(solo_out_valid[West]),
      .rx_vc(solo_out_vc[West]),
      .rx_flit(solo_out_flit[West]),
      .rx_credit(solo_out_credit[West]),
      .rx_bubble(solo_out_bubble[West]),
      .rx_mark_req(solo_out_mark_req[West]),
      .rx_mark_ack(solo_out_mark_ack[West])
  );

  fa_tb_link_peer #(
      .Name("peer north"),
      .Seed(13)
  ) peer_north (
      .clk(clk),
      .rst_n(solo_rst_n),
      .tx_valid(peer_tx_valid[North]),
      .tx_vc(peer_tx_vc[North]),
      .tx_flit(peer_tx_flit[North]),
      .tx_credit(solo_in_credit[North]),
      .tx_bubble(solo_in_bubble[North]),
      .tx_mark_req(solo_in_mark_req[North]),
      .tx_mark_ack(solo_in_mark_ack[North]),
      .rx_valid(solo_out_valid[North]),
      .rx_vc(solo_out_vc[North]),
      .rx_flit(solo_out_flit[North]),
      .rx_credit(solo_out_credit[North]),
      .rx_bubble(solo_out_bubble[North]),
      .rx_mark_req(solo_out_mark_req[North]),
      .rx_mark_ack(solo_out_mark_ack[North])
  );

  fa_tb_link_peer #(
      .Name("peer south"),
      .Seed(14)
  ) peer_south (
      .clk(clk),
      .rst_n(solo_rst_n),
      .tx_valid(peer_tx_valid[South]),
      .tx_vc(peer_tx_vc[South]),
      .tx_flit(peer_tx_flit[South]),
      .tx_credit(solo_in_credit[South]),
      .tx_bubble(solo_in_bubble[South]),
      .tx_mark_req(solo_in_mark_req[South]),
      .tx_mark_ack(solo_in_mark_ack[South]),
      .rx_valid(solo_out_valid[South]),
      .rx_vc(solo_out_vc[South]),
      .rx_flit(solo_out_flit[South]),
      .rx_credit(solo_out_credit[South]),
      .rx_bubble(solo_out_bubble[South]),
      .rx_mark_req(solo_out_mark_req[South]),
      .rx_mark_ack(solo_out_mark_ack[South])
  );

  // Solo local port and credit monitors
  flit_t solo_ejected[$];
  longint solo_credit_pulses[4][3];
  longint solo_out_flits[4];

  always @(posedge clk) begin
    if (solo_rst_n) begin
      if (solo_ej_tvalid && solo_ej_tready) solo_ejected.push_back(solo_ej_tdata);
      for (int p = 0; p < 4; p++) begin
        for (int v = 0; v < 3; v++) if (solo_in_credit[p][v]) solo_credit_pulses[p][v]++;
        if (solo_out_valid[p]) solo_out_flits[p]++;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Verdict
  //--------------------------------------------------------------------------

  task automatic end_test(bit passed, string reason);
    if (finished) return;
    finished = 1;
    if (passed) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %s", test_name, reason);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  always @(posedge clk)
    if (cycle == watchdog_cycles && !finished)
      end_test(0, $sformatf("watchdog after %0d cycles", cycle));

  // End soon after the first failure, so the log stays readable
  initial begin
    wait (fail_count != 0);
    repeat (20) @(posedge clk);
    end_test(0, first_failure);
  end

  class mgmt_env;
    `include "tb_mgmt_helpers.svh"
    `include "tb_mgmt_tests.svh"
  endclass

  mgmt_env env = new;

  // Main
  initial begin
    longint limit;
    if (!$value$plusargs("test=%s", test_name)) test_name = "apb_registers";
    void'($value$plusargs("seed=%d", seed));
    if ($value$plusargs("watchdog=%d", limit)) watchdog_cycles = limit;
    for (int t = 0; t < MaxTiles; t++) begin
      tile_x[t] = 0;
      tile_y[t] = 0;
      tile_used[t] = 0;
      tile_active[t] = 0;
      neighbour_of[t] = '{t, t, t, t};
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
      apb_sequence[t] = 0;
      core_sequence[t] = 0;
    end

    // The core models seed the shared generator at time 0, so seed it again here
    @(posedge clk);
    void'($urandom(seed));
    $display("test %s, seed %0d", test_name, seed);

    case (test_name)
      "apb_registers": env.test_apb_registers();
      "remote_rw": env.test_remote_rw();
      "remote_table_dateline": env.test_remote_table_dateline();
      "vc2_one_credit": env.test_vc2_one_credit();
      "late_response": env.test_late_response();
      "late_response_reuse": env.test_late_response_reuse();
      "refused_destination": env.test_refused_destination();
      "errors": env.test_errors();
      "reset_mid_traffic": env.test_reset_mid_traffic();
      "rejoin": env.test_rejoin();
      "first_cycle_access": env.test_first_cycle_access();
      "bubble_idle_ring": env.test_bubble_idle_ring();
      "long_credit_loop": env.test_long_credit_loop();
      "multi_master_1credit": env.test_multi_master_1credit();
      "multi_master_8credit": env.test_multi_master_8credit();
      "write_read_order": env.test_write_read_order();
      "mark_stale_ack": env.test_mark_stale_ack();
      "mark_crossing_requests": env.test_mark_crossing_requests();
      "vc2_long_links": env.test_vc2_long_links();
      default: fail("tb_mgmt", $sformatf("unknown test %s", test_name));
    endcase

    repeat (5) @(posedge clk);
    if (fail_count == 0) end_test(1, "");
    else end_test(0, first_failure);
  end

endmodule
