// Atomic operand capture, execution and data buffer word access

interface shn_amo_if;
  import shn_pkg::*;

  localparam int unsigned WORDS = BEAT_W / DBUF_WORD_W;

  // Tracker side
  logic                        admit;
  logic                        admit_atomic;
  logic    [        TRK_W-1:0] admit_trk;
  amo_op_e                     admit_op;
  logic    [LINE_OFFSET_W-1:0] admit_offset;
  logic                        exec;
  logic    [        TRK_W-1:0] exec_trk;
  logic                        exec_ready;
  logic                        done;
  logic    [        TRK_W-1:0] done_trk;
  logic                        done_err;
  logic                        old_read;
  logic    [        TRK_W-1:0] old_read_trk;
  logic    [       BEAT_W-1:0] old_data;
  logic                        old_beat;

  // Data buffer side
  logic                        claim;
  logic                        rd_valid;
  logic                        rd_ready;
  logic    [        TRK_W-1:0] rd_line;
  logic                        rd_beat;
  logic                        rd_rsp_valid;
  logic    [       BEAT_W-1:0] rd_rsp_data;
  logic    [        WORDS-1:0] rd_rsp_double;
  logic                        wr_valid;
  logic                        wr_ready;
  logic    [        TRK_W-1:0] wr_line;
  logic                        wr_beat;
  logic    [       BEAT_W-1:0] wr_data;
  logic    [        WORDS-1:0] wr_poison;

  modport trk(
      output admit,
      output admit_atomic,
      output admit_trk,
      output admit_op,
      output admit_offset,
      output exec,
      output exec_trk,
      input exec_ready,
      input done,
      input done_trk,
      input done_err,
      output old_read,
      output old_read_trk,
      input old_data,
      input old_beat
  );
  modport amo(
      input admit,
      input admit_atomic,
      input admit_trk,
      input admit_op,
      input admit_offset,
      input exec,
      input exec_trk,
      output exec_ready,
      output done,
      output done_trk,
      output done_err,
      input old_read,
      input old_read_trk,
      output old_data,
      output old_beat,
      output claim,
      output rd_valid,
      input rd_ready,
      output rd_line,
      output rd_beat,
      input rd_rsp_valid,
      input rd_rsp_data,
      input rd_rsp_double,
      output wr_valid,
      input wr_ready,
      output wr_line,
      output wr_beat,
      output wr_data,
      output wr_poison
  );
  modport dbuf(
      input claim,
      input rd_valid,
      output rd_ready,
      input rd_line,
      input rd_beat,
      output rd_rsp_valid,
      output rd_rsp_data,
      output rd_rsp_double,
      input wr_valid,
      output wr_ready,
      input wr_line,
      input wr_beat,
      input wr_data,
      input wr_poison
  );
endinterface
