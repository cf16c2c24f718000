// Full-map pool access from HP3 and HP4

interface shn_fmp_if;
  import shn_pkg::*;

  logic                   ready;
  logic                   read;
  logic [FMP_INDEX_W-1:0] read_index;
  logic [NUM_CA-1:0]      read_vector;
  logic                   read_err;
  logic                   write;
  logic [FMP_INDEX_W-1:0] write_index;
  logic [NUM_CA-1:0]      write_vector;
  logic                   alloc;
  logic [PART_W-1:0]      alloc_part;
  logic                   alloc_ok;
  logic [FMP_INDEX_W-1:0] alloc_index;
  logic                   release_valid;
  logic [FMP_INDEX_W-1:0] release_index;
  logic [PART_W-1:0]      release_part;

  modport sf(input ready, output read, output read_index, input read_vector, input read_err,
             output write, output write_index, output write_vector,
             output alloc, output alloc_part, input alloc_ok, input alloc_index,
             output release_valid, output release_index, output release_part);
  modport fmp(output ready, input read, input read_index, output read_vector, output read_err,
              input write, input write_index, input write_vector,
              input alloc, input alloc_part, output alloc_ok, output alloc_index,
              input release_valid, input release_index, input release_part);
endinterface
