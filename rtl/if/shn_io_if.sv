// I/O write stream order

interface shn_io_if;
  import shn_pkg::*;

  logic                admit;
  logic                admit_full;
  logic [   TRK_W-1:0] admit_trk;
  logic [STREAM_W-1:0] admit_stream;
  logic                release_valid;
  logic [   TRK_W-1:0] release_trk;
  logic [ NUM_TRK-1:0] ordered;

  modport trk(
      output admit,
      output admit_full,
      output admit_trk,
      output admit_stream,
      output release_valid,
      output release_trk,
      input ordered
  );
  modport io(
      input admit,
      input admit_full,
      input admit_trk,
      input admit_stream,
      input release_valid,
      input release_trk,
      output ordered
  );
endinterface
