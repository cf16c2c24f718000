// Data buffer byte-mask clear at admission, fill windows and line copy for early wake

interface shn_dbctl_if;
  import shn_pkg::*;

  logic               clear;
  logic [  TRK_W-1:0] clear_line;
  logic [NUM_TRK-1:0] fill_window;
  logic               copy_valid;
  logic               copy_ready;
  logic [  TRK_W-1:0] copy_source;
  logic [  TRK_W-1:0] copy_target;
  logic               copy_done;
  logic [  TRK_W-1:0] copy_done_line;

  modport trk(
      output clear,
      output clear_line,
      output fill_window,
      output copy_valid,
      input copy_ready,
      output copy_source,
      output copy_target,
      input copy_done,
      input copy_done_line
  );
  modport dbuf(
      input clear,
      input clear_line,
      input fill_window,
      input copy_valid,
      output copy_ready,
      input copy_source,
      input copy_target,
      output copy_done,
      output copy_done_line
  );
endinterface
