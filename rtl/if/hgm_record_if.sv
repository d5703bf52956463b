// Completion and fault records through the output writer

interface hgm_record_if;
  import hgm_pkg::*;

  // Fault record request from the fault manager
  logic fault_valid;
  logic fault_ready;
  record_t fault_record;

  // Record written and its B response returned
  logic done_valid;
  logic [QUEUE_W-1:0] done_queue;
  logic [JSLOT_W-1:0] done_job;
  logic done_fault;

  modport mgr(
      output fault_valid, fault_record,
      input fault_ready, done_valid, done_queue, done_job, done_fault
  );
  modport out(
      input fault_valid, fault_record,
      output fault_ready, done_valid, done_queue, done_job, done_fault
  );
  modport watch(
      input fault_valid, fault_ready, fault_record, done_valid, done_queue, done_job, done_fault
  );
endinterface
