// Stash offer from the trackers to the snoop unit

interface shn_stash_if;
  import shn_pkg::*;

  logic              valid;
  logic              ready;
  logic [TRK_W-1:0]  tracker;
  logic [CA_W-1:0]   target;
  logic [LINE_W-1:0] line;

  modport trk(output valid, output tracker, output target, output line, input ready);
  modport snp(input valid, input tracker, input target, input line, output ready);
endinterface
