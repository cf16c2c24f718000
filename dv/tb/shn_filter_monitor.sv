// Salween-HN filter superset monitor

module shn_filter_monitor
  import shn_pkg::*;
  import shn_sb_pkg::*;
#(
  parameter int unsigned SWEEP_CYCLES = 256
) (
  input  logic        clk,
  input  logic        rst_n,
  output logic [31:0] error_count
);

  int unsigned cycles;

  assign error_count = filter_errors;

  // Check the changed holdings once every model has stepped
  always @(negedge clk) begin
    if (!rst_n) begin
      ca_holds.delete();
      ca_owns.delete();
      dir_may_own.delete();
      dir_cover.delete();
      changed.delete();
      cycles = 0;
    end else begin
      sb_check_changed();

      // Sweep every holding now and then
      cycles++;
      if (cycles >= SWEEP_CYCLES) begin
        cycles = 0;
        sb_check_all_holdings();
      end
    end
  end

`ifdef SHN_FILTER_BACKDOOR
`ifndef SHN_DUT
  `define SHN_DUT shn_tb.u_dut
`endif

  localparam int unsigned RECHECK_CYCLES = 64;

  int unsigned backdoor_checks;
  int unsigned backdoor_unknown;
  longint unsigned suspects[hold_key_t];
  bit reported[hold_key_t];
  longint unsigned now;

  // Read a filter row of the design
  function automatic logic [SF_ROW_W-1:0] dut_row(logic [SET_W-1:0] set);
    case (set[BANK_W-1:0])
      2'd0: return `SHN_DUT.u_sf.g_bank[0].u_bank.u_ram.g_flops.memory[set[SET_W-1:BANK_W]];
      2'd1: return `SHN_DUT.u_sf.g_bank[1].u_bank.u_ram.g_flops.memory[set[SET_W-1:BANK_W]];
      2'd2: return `SHN_DUT.u_sf.g_bank[2].u_bank.u_ram.g_flops.memory[set[SET_W-1:BANK_W]];
      default: return `SHN_DUT.u_sf.g_bank[3].u_bank.u_ram.g_flops.memory[set[SET_W-1:BANK_W]];
    endcase
  endfunction

  // Take the data bits out of a codeword, skipping the parity and check positions
  function automatic logic [63:0] code_data(logic [63:0] code, int unsigned code_width);
    logic [63:0] data;
    int unsigned count;
    data  = '0;
    count = 0;
    for (int unsigned position = 1; position < code_width; position++) begin
      if ((position & (position - 1)) != 0) begin
        data[count] = code[position];
        count++;
      end
    end
    return data;
  endfunction

  // Tell whether the design's filter lists a CA for a line: 1 listed, 0 not, -1 unknown (full-map vector)
  function automatic int dut_lists(int agent, line_t line);
    logic [SF_ROW_W-1:0] row;
    sf_tag_t tag;
    sf_state_t state;
    sf_ptr_t first;
    sf_ptr_t second;
    row = dut_row(set_of(line));
    for (int way = 0; way < SF_WAYS; way++) begin
      state = sf_state_t'(code_data(64'(row[way*SF_WAY_CODE_W+:SF_STATE_CODE_W]), SF_STATE_CODE_W));
      tag   = sf_tag_t'(code_data(64'(row[way*SF_WAY_CODE_W+SF_STATE_CODE_W+:SF_TAG_CODE_W]), SF_TAG_CODE_W));
      if (!tag.valid || tag.tag != tag_of(line) || state.mode == MODE_POISON) continue;
      if (state.owner.valid && state.owner.ca == CA_W'(agent)) return 1;
      if (state.mode == MODE_BCAST) return 1;
      if (state.mode == MODE_MAP) return -1;
      first  = state.payload[2*$bits(sf_ptr_t)-1:$bits(sf_ptr_t)];
      second = state.payload[$bits(sf_ptr_t)-1:0];
      return int'((first.valid && first.ca == CA_W'(agent)) || (second.valid && second.ca == CA_W'(agent)));
    end
    return 0;
  endfunction

  // Check every held line against the design's filter, confirming a miss after a grace period
  function automatic void check_dut_filter();
    int listed;
    hold_key_t settled[$];

    // Forget suspects whose holding was given up between two reads, since the line may be held again since
    foreach (dropped_holds[key]) begin
      if (suspects.exists(key)) suspects.delete(key);
      if (reported.exists(key)) reported.delete(key);
    end
    dropped_holds.delete();
    foreach (ca_holds[key]) begin
      if (key.agent >= NUM_CA) continue;
      listed = dut_lists(int'(key.agent), key.line);
      backdoor_checks++;
      if (listed < 0) backdoor_unknown++;
      if (listed != 0) continue;
      if (!suspects.exists(key)) suspects[key] = now;
      else if (now - suspects[key] >= RECHECK_CYCLES && !reported.exists(key)) begin
        reported[key] = 1'b1;
        filter_errors++;
        $display("[%0t] FILTER DUT agent %0d holds line 0x%0h that the design's filter does not list", $time,
                 key.agent, key.line);
      end
    end

    // Forget suspects that are listed again or no longer held
    foreach (suspects[key]) begin
      if (!ca_holds.exists(key) || dut_lists(int'(key.agent), key.line) != 0) settled.push_back(key);
    end
    foreach (settled[index]) begin
      if (suspects.exists(settled[index])) suspects.delete(settled[index]);
      if (reported.exists(settled[index])) reported.delete(settled[index]);
    end
  endfunction

  // Read the design's filter every recheck period, in runs given +filter_backdoor
  bit backdoor_on;

  initial backdoor_on = $test$plusargs("filter_backdoor");

  always @(negedge clk) begin
    now++;
    if (!rst_n) begin
      suspects.delete();
      reported.delete();
    end else if (backdoor_on && now % RECHECK_CYCLES == 0) check_dut_filter();
  end
`endif

  // Print the totals
  function automatic void filter_report();
    $display("FILTER MONITOR checks %0d superset errors %0d", filter_checks, filter_errors);
`ifdef SHN_FILTER_BACKDOOR
    $display("FILTER MONITOR design filter reads %0d, full-map entries not resolved %0d", backdoor_checks,
             backdoor_unknown);
`endif
  endfunction

endmodule
