// Granted empty-row slices to the output writer

interface hgm_empty_if;
  import hgm_pkg::*;

  logic  valid;
  logic  ready;
  meta_t meta;

  modport src(output valid, meta, input ready);
  modport dst(input valid, meta, output ready);
endinterface
