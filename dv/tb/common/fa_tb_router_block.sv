// Router with its torus ports as arrays indexed by port, for the testbenches

module fa_tb_router_block
  import fa_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Torus ports, east, west, north and south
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
    output logic        out_mark_ack[4],

    // Local port
    input  logic        inj_tvalid,
    output logic        inj_tready,
    input  logic [63:0] inj_tdata,
    output logic        ej_tvalid,
    input  logic        ej_tready,
    output logic [63:0] ej_tdata,
    output logic        release_strobe,
    output logic        release_parity,

    // APB
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [13:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Credit counters of the torus outputs
    output logic [fa_pkg::NumVcs-1:0][fa_pkg::CreditWidth-1:0] credit_count[4]
);
  // The multi-router benches verilate this block once and share it between
  // their tiles. Verilator 5.052 does not substitute a hierarchical block for a
  // module with parameters, so the block is this wrapper and not fa_router.

  fa_router router (
      .clk(clk),
      .rst_n(rst_n),
      .east_in_valid(in_valid[East]),
      .east_in_vc(in_vc[East]),
      .east_in_flit(in_flit[East]),
      .east_in_credit(in_credit[East]),
      .east_in_bubble(in_bubble[East]),
      .east_in_mark_req(in_mark_req[East]),
      .east_in_mark_ack(in_mark_ack[East]),
      .east_out_valid(out_valid[East]),
      .east_out_vc(out_vc[East]),
      .east_out_flit(out_flit[East]),
      .east_out_credit(out_credit[East]),
      .east_out_bubble(out_bubble[East]),
      .east_out_mark_req(out_mark_req[East]),
      .east_out_mark_ack(out_mark_ack[East]),
      .west_in_valid(in_valid[West]),
      .west_in_vc(in_vc[West]),
      .west_in_flit(in_flit[West]),
      .west_in_credit(in_credit[West]),
      .west_in_bubble(in_bubble[West]),
      .west_in_mark_req(in_mark_req[West]),
      .west_in_mark_ack(in_mark_ack[West]),
      .west_out_valid(out_valid[West]),
      .west_out_vc(out_vc[West]),
      .west_out_flit(out_flit[West]),
      .west_out_credit(out_credit[West]),
      .west_out_bubble(out_bubble[West]),
      .west_out_mark_req(out_mark_req[West]),
      .west_out_mark_ack(out_mark_ack[West]),
      .north_in_valid(in_valid[North]),
      .north_in_vc(in_vc[North]),
      .north_in_flit(in_flit[North]),
      .north_in_credit(in_credit[North]),
      .north_in_bubble(in_bubble[North]),
      .north_in_mark_req(in_mark_req[North]),
      .north_in_mark_ack(in_mark_ack[North]),
      .north_out_valid(out_valid[North]),
      .north_out_vc(out_vc[North]),
      .north_out_flit(out_flit[North]),
      .north_out_credit(out_credit[North]),
      .north_out_bubble(out_bubble[North]),
      .north_out_mark_req(out_mark_req[North]),
      .north_out_mark_ack(out_mark_ack[North]),
      .south_in_valid(in_valid[South]),
      .south_in_vc(in_vc[South]),
      .south_in_flit(in_flit[South]),
      .south_in_credit(in_credit[South]),
      .south_in_bubble(in_bubble[South]),
      .south_in_mark_req(in_mark_req[South]),
      .south_in_mark_ack(in_mark_ack[South]),
      .south_out_valid(out_valid[South]),
      .south_out_vc(out_vc[South]),
      .south_out_flit(out_flit[South]),
      .south_out_credit(out_credit[South]),
      .south_out_bubble(out_bubble[South]),
      .south_out_mark_req(out_mark_req[South]),
      .south_out_mark_ack(out_mark_ack[South]),
      .inj_tvalid(inj_tvalid),
      .inj_tready(inj_tready),
      .inj_tdata(inj_tdata),
      .ej_tvalid(ej_tvalid),
      .ej_tready(ej_tready),
      .ej_tdata(ej_tdata),
      .release_strobe(release_strobe),
      .release_parity(release_parity),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // A hierarchical block of the torus build takes no reference from outside,
  // so the torus bench reads the counters through these ports
  for (genvar port = 0; port < 4; port++) begin : g_count
    assign credit_count[port] = router.g_output[port].u_output_slice.u_output_port.count;
  end

endmodule
