// Memory-port read client

interface hgm_mem_rd_if;
  import hgm_pkg::*;

  logic ar_valid;
  logic ar_ready;
  logic [ADDR_W-1:0] ar_addr;
  logic [7:0] ar_len;
  logic [MEM_TAG_W-1:0] ar_tag;
  logic [QUEUE_W-1:0] ar_queue;
  logic [JSLOT_W-1:0] ar_job;

  // The client reserves landing space before its AR, so R has no ready
  logic r_valid;
  logic [MEM_DATA_W-1:0] r_data;
  logic r_last;
  logic [1:0] r_resp;
  logic [MEM_TAG_W-1:0] r_tag;

  modport client(
      output ar_valid, ar_addr, ar_len, ar_tag, ar_queue, ar_job,
      input ar_ready, r_valid, r_data, r_last, r_resp, r_tag
  );
  modport port(
      input ar_valid, ar_addr, ar_len, ar_tag, ar_queue, ar_job,
      output ar_ready, r_valid, r_data, r_last, r_resp, r_tag
  );
endinterface
