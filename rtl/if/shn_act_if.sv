// Action record from HP4

interface shn_act_if;
  import shn_pkg::*;

  logic valid;
  act_t act;

  modport sf(output valid, output act);
  modport trk(input valid, input act);
endinterface
