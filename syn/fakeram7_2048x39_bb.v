// Black box of the route table macro for elaboration and synthesis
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
