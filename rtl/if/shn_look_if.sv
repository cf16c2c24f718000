// Lookup issued into HP1

interface shn_look_if;
  import shn_pkg::*;

  logic  valid;
  logic  ready;
  look_t look;

  modport trk(output valid, output look, input ready);
  modport sf(input valid, input look, output ready);
endinterface
