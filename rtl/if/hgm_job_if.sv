// Job dispatch broadcast

interface hgm_job_if;
  import hgm_pkg::*;

  // Every listener takes a dispatch in the cycle it is valid
  logic valid;
  logic [QUEUE_W-1:0] qid;
  logic [JSLOT_W-1:0] slot;
  job_t fields;

  // A descriptor that failed validation took this slot. Only desc_index and
  // job_tag of fields are meaningful, and the job does no work
  logic bad_valid;

  modport src(output valid, qid, slot, fields, bad_valid);
  modport dst(input valid, qid, slot, fields, bad_valid);
endinterface
