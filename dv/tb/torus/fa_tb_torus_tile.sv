// One torus tile: router, APB requester, core model, their agents and the local port monitor

module fa_tb_torus_tile (
    input logic clk
);
  // The code of this module is shared between all 64 tiles only while every
  // instance looks the same to the compiler. The tile therefore has no ports
  // but the clock, finds its place from its instance name, reaches the arrays
  // of tb_torus by name with that index and calls no inlined function. The
  // core model does, so its part is still built once per tile.
  /* verilator no_inline_module */

  // Command kinds, numbered as in tb_torus
  localparam int CoreSpike = 0;
  localparam int CoreRun = 1;
  localparam int CoreRaw = 2;
  localparam int ApbWrite = 4;

  int index = 0;
  int x = 0;
  int y = 0;

  logic tile_clk;
  logic tile_rst_n;
  logic in_valid[4];
  logic [1:0] in_vc[4];
  logic [63:0] in_flit[4];
  logic [2:0] in_credit[4];
  logic in_bubble[4];
  logic out_valid[4];
  logic [1:0] out_vc[4];
  logic [63:0] out_flit[4];
  logic [2:0] out_credit[4];
  logic out_bubble[4];
  logic in_mark_req[4];
  logic in_mark_ack[4];
  logic out_mark_req[4];
  logic out_mark_ack[4];
  logic inj_tvalid;
  logic inj_tready;
  logic [63:0] inj_tdata;
  logic ej_tvalid;
  logic ej_tready;
  logic [63:0] ej_tdata;
  logic release_strobe;
  logic release_parity;
  logic psel;
  logic penable;
  logic pwrite;
  logic [13:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [fa_pkg::NumVcs-1:0][fa_pkg::CreditWidth-1:0] credit_count[4];

  initial tb_torus.env.place_tile($sformatf("%m"), index, x, y);

  // Idle tiles get no clock edges, which keeps small tori fast in the 8x8 build.
  // Every tile is clocked while reset is asserted, because the router's reset is
  // synchronous and an idle tile would otherwise keep its power-up state.
  assign tile_clk = (tb_torus.gate_clocks && tb_torus.rst_n) ? clk & tb_torus.tile_active[index]
                                                              : clk;
  assign tile_rst_n = tb_torus.rst_n & tb_torus.tile_active[index];

  // Each input takes the link that the neighbour on that side sends on
  always_comb begin
    for (int p = 0; p < 4; p++) begin
      in_valid[p] = tb_torus.link_valid[tb_torus.neighbour_of[index][p]][p^1];
      in_vc[p] = tb_torus.link_vc[tb_torus.neighbour_of[index][p]][p^1];
      in_flit[p] = tb_torus.link_flit[tb_torus.neighbour_of[index][p]][p^1];
      out_credit[p] = tb_torus.out_credit[index][p];
      out_bubble[p] = tb_torus.out_bubble[index][p];
      in_mark_ack[p] = tb_torus.link_mark_ack[tb_torus.neighbour_of[index][p]][p^1];
      out_mark_req[p] = tb_torus.out_mark_req[index][p];
    end
  end

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      tb_torus.out_valid[index][p] = out_valid[p];
      tb_torus.out_vc[index][p] = out_vc[p];
      tb_torus.out_flit[index][p] = out_flit[p];
      tb_torus.in_credit[index][p] = in_credit[p];
      tb_torus.in_bubble[index][p] = in_bubble[p];
      tb_torus.in_mark_req[index][p] = in_mark_req[p];
      tb_torus.out_mark_ack[index][p] = out_mark_ack[p];
      tb_torus.credit_count[index][p] = credit_count[p];
    end
  end

  fa_tb_router_block router (
      .clk(tile_clk),
      .rst_n(tile_rst_n),
      .*
  );

  fa_tb_apb apb (
      .rst_n(tile_rst_n),
      .*
  );

  fa_tb_core core (
      .rst_n(tile_rst_n),
      .*
  );

  // Knobs
  always @(negedge clk) begin
    core.x = x;
    core.y = y;
    core.name = tb_torus.env.tile_name(index);
    core.ready_percent = tb_torus.knob_ready[index];
    core.ready_stall = tb_torus.knob_stall[index];
    core.max_gap = tb_torus.knob_gap[index];
  end

  // Local port monitor
  always @(posedge clk) begin
    if (tile_rst_n)
      tb_torus.env.monitor_local(index, inj_tvalid && inj_tready, inj_tready, inj_tdata,
                                 ej_tvalid && ej_tready, ej_tdata, release_strobe, release_parity);
  end

  // APB agent. A command leaves its queue only when it is done.
  initial begin
    logic [31:0] data;
    logic err;
    forever begin
      @(posedge clk);
      while (tb_torus.apb_commands[index].size() != 0) begin
        if (int'(tb_torus.apb_commands[index][0].kind) == ApbWrite) begin
          apb.write(14'(tb_torus.apb_commands[index][0].word << 2),
                    tb_torus.apb_commands[index][0].data, tb_torus.apb_commands[index][0].strb,
                    err);
          tb_torus.env.apb_done(index, err, 0);
        end else begin
          apb.read(14'(tb_torus.apb_commands[index][0].word << 2), data, err);
          tb_torus.env.apb_done(index, err, data);
        end
        void'(tb_torus.apb_commands[index].pop_front());
      end
    end
  end

  // Core agent
  initial begin
    int kind;
    int step;
    int count;
    logic [63:0] flit;
    forever begin
      @(posedge clk);
      while (tb_torus.core_commands[index].size() != 0) begin
        kind  = int'(tb_torus.core_commands[index][0].kind);
        step  = tb_torus.core_commands[index][0].step;
        count = tb_torus.core_commands[index][0].count;
        flit  = tb_torus.core_commands[index][0].flit;
        case (kind)
          CoreSpike: core.add_spike(step, flit);
          CoreRun:   core.run_steps(step, count);
          CoreRaw:   core.inject_raw(flit, step);
          default: begin
            core.plan.delete();
            core.restart(step);
          end
        endcase
        void'(tb_torus.core_commands[index].pop_front());
      end
    end
  end

endmodule
