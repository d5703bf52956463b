// Register configuration

interface hgm_cfg_if #(
    parameter int NUM_QUEUES = hgm_pkg::MAX_QUEUES
);
  import hgm_pkg::*;

  localparam int QUEUE_INDEX_W = (NUM_QUEUES > 1) ? $clog2(NUM_QUEUES) : 1;
  localparam int DESC_ALIGN_BITS = $clog2(DESC_BYTES);

  queue_cfg_t qcfg[NUM_QUEUES];

  logic quiesce;
  logic [NUM_QUEUES-1:0] resume;
  logic [NUM_QUEUES-1:0] queue_reset;

  // Instance-ID strap, assigned at the top level
  logic [2:0] instance_id;

  // Fetch view of every queue
  logic [NUM_QUEUES-1:0] enable;
  logic [DESC_IDX_W-1:0] tail[NUM_QUEUES];

  // Lookups of one queue's settings, each answered at the next edge from a register
  logic [QUEUE_INDEX_W-1:0] ring_queue;
  logic [ADDR_W-1:DESC_ALIGN_BITS] ring_base;
  logic [RING_LOG_W-1:0] ring_log;

  logic [QUEUE_INDEX_W-1:0] format_queue;
  logic [WINDOW_W-1:0] format_window;
  logic [DIM_W-1:0] format_dim;
  elem_fmt_e format_fmt;
  logic format_valid;

  logic [QUEUE_INDEX_W-1:0] cap_queue;
  logic [CAP_W-1:0] cap_beats;
  logic [CAP_W-1:0] cap_slots;
  logic [CAP_W-1:0] cap_acc;
  logic [CAP_W-1:0] cap_chunks;

  logic [QUEUE_INDEX_W-1:0] dispatch_queue;
  logic [WINDOW_W-1:0] dispatch_window;
  window_t dispatch_setting;

  modport regs(
      output qcfg, quiesce, resume, queue_reset, enable, tail,
      output ring_base, ring_log, format_dim, format_fmt, format_valid,
      output cap_beats, cap_slots, cap_acc, cap_chunks, dispatch_setting,
      input ring_queue, format_queue, format_window, cap_queue, dispatch_queue, dispatch_window
  );
  modport unit(input qcfg, quiesce, resume, queue_reset, instance_id);
  modport fetch(
      input quiesce, enable, tail,
      input ring_base, ring_log, format_dim, format_fmt, format_valid,
      input cap_beats, cap_slots, cap_acc, cap_chunks, dispatch_setting,
      output ring_queue, format_queue, format_window, cap_queue, dispatch_queue, dispatch_window
  );
endinterface
