// Snoop completion of a tracker

interface shn_snpdone_if;
  import shn_pkg::*;

  logic             valid;
  logic [TRK_W-1:0] tracker;
  logic             data;
  logic             dirty;
  logic             lost;

  modport snp(output valid, output tracker, output data, output dirty, output lost);
  modport trk(input valid, input tracker, input data, input dirty, input lost);
endinterface
