// Black box of the route table macro for lint, elaboration and synthesis

// The macro's contents come from the PDK, so nothing drives its outputs here.
/* verilator lint_off UNDRIVEN */
/* verilator lint_off UNUSEDSIGNAL */
(* blackbox *)
module fakeram7_2048x39 (
    output [38:0] rd_out,
    input  [10:0] addr_in,
    input         we_in,
    input  [38:0] wd_in,
    input         clk,
    input         ce_in
);
endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on UNDRIVEN */
