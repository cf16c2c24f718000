// Busy-way query and set reservation between the filter and the trackers

interface shn_busy_if;
  import shn_pkg::*;

  logic [SET_W-1:0]   query_set;
  logic [SF_WAYS-1:0] busy;

  // Reserved way's line and the end of the reservation
  logic               resv_valid;
  logic [LINE_W-1:0]  resv_line;
  logic               resv_release;

  modport sf(output query_set, input busy, output resv_valid, output resv_line, output resv_release);
  modport trk(input query_set, output busy, input resv_valid, input resv_line, input resv_release);
endinterface
