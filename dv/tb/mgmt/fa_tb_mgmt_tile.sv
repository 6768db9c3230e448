// One tile of the management bench: router, APB requester and core model behind command ports

module fa_tb_mgmt_tile (
    input logic clk,
    input logic rst_n,
    input int   x,
    input int   y,
    input bit   active,
    input bit   gate_clock,

    // Core knobs
    input int ready_percent,
    input bit ready_stall,
    input int max_gap,

    // APB command: a new sequence number starts it, the acknowledge takes
    // the same number when it is done
    input  int          apb_sequence,
    input  bit          apb_write,
    input  int          apb_word,
    input  logic [31:0] apb_wdata,
    input  logic [ 3:0] apb_strobe,
    output int          apb_acknowledge,
    output logic [31:0] apb_rdata,
    output logic        apb_error,

    // Core command, with the same handshake
    input  int          core_sequence,
    input  int          core_kind,
    input  int          core_step,
    input  int          core_count,
    input  logic [63:0] core_flit,
    output int          core_acknowledge,

    // Local port, for monitors
    output logic tile_rst_n,
    output logic release_strobe,
    output logic release_parity,

    // Torus ports
    input  logic        in_valid    [4],
    input  logic [ 1:0] in_vc       [4],
    input  logic [63:0] in_flit     [4],
    output logic [ 2:0] in_credit   [4],
    output logic        in_bubble   [4],
    output logic        in_mark_req [4],
    input  logic        in_mark_ack [4],
    output logic        out_valid   [4],
    output logic [ 1:0] out_vc      [4],
    output logic [63:0] out_flit    [4],
    input  logic [ 2:0] out_credit  [4],
    input  logic        out_bubble  [4],
    input  logic        out_mark_req[4],
    output logic        out_mark_ack[4]
);
  /* verilator no_inline_module */

  import fa_tb_pkg::*;

  localparam int CoreSpike = 0;
  localparam int CoreRun = 1;
  localparam int CoreRaw = 2;

  logic tile_clk;
  logic inj_tvalid;
  logic inj_tready;
  logic [63:0] inj_tdata;
  logic ej_tvalid;
  logic ej_tready;
  logic [63:0] ej_tdata;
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

  // Unused tiles get no clock edges
  assign tile_clk   = gate_clock ? clk & active : clk;
  assign tile_rst_n = rst_n & active;

  fa_tb_router_block router (
      .clk(tile_clk),
      .rst_n(tile_rst_n),
      .credit_count(),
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

  always @(negedge clk) begin
    core.x = x;
    core.y = y;
    core.name = $sformatf("core(%0d,%0d)", x, y);
    core.ready_percent = ready_percent;
    core.ready_stall = ready_stall;
    core.max_gap = max_gap;
  end

  // APB agent
  initial begin
    int number;
    logic [31:0] data;
    logic err;
    apb_acknowledge = 0;
    forever begin
      @(posedge clk);
      if (apb_sequence != apb_acknowledge) begin
        number = apb_sequence;
        if (apb_write) apb.write(14'(apb_word << 2), apb_wdata, apb_strobe, err);
        else apb.read(14'(apb_word << 2), data, err);
        apb_rdata = data;
        apb_error = err;
        apb_acknowledge = number;
      end
    end
  end

  // Core agent
  initial begin
    int number;
    core_acknowledge = 0;
    forever begin
      @(posedge clk);
      while (core_sequence != core_acknowledge) begin
        number = core_sequence;
        case (core_kind)
          CoreSpike: core.add_spike(core_step, core_flit);
          CoreRun:   core.run_steps(core_step, core_count);
          CoreRaw:   core.inject_raw(core_flit, core_step);
          default: begin
            core.plan.delete();
            core.restart(core_step);
          end
        endcase
        core_acknowledge = number;
      end
    end
  end

endmodule
