// Management unit to one route table copy

interface fa_table_if;
  import fa_pkg::*;

  logic                      req_valid;
  logic                      req_write;
  logic [TableWordWidth-1:0] req_word;
  logic [     DataWidth-1:0] req_data;
  logic [EntriesPerWord-1:0] req_be;
  logic                      req_ready;
  logic                      rsp_valid;
  logic [     DataWidth-1:0] rsp_data;

  modport mgmt(
      output req_valid,
      output req_write,
      output req_word,
      output req_data,
      output req_be,
      input req_ready,
      input rsp_valid,
      input rsp_data
  );

  modport store(
      input req_valid,
      input req_write,
      input req_word,
      input req_data,
      input req_be,
      output req_ready,
      output rsp_valid,
      output rsp_data
  );
endinterface
