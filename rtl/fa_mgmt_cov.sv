// Cover points of the management unit: every error class, APB against a remote
// request, and reset with management flits held

module fa_mgmt_cov
  import fa_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input err_inc_t err_in        [NumErrSrc],
    input logic     stray,
    input logic     reject,
    input logic     apb_request,
    input logic     remote_request,
    input logic     holds_flit
);

  default clocking cb @(posedge clk);
  endclocking

  // Error events per class
  logic [NumErr-1:0] err_event;

  always_comb begin
    err_event = '0;
    for (int s = 0; s < NumErrSrc; s++) begin
      for (int n = 0; n < NumErr; n++) begin
        err_event[n] |= (err_in[s][n] != '0);
      end
    end
    err_event[ErrStrayResponse] |= stray;
    err_event[ErrRemoteReject] |= reject;
  end

  // Every point has its own label, because Verilator merges the points of
  // generate loops in the coverage data.
  `define FA_COVER(label, expr) label : cover property (disable iff (!rst_n) (expr));
  `define FA_COVER_RESET(label, expr) label : cover property (rst_n ##1 (!rst_n && (expr)));

  `FA_COVER(c_err_turn, err_event[ErrTurn])
  `FA_COVER(c_err_disabled_branch, err_event[ErrDisabledBranch])
  `FA_COVER(c_err_no_branch, err_event[ErrNoBranch])
  `FA_COVER(c_err_bad_vc, err_event[ErrBadVc])
  `FA_COVER(c_err_bad_type, err_event[ErrBadType])
  `FA_COVER(c_err_dead_channel, err_event[ErrDeadChannel])
  `FA_COVER(c_err_undeliverable, err_event[ErrUndeliverable])
  `FA_COVER(c_err_credit_overflow, err_event[ErrCreditOverflow])
  `FA_COVER(c_err_token_repeat, err_event[ErrTokenRepeat])
  `FA_COVER(c_err_slot_overflow, err_event[ErrSlotOverflow])
  `FA_COVER(c_err_stray_response, err_event[ErrStrayResponse])
  `FA_COVER(c_err_inj_parity, err_event[ErrInjParity])
  `FA_COVER(c_err_remote_reject, err_event[ErrRemoteReject])

  `FA_COVER(c_apb_meets_remote, apb_request && remote_request)
  `FA_COVER_RESET(c_reset_mgmt, holds_flit)

  `undef FA_COVER
  `undef FA_COVER_RESET

endmodule

bind fa_mgmt fa_mgmt_cov u_mgmt_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .err_in        (err_in),
    .stray         (stray),
    .reject        (reject),
    .apb_request   (u_regs.apb_new),
    .remote_request(u_regs.resp_new),
    .holds_flit    (inj_valid || answer_valid || (queue_count != '0))
);
