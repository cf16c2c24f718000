// Data buffer byte-mask clear at admission

interface shn_dbctl_if;
  import shn_pkg::*;

  logic             clear;
  logic [TRK_W-1:0] clear_line;

  modport trk(output clear, output clear_line);
  modport dbuf(input clear, input clear_line);
endinterface
