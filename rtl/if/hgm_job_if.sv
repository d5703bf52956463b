// Job dispatch broadcast

interface hgm_job_if;
  import hgm_pkg::*;

  // Every listener takes a dispatch in the cycle it is valid
  logic valid;
  logic [QUEUE_W-1:0] qid;
  logic [JSLOT_W-1:0] slot;
  job_t fields;

  modport src(output valid, qid, slot, fields);
  modport dst(input valid, qid, slot, fields);
endinterface
