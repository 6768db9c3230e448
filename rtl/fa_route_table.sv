// Route table copy of one input, in a single-port macro shared by spike
// lookups and management commands. A command owns the macro in the cycle it
// is taken, and a write owns it again in the next cycle to store the merged
// word, so lookups are refused in those cycles. Every entry sits in its own
// 5-bit field, which makes a write atomic per entry.

module fa_route_table
  import fa_pkg::*;
#(
    parameter int unsigned RamDepth = 2048,
    parameter int unsigned RamWidth = 39
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             lookup_valid,
    input  logic             [TreeWidth-1:0] lookup_tree,
    output logic                             lookup_ready,
    output logic             [MaskWidth-1:0] lookup_entry,
           fa_table_if.store                 table_port
);

  localparam int unsigned RamAddrWidth = (RamDepth > 1) ? $clog2(RamDepth) : 1;
  localparam int unsigned EntrySelWidth = $clog2(EntriesPerWord);
  localparam int unsigned UsedWidth = EntriesPerWord * MaskWidth;

  typedef logic [RamAddrWidth-1:0] ram_addr_t;
  typedef logic [EntriesPerWord-1:0][MaskWidth-1:0] word_t;

  if (RamWidth < UsedWidth) begin : g_width_check
    $error("fa_route_table: RamWidth must hold %0d entry bits", UsedWidth);
  end

  logic                           cmd_accept;
  logic                           merge_q;
  logic                           rsp_q;
  logic      [TableWordWidth-1:0] word_q;
  word_t                          data_q;
  logic      [EntriesPerWord-1:0] be_q;
  logic      [ EntrySelWidth-1:0] sel_q;

  logic                           ram_ce;
  logic                           ram_we;
  ram_addr_t                      ram_addr;
  logic      [      RamWidth-1:0] ram_wdata;
  logic      [      RamWidth-1:0] ram_rdata;
  word_t                          ram_word;
  word_t                          merged;
  word_t                          cmd_entries;

  // Handshakes
  assign table_port.req_ready = !merge_q;
  assign cmd_accept = table_port.req_valid && !merge_q;
  assign lookup_ready = !merge_q && !table_port.req_valid;

  // Entry fields of the command data, one per byte
  always_comb begin
    for (int k = 0; k < EntriesPerWord; k++) begin
      cmd_entries[k] = table_port.req_data[k*EntryBits+:MaskWidth];
    end
  end

  // Command state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_q <= 1'b0;
      rsp_q   <= 1'b0;
    end else begin
      merge_q <= cmd_accept && table_port.req_write;
      rsp_q   <= cmd_accept && !table_port.req_write;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_accept) begin
      word_q <= table_port.req_word;
      data_q <= cmd_entries;
      be_q   <= table_port.req_be;
    end
    if (lookup_valid) begin
      sel_q <= lookup_tree[EntrySelWidth-1:0];
    end
  end

  // Merge of a write, from the word read in the command cycle
  assign ram_word = ram_rdata[UsedWidth-1:0];

  always_comb begin
    for (int k = 0; k < EntriesPerWord; k++) begin
      merged[k] = be_q[k] ? data_q[k] : ram_word[k];
    end
  end

  // Macro port: the merge write first, then a new command, then a lookup
  always_comb begin
    ram_ce    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = ram_addr_t'(lookup_tree[TreeWidth-1:EntrySelWidth]);
    ram_wdata = RamWidth'(merged);
    if (merge_q) begin
      ram_ce   = 1'b1;
      ram_we   = 1'b1;
      ram_addr = ram_addr_t'(word_q);
    end else if (cmd_accept) begin
      ram_ce   = 1'b1;
      ram_addr = ram_addr_t'(table_port.req_word);
    end else if (lookup_valid) begin
      ram_ce = 1'b1;
    end
  end

  fa_sram_sp #(
      .Depth(RamDepth),
      .Width(RamWidth)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Results
  assign lookup_entry = ram_word[sel_q];
  assign table_port.rsp_valid = rsp_q;

  always_comb begin
    table_port.rsp_data = '0;
    for (int k = 0; k < EntriesPerWord; k++) begin
      table_port.rsp_data[k*EntryBits+:MaskWidth] = ram_word[k];
    end
  end

  // Entries use bits 4:0 of each command byte and the low 20 bits of the
  // macro word. The other bits are never read.
  // verilator lint_off UNUSEDSIGNAL
  logic unused;
  assign unused = ^{ram_rdata, table_port.req_data};
  // verilator lint_on UNUSEDSIGNAL

endmodule
