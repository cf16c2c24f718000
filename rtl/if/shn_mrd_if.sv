// Speculative memory read, cancellation and fill completion

interface shn_mrd_if;
  import shn_pkg::*;

  logic              issue;
  logic [TRK_W-1:0]  issue_trk;
  logic [LINE_W-1:0] issue_line;
  logic              cancel;
  logic [TRK_W-1:0]  cancel_trk;
  logic              done;
  logic [TRK_W-1:0]  done_trk;
  logic              done_err;

  modport sf(output issue, output issue_trk, output issue_line, output cancel, output cancel_trk);
  modport mem(input issue, input issue_trk, input issue_line, input cancel, input cancel_trk,
              output done, output done_trk, output done_err);
  modport trk(input done, input done_trk, input done_err);
endinterface
