// Data buffer read port, data one cycle after the accepted request

interface shn_dbr_if;
  import shn_pkg::*;

  logic              valid;
  logic              ready;
  logic [TRK_W-1:0]  line;
  logic              beat;
  logic              rsp_valid;
  logic [BEAT_W-1:0] rsp_data;
  logic              rsp_err;

  modport user(output valid, output line, output beat, input ready, input rsp_valid, input rsp_data, input rsp_err);
  modport dbuf(input valid, input line, input beat, output ready, output rsp_valid, output rsp_data, output rsp_err);
endinterface
