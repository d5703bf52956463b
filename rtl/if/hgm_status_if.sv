// Status, events and counters into the register block

interface hgm_status_if #(
    parameter int NUM_QUEUES = hgm_pkg::MAX_QUEUES
);
  import hgm_pkg::*;

  // Ring walk
  logic [DESC_IDX_W-1:0] head[NUM_QUEUES];
  logic [DESC_IDX_W-1:0] fetch[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] busy;
  logic quiesced;

  // Fault records and events
  fault_t fault_record[NUM_QUEUES];
  logic [DESC_IDX_W-1:0] fault_desc_index[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] fault_event;

  // Completions after the record's own B response
  logic [NUM_QUEUES-1:0] complete_event;

  // Gather beats returned, one per cycle at most
  logic beat_event;
  logic [QUEUE_W-1:0] beat_queue;

  // R or B with an ID that is not outstanding
  logic gather_id_error;
  logic mem_id_error;

  modport fetch_src(output head, fetch, busy, quiesced);
  modport fault_src(output fault_record, fault_desc_index, fault_event);
  modport out_src(output complete_event);
  modport return_src(output beat_event, beat_queue, gather_id_error);
  modport mem_src(output mem_id_error);
  modport regs(
      input head, fetch, busy, quiesced, fault_record, fault_desc_index, fault_event,
      input complete_event, beat_event, beat_queue, gather_id_error, mem_id_error
  );
endinterface
