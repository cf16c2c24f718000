// Busy-way query over the tracker set and way records

interface shn_busy_if;
  import shn_pkg::*;

  logic [SET_W-1:0]   query_set;
  logic [SF_WAYS-1:0] busy;

  modport sf(output query_set, input busy);
  modport trk(input query_set, output busy);
endinterface
