// Snoop job from HP4

interface shn_snpjob_if;
  import shn_pkg::*;

  logic       valid;
  snoop_job_t job;

  modport sf(output valid, output job);
  modport snp(input valid, input job);
endinterface
