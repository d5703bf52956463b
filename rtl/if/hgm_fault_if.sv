// Fault reports, one element per source

interface hgm_fault_if;
  import hgm_pkg::*;

  // Each source drives its own element with a continuous assignment
  logic   valid[FAULT_SRCS];
  fault_t info [FAULT_SRCS];

  modport src(output valid, info);
  modport mgr(input valid, info);
endinterface
