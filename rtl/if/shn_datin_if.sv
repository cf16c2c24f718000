// Inbound data beat broadcast

interface shn_datin_if;
  import shn_pkg::*;

  logic         valid;
  dat_in_flit_t flit;
  logic         ready_dbuf;
  logic         ready_wbb;
  logic         stray;
  logic         discard;
  logic         hold;

  modport rx(output valid, output flit, input ready_dbuf, input ready_wbb);
  modport dbuf(
      input valid,
      input flit,
      output ready_dbuf,
      input ready_wbb,
      input stray,
      input discard
  );
  modport wbb(
      input valid,
      input flit,
      input ready_dbuf,
      output ready_wbb,
      input discard,
      input hold
  );
  modport trk(input valid, input flit, input ready_dbuf, input ready_wbb, output stray);
  modport sink(input valid, input flit, input ready_dbuf, input ready_wbb, input stray);
  modport snp(
      input valid,
      input flit,
      input ready_dbuf,
      input ready_wbb,
      input stray,
      output discard,
      output hold
  );
endinterface
