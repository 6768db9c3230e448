// Synthesized router from X: control outputs known from the end of reset on

`timescale 1ns / 1ps

module tb_gate_reset;

  localparam int ResetCycles = 16;
  localparam int CheckCycles = 64;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // Idle inputs
  logic [ 1:0] in_vc = '0;
  logic [63:0] in_flit = '0;
  logic [ 2:0] out_credit = '0;
  logic [13:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [63:0] inj_tdata = '0;

  // Control outputs
  logic [ 2:0] east_in_credit;
  logic [ 2:0] west_in_credit;
  logic [ 2:0] north_in_credit;
  logic [ 2:0] south_in_credit;
  logic        east_in_bubble;
  logic        west_in_bubble;
  logic        north_in_bubble;
  logic        south_in_bubble;
  logic        east_in_mark_req;
  logic        west_in_mark_req;
  logic        north_in_mark_req;
  logic        south_in_mark_req;
  logic        east_out_mark_ack;
  logic        west_out_mark_ack;
  logic        north_out_mark_ack;
  logic        south_out_mark_ack;
  logic        east_out_valid;
  logic        west_out_valid;
  logic        north_out_valid;
  logic        south_out_valid;
  logic        inj_tready;
  logic        ej_tvalid;
  logic        release_strobe;
  logic        pready;
  logic        pslverr;

  // Data outputs, not checked
  logic [ 1:0] east_out_vc;
  logic [ 1:0] west_out_vc;
  logic [ 1:0] north_out_vc;
  logic [ 1:0] south_out_vc;
  logic [63:0] east_out_flit;
  logic [63:0] west_out_flit;
  logic [63:0] north_out_flit;
  logic [63:0] south_out_flit;
  logic [63:0] ej_tdata;
  logic        release_parity;
  logic [31:0] prdata;

  fa_router dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .east_in_valid     (1'b0),
      .east_in_vc        (in_vc),
      .east_in_flit      (in_flit),
      .east_in_credit    (east_in_credit),
      .east_in_bubble    (east_in_bubble),
      .east_out_valid    (east_out_valid),
      .east_out_vc       (east_out_vc),
      .east_out_flit     (east_out_flit),
      .east_out_credit   (out_credit),
      .east_out_bubble   (1'b0),
      .east_in_mark_req  (east_in_mark_req),
      .east_in_mark_ack  (1'b0),
      .east_out_mark_req (1'b0),
      .east_out_mark_ack (east_out_mark_ack),
      .west_in_valid     (1'b0),
      .west_in_vc        (in_vc),
      .west_in_flit      (in_flit),
      .west_in_credit    (west_in_credit),
      .west_in_bubble    (west_in_bubble),
      .west_out_valid    (west_out_valid),
      .west_out_vc       (west_out_vc),
      .west_out_flit     (west_out_flit),
      .west_out_credit   (out_credit),
      .west_out_bubble   (1'b0),
      .west_in_mark_req  (west_in_mark_req),
      .west_in_mark_ack  (1'b0),
      .west_out_mark_req (1'b0),
      .west_out_mark_ack (west_out_mark_ack),
      .north_in_valid    (1'b0),
      .north_in_vc       (in_vc),
      .north_in_flit     (in_flit),
      .north_in_credit   (north_in_credit),
      .north_in_bubble   (north_in_bubble),
      .north_out_valid   (north_out_valid),
      .north_out_vc      (north_out_vc),
      .north_out_flit    (north_out_flit),
      .north_out_credit  (out_credit),
      .north_out_bubble  (1'b0),
      .north_in_mark_req (north_in_mark_req),
      .north_in_mark_ack (1'b0),
      .north_out_mark_req(1'b0),
      .north_out_mark_ack(north_out_mark_ack),
      .south_in_valid    (1'b0),
      .south_in_vc       (in_vc),
      .south_in_flit     (in_flit),
      .south_in_credit   (south_in_credit),
      .south_in_bubble   (south_in_bubble),
      .south_out_valid   (south_out_valid),
      .south_out_vc      (south_out_vc),
      .south_out_flit    (south_out_flit),
      .south_out_credit  (out_credit),
      .south_out_bubble  (1'b0),
      .south_in_mark_req (south_in_mark_req),
      .south_in_mark_ack (1'b0),
      .south_out_mark_req(1'b0),
      .south_out_mark_ack(south_out_mark_ack),
      .inj_tvalid        (1'b0),
      .inj_tready        (inj_tready),
      .inj_tdata         (inj_tdata),
      .ej_tvalid         (ej_tvalid),
      .ej_tready         (1'b1),
      .ej_tdata          (ej_tdata),
      .release_strobe    (release_strobe),
      .release_parity    (release_parity),
      .psel              (1'b0),
      .penable           (1'b0),
      .pwrite            (1'b0),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr)
  );

  // Sampled away from the clock edge, so a value is the settled one
  task automatic check_outputs(input string when);
    if ($isunknown(east_in_credit)) report(when, "east_in_credit", 32'(east_in_credit));
    if ($isunknown(west_in_credit)) report(when, "west_in_credit", 32'(west_in_credit));
    if ($isunknown(north_in_credit)) report(when, "north_in_credit", 32'(north_in_credit));
    if ($isunknown(south_in_credit)) report(when, "south_in_credit", 32'(south_in_credit));
    if ($isunknown(east_in_bubble)) report(when, "east_in_bubble", 32'(east_in_bubble));
    if ($isunknown(west_in_bubble)) report(when, "west_in_bubble", 32'(west_in_bubble));
    if ($isunknown(north_in_bubble)) report(when, "north_in_bubble", 32'(north_in_bubble));
    if ($isunknown(south_in_bubble)) report(when, "south_in_bubble", 32'(south_in_bubble));
    if ($isunknown(east_in_mark_req)) report(when, "east_in_mark_req", 32'(east_in_mark_req));
    if ($isunknown(west_in_mark_req)) report(when, "west_in_mark_req", 32'(west_in_mark_req));
    if ($isunknown(north_in_mark_req)) report(when, "north_in_mark_req", 32'(north_in_mark_req));
    if ($isunknown(south_in_mark_req)) report(when, "south_in_mark_req", 32'(south_in_mark_req));
    if ($isunknown(east_out_mark_ack)) report(when, "east_out_mark_ack", 32'(east_out_mark_ack));
    if ($isunknown(west_out_mark_ack)) report(when, "west_out_mark_ack", 32'(west_out_mark_ack));
    if ($isunknown(north_out_mark_ack)) report(when, "north_out_mark_ack", 32'(north_out_mark_ack));
    if ($isunknown(south_out_mark_ack)) report(when, "south_out_mark_ack", 32'(south_out_mark_ack));
    if ($isunknown(east_out_valid)) report(when, "east_out_valid", 32'(east_out_valid));
    if ($isunknown(west_out_valid)) report(when, "west_out_valid", 32'(west_out_valid));
    if ($isunknown(north_out_valid)) report(when, "north_out_valid", 32'(north_out_valid));
    if ($isunknown(south_out_valid)) report(when, "south_out_valid", 32'(south_out_valid));
    if ($isunknown(inj_tready)) report(when, "inj_tready", 32'(inj_tready));
    if ($isunknown(ej_tvalid)) report(when, "ej_tvalid", 32'(ej_tvalid));
    if ($isunknown(release_strobe)) report(when, "release_strobe", 32'(release_strobe));
    if ($isunknown(pready)) report(when, "pready", 32'(pready));
    if ($isunknown(pslverr)) report(when, "pslverr", 32'(pslverr));
  endtask

  int errors = 0;
  int checks = 0;

  task automatic report(input string when, input string name, input logic [31:0] value);
    errors++;
    if (errors <= 20) $display("ERROR %s: %s is %b", when, name, value);
  endtask

  initial begin
    // Reset with every input idle, then the last reset cycle and the cycles after
    repeat (ResetCycles - 1) @(posedge clk);
    @(negedge clk);
    check_outputs("last reset cycle");
    checks++;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("cycle %0d after reset", cycle));
      checks++;
    end

    if (errors == 0) begin
      $display("TEST PASSED: gate_reset (control outputs known on %0d cycles)", checks);
    end else begin
      $display("TEST FAILED: gate_reset, %0d unknown output samples", errors);
    end
    $finish;
  end

endmodule
