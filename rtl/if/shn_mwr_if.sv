// Memory write request and response

interface shn_mwr_if;
  import shn_pkg::*;

  logic              valid;
  logic              ready;
  logic [HTID_W-1:0] htid;
  logic [LINE_W-1:0] line;
  logic              done;
  logic [HTID_W-1:0] done_htid;
  logic              done_err;

  modport req(output valid, output htid, output line, input ready, input done, input done_htid, input done_err);
  modport mem(input valid, input htid, input line, output ready, output done, output done_htid, output done_err);
endinterface
