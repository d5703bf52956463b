// Burst table writes from the issuer to the return buffer

interface hgm_burst_if;
  import hgm_pkg::*;

  // Written at least one cycle before the burst's AR handshake, never refused
  logic valid;
  logic [TAG_W-1:0] tag;
  burst_t entry;

  modport issue(output valid, tag, entry);
  modport ret(input valid, tag, entry);
endinterface
