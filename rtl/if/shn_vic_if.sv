// Victim entry allocation and release

interface shn_vic_if;
  import shn_pkg::*;

  logic [NUM_PARTS-1:0] avail;
  logic [VIC_W-1:0]     next_vic;
  logic                 alloc;
  victim_t              victim;
  logic                 done;
  logic [VIC_W-1:0]     done_vic;

  modport sf(input avail, input next_vic, output alloc, output victim, input done, input done_vic);
  modport snp(output avail, output next_vic, input alloc, input victim, output done, output done_vic);
  modport trk(input alloc, input victim, input done, input done_vic);
endinterface
