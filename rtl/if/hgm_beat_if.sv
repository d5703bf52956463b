// Released return-buffer beats in ring order

interface hgm_beat_if;
  import hgm_pkg::*;

  logic valid;
  logic ready;
  logic [GATHER_DATA_W-1:0] data;
  beat_info_t info;

  modport src(output valid, data, info, input ready);
  modport dst(input valid, data, info, output ready);
endinterface
