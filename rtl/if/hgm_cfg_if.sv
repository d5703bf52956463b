// Register configuration

interface hgm_cfg_if #(
    parameter int NUM_QUEUES = hgm_pkg::MAX_QUEUES
);
  import hgm_pkg::*;

  queue_cfg_t qcfg[NUM_QUEUES];
  window_t window[NUM_QUEUES][WINDOWS];
  logic quiesce;
  logic [NUM_QUEUES-1:0] resume;
  logic [NUM_QUEUES-1:0] queue_reset;

  // Instance-ID strap, assigned at the top level
  logic [2:0] instance_id;

  modport regs(output qcfg, window, quiesce, resume, queue_reset);
  modport unit(input qcfg, window, quiesce, resume, queue_reset, instance_id);
endinterface
