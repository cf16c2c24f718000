// Inbound response broadcast

interface shn_rspin_if;
  import shn_pkg::*;

  logic         valid;
  rsp_in_flit_t flit;

  modport rx(output valid, output flit);
  modport sink(input valid, input flit);
endinterface
