// Vectors of 32 binary32 elements with their row metadata

interface hgm_vec_if;
  import hgm_pkg::*;

  logic valid;
  logic ready;
  vec_t data;
  vec_info_t info;

  modport src(output valid, data, info, input ready);
  modport dst(input valid, data, info, output ready);
endinterface
