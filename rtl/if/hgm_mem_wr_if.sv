// Memory-port write client

interface hgm_mem_wr_if;
  import hgm_pkg::*;

  logic aw_valid;
  logic aw_ready;
  logic [ADDR_W-1:0] aw_addr;
  logic [7:0] aw_len;
  logic [MEM_TAG_W-1:0] aw_tag;

  logic w_valid;
  logic w_ready;
  logic [MEM_DATA_W-1:0] w_data;
  logic [MEM_STRB_W-1:0] w_strb;
  logic w_last;

  // The writer always accepts B
  logic b_valid;
  logic [1:0] b_resp;
  // The output writer uses fewer tags than the port can carry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MEM_TAG_W-1:0] b_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  modport client(
      output aw_valid, aw_addr, aw_len, aw_tag, w_valid, w_data, w_strb, w_last,
      input aw_ready, w_ready, b_valid, b_resp, b_tag
  );
  modport port(
      input aw_valid, aw_addr, aw_len, aw_tag, w_valid, w_data, w_strb, w_last,
      output aw_ready, w_ready, b_valid, b_resp, b_tag
  );
endinterface
