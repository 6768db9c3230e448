// Die link of the management bench, with flit and credit delays and sender-side checks

module fa_tb_mgmt_link (
    input logic clk,
    input logic rst_n,

    // Sending tile and port, for messages
    input int x,
    input int y,
    input int port,

    // Set by the test
    input int flit_delay,
    input int credit_delay,
    input int credits,
    input bit enabled,
    input bit dateline,

    // Sending router output
    input  logic        up_valid,
    input  logic [ 1:0] up_vc,
    input  logic [63:0] up_flit,
    output logic [ 2:0] up_credit,
    output logic        up_bubble,
    input  logic        up_mark_ack,
    output logic        up_mark_req,

    // Receiving router input
    output logic        down_valid,
    output logic [ 1:0] down_vc,
    output logic [63:0] down_flit,
    input  logic [ 2:0] down_credit,
    input  logic        down_bubble,
    output logic        down_mark_ack,
    input  logic        down_mark_req,

    // Status for the test
    output bit     quiet,
    output longint spike_count,
    output longint spike_first,
    output longint spike_last
);
  /* verilator no_inline_module */

  import fa_tb_pkg::*;

  localparam int Depth = 64;

  logic [67:0] flit_line[Depth];
  logic [4:0] credit_line[Depth];
  logic [5:0] write_pointer;
  int outstanding[3];
  longint cycle;

  function automatic string name();
    return $sformatf("link(%0d,%0d).%s", x, y, port_name(port));
  endfunction

  always @(posedge clk)
    if (flit_delay >= Depth || credit_delay >= Depth)
      fail(name(), $sformatf("delays %0d and %0d exceed the delay line", flit_delay, credit_delay));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      for (int i = 0; i < Depth; i++) begin
        flit_line[i] <= '0;
        credit_line[i] <= '0;
      end
    end else begin
      flit_line[write_pointer] <= {up_mark_ack, up_valid, up_vc, up_flit};
      credit_line[write_pointer] <= {down_mark_req, down_bubble, down_credit};
      write_pointer <= write_pointer + 1;
    end
  end

  // A delay of 0 is a plain wire. The mark acknowledgement travels with the
  // flits and the mark request with the credits.
  always_comb begin
    logic [67:0] flit_word;
    logic [4:0] credit_word;
    flit_word = flit_delay == 0 ? {up_mark_ack, up_valid, up_vc, up_flit} :
        flit_line[6'(write_pointer - 6'(flit_delay))];
    credit_word = credit_delay == 0 ? {down_mark_req, down_bubble, down_credit} :
        credit_line[6'(write_pointer - 6'(credit_delay))];
    if (!enabled || !rst_n) begin
      flit_word = '0;
      credit_word = '0;
    end
    down_mark_ack = flit_word[67];
    down_valid = flit_word[66];
    down_vc = flit_word[65:64];
    down_flit = flit_word[63:0];
    up_credit = credit_word[2:0];
    up_bubble = credit_word[3];
    up_mark_req = credit_word[4];
  end

  // Credit loop and VC rules at the sending end
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      foreach (outstanding[v]) outstanding[v] = 0;
      spike_count <= 0;
      spike_first <= -1;
      spike_last <= -1;
    end else begin
      cycle <= cycle + 1;
      if (up_valid) begin
        int vc;
        int kind;
        vc = int'(up_vc);
        kind = ftype(up_flit);
        if (!enabled) fail(name(), "flit sent on a link whose ports stay disabled");
        if (vc == 3) begin
          fail(name(), "flit sent on VC3");
        end else begin
          if (vc == 0 && dateline) fail(name(), "flit sent on VC0 of a dateline link");
          if (vc < 2 && kind > TypeToken)
            fail(name(), $sformatf("management flit 0x%016h on VC%0d", up_flit, vc));
          if (vc == 2 && kind <= TypeToken)
            fail(name(), $sformatf("spike or token 0x%016h on VC2", up_flit));
          if (outstanding[vc] >= credits)
            fail(name(), $sformatf("VC%0d flit sent with %0d of %0d credits in the loop", vc,
                                   outstanding[vc], credits));
          outstanding[vc]++;
          if (vc < 2 && kind == TypeSpike) begin
            spike_count <= spike_count + 1;
            if (spike_first < 0) spike_first <= cycle;
            spike_last <= cycle;
          end
        end
      end
      for (int v = 0; v < 3; v++)
        if (up_credit[v]) begin
          if (outstanding[v] == 0) fail(name(), $sformatf("VC%0d credit with no flit in the loop", v));
          else outstanding[v]--;
        end
    end
  end

  assign quiet = outstanding[0] == 0 && outstanding[1] == 0 && outstanding[2] == 0;

endmodule
