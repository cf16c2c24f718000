// Data buffer fill write port

interface shn_dbw_if;
  import shn_pkg::*;

  logic              valid;
  logic              ready;
  logic [TRK_W-1:0]  line;
  logic              beat;
  logic [BEAT_W-1:0] data;

  modport src(output valid, output line, output beat, output data, input ready);
  modport dbuf(input valid, input line, input beat, input data, output ready);
endinterface
