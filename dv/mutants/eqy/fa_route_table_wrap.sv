// Route table with its management port as plain ports, for equivalence runs

module fa_route_table_wrap
  import fa_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      lookup_valid,
    input  logic [     TreeWidth-1:0] lookup_tree,
    output logic                      lookup_ready,
    output logic [     MaskWidth-1:0] lookup_entry,
    input  logic                      req_valid,
    input  logic                      req_write,
    input  logic [TableWordWidth-1:0] req_word,
    input  logic [     DataWidth-1:0] req_data,
    input  logic [EntriesPerWord-1:0] req_be,
    output logic                      req_ready,
    output logic                      rsp_valid,
    output logic [     DataWidth-1:0] rsp_data
);

  fa_table_if table_port ();

  assign table_port.req_valid = req_valid;
  assign table_port.req_write = req_write;
  assign table_port.req_word  = req_word;
  assign table_port.req_data  = req_data;
  assign table_port.req_be    = req_be;
  assign req_ready = table_port.req_ready;
  assign rsp_valid = table_port.rsp_valid;
  assign rsp_data  = table_port.rsp_data;

  fa_route_table u_route_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_valid(lookup_valid),
      .lookup_tree (lookup_tree),
      .lookup_ready(lookup_ready),
      .lookup_entry(lookup_entry),
      .table_port  (table_port)
  );

endmodule
