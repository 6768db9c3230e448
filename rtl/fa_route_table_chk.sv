// Assertions for fa_route_table

// verilator coverage_off

module fa_route_table_chk
  import fa_pkg::*;
#(
    parameter int unsigned RamDepth = 2048
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      lookup_valid,
    input logic [     TreeWidth-1:0] lookup_tree,
    input logic                      lookup_ready,
    input logic [     MaskWidth-1:0] lookup_entry,
    input logic                      req_valid,
    input logic                      req_write,
    input logic [TableWordWidth-1:0] req_word,
    input logic [     DataWidth-1:0] req_data,
    input logic [EntriesPerWord-1:0] req_be,
    input logic                      req_ready,
    input logic                      rsp_valid,
    input logic [     DataWidth-1:0] rsp_data,
    input logic                      ram_ce,
    input logic                      ram_we
);

  logic accept;
  logic read_accept;
  logic write_accept;
  logic write_second;

  assign accept = req_valid && req_ready;
  assign read_accept = accept && !req_write;
  assign write_accept = accept && req_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_second <= 1'b0;
    end else begin
      write_second <= write_accept;
    end
  end

  // Command handshake
  a_ready_low_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) write_accept |=> !req_ready);
  a_ready_high_otherwise :
  assert property (@(posedge clk) disable iff (!rst_n) !write_accept |=> req_ready);
  a_no_accept_in_progress :
  assert property (@(posedge clk) disable iff (!rst_n) write_second |-> !accept);
  a_rsp_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_accept |=> rsp_valid);
  a_rsp_only_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) !read_accept |=> !rsp_valid);
  a_rsp_spare_bits_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> (rsp_data & 32'he0e0_e0e0) == '0);

  // Macro sharing
  a_no_lookup_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid |-> !accept && !write_second && lookup_ready);
  a_ready_means_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_ready |-> !req_valid && !write_second);
  a_write_only_in_second :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> ram_ce && write_second);
  a_second_writes :
  assert property (@(posedge clk) disable iff (!rst_n) write_second |-> ram_ce && ram_we);
  a_macro_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (accept || lookup_valid) |-> ram_ce);

  // Contents against a shadow copy of every entry written since reset. The
  // shadow is updated when a write is taken, which is exact because no lookup
  // or read can reach the macro before its merge cycle has stored the word.
  if (RamDepth >= TableWords) begin : g_shadow
    logic [     MaskWidth-1:0] shadow      [NumTrees];
    logic [      NumTrees-1:0] known;
    logic                      lookup_q;
    logic [     TreeWidth-1:0] tree_q;
    logic [TableWordWidth-1:0] read_word_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        known <= '0;
      end else if (write_accept) begin
        for (int k = 0; k < EntriesPerWord; k++) begin
          if (req_be[k]) begin
            shadow[{req_word, 2'(k)}] <= req_data[k*EntryBits+:MaskWidth];
            known[{req_word, 2'(k)}]  <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      lookup_q <= rst_n && lookup_valid;
      tree_q   <= lookup_tree;
      if (read_accept) begin
        read_word_q <= req_word;
      end
    end

    a_lookup_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_q && known[tree_q] |-> lookup_entry == shadow[tree_q]);

    for (genvar k = 0; k < EntriesPerWord; k++) begin : g_read
      a_read_data :
      assert property (@(posedge clk) disable iff (!rst_n)
          rsp_valid && known[{read_word_q, 2'(k)}]
          |-> rsp_data[k*EntryBits+:MaskWidth] == shadow[{read_word_q, 2'(k)}]);
    end
  end

endmodule

bind fa_route_table fa_route_table_chk #(
    .RamDepth(RamDepth)
) u_route_table_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lookup_valid(lookup_valid),
    .lookup_tree (lookup_tree),
    .lookup_ready(lookup_ready),
    .lookup_entry(lookup_entry),
    .req_valid   (table_port.req_valid),
    .req_write   (table_port.req_write),
    .req_word    (table_port.req_word),
    .req_data    (table_port.req_data),
    .req_be      (table_port.req_be),
    .req_ready   (table_port.req_ready),
    .rsp_valid   (table_port.rsp_valid),
    .rsp_data    (table_port.rsp_data),
    .ram_ce      (ram_ce),
    .ram_we      (ram_we)
);

// verilator coverage_on
