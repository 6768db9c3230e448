// Error counters with their source array as one packed port, for equivalence runs

module fa_mgmt_errors_wrap
  import fa_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic     [NumErrSrc-1:0][NumErr*ErrIncWidth-1:0] err_flat,
    input  logic                                  stray,
    input  logic                                  reject,
    input  logic     [   NumErr-1:0]              status_clear,
    input  logic     [   NumErr-1:0]              count_clear,
    output logic     [   NumErr-1:0]              status,
    output logic     [   NumErr-1:0][       15:0] count
);

  err_inc_t err_in[NumErrSrc];

  for (genvar source = 0; source < NumErrSrc; source++) begin : g_source
    assign err_in[source] = err_inc_t'(err_flat[source]);
  end

  fa_mgmt_errors u_mgmt_errors (
      .clk         (clk),
      .rst_n       (rst_n),
      .err_in      (err_in),
      .stray       (stray),
      .reject      (reject),
      .status_clear(status_clear),
      .count_clear (count_clear),
      .status      (status),
      .count       (count)
  );

endmodule
