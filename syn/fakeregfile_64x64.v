// Black box of the slot memory macro for lint, elaboration and synthesis

// The macro's contents come from the PDK, so nothing drives its outputs here.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module fakeregfile_64x64 (
    output [63:0] rdata_out,
    input  [ 5:0] raddr_in,
    input         ren_in,
    input         rclk,
    input  [ 5:0] waddr_in,
    input         wen_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in,
    input         wclk
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
