// Die-to-die link leaving one router port, with flit and credit delays

module fa_tb_die_link (
    input logic clk
);
  // Like the tile, the link has no ports but the clock and calls no inlined
  // function, so that its code is shared between all 256 links. It finds its
  // tile and port from its instance name, and the link checks run in the test
  // class of tb_torus.
  /* verilator no_inline_module */

  localparam int Depth = 64;

  int tile = 0;
  int port = 0;
  int neighbour = 0;
  int input_port = 0;

  // Delay lines, written every cycle and read behind the write pointer. The
  // mark acknowledgement travels with the flits and the mark request with the
  // credits, so both see the delays of their direction.
  logic [67:0] flit_line[Depth];
  logic [4:0] credit_line[Depth];
  logic [5:0] write_pointer;
  logic [67:0] flit_word;
  logic [4:0] credit_word;

  initial tb_torus.env.place_link($sformatf("%m"), tile, port);

  always @(negedge clk) begin
    neighbour = tb_torus.neighbour_of[tile][port];
    input_port = port ^ 1;
  end

  always_ff @(posedge clk) begin
    if (!tb_torus.rst_n) begin
      write_pointer <= '0;
      for (int i = 0; i < Depth; i++) begin
        flit_line[i] <= '0;
        credit_line[i] <= '0;
      end
    end else begin
      flit_line[write_pointer] <= {
        tb_torus.out_mark_ack[tile][port],
        tb_torus.out_valid[tile][port],
        tb_torus.out_vc[tile][port],
        tb_torus.out_flit[tile][port]
      };
      credit_line[write_pointer] <= {
        tb_torus.in_mark_req[neighbour][input_port],
        tb_torus.in_bubble[neighbour][input_port],
        tb_torus.in_credit[neighbour][input_port]
      };
      write_pointer <= write_pointer + 1;
    end
  end

  // A delay of 0 is a plain wire
  always_comb begin
    if (tb_torus.link_flit_delay[tile][port] == 0)
      flit_word = {
        tb_torus.out_mark_ack[tile][port],
        tb_torus.out_valid[tile][port],
        tb_torus.out_vc[tile][port],
        tb_torus.out_flit[tile][port]
      };
    else flit_word = flit_line[write_pointer-6'(tb_torus.link_flit_delay[tile][port])];
    if (tb_torus.link_credit_delay[tile][port] == 0)
      credit_word = {
        tb_torus.in_mark_req[neighbour][input_port],
        tb_torus.in_bubble[neighbour][input_port],
        tb_torus.in_credit[neighbour][input_port]
      };
    else credit_word = credit_line[write_pointer-6'(tb_torus.link_credit_delay[tile][port])];
    if (!tb_torus.link_enabled[tile][port] || !tb_torus.rst_n) begin
      flit_word = '0;
      credit_word = '0;
    end
    tb_torus.link_mark_ack[tile][port] = flit_word[67];
    tb_torus.link_valid[tile][port] = flit_word[66];
    tb_torus.link_vc[tile][port] = flit_word[65:64];
    tb_torus.link_flit[tile][port] = flit_word[63:0];
    tb_torus.out_credit[tile][port] = credit_word[2:0];
    tb_torus.out_bubble[tile][port] = credit_word[3];
    tb_torus.out_mark_req[tile][port] = credit_word[4];
  end

  always @(posedge clk) tb_torus.env.link_cycle(tile, port, credit_word[2:0]);

endmodule
