// Granted requests from the arbiter to the gather issuer

interface hgm_grant_if;
  import hgm_pkg::*;

  logic   valid;
  logic   ready;
  grant_t info;

  modport arb(output valid, info, input ready);
  modport issue(input valid, info, output ready);
endinterface
