// Request from ingress to the home pipeline input

interface shn_req_if;
  import shn_pkg::*;

  logic      valid;
  logic      ready;
  req_flit_t flit;

  modport rx(output valid, output flit, input ready);
  modport trk(input valid, input flit, output ready);
endinterface
