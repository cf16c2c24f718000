// Snoop response collection

module shn_snp_collect
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS  = NUM_TRK,
    parameter  int unsigned VICTIMS   = NUM_VIC,
    localparam int unsigned ENTRIES   = TRACKERS + VICTIMS,
    localparam int unsigned ENTRY_W   = $clog2(ENTRIES),
    localparam int unsigned TRACKER_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned VICTIM_W  = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Tracker job
    input logic                 track_start,
    input logic [TRACKER_W-1:0] track_index,
    input logic [   NUM_CA-1:0] track_targets,
    input logic                 track_fwd_valid,
    input logic [     CA_W-1:0] track_fwd_target,

    // Victim job
    input logic                victim_start,
    input logic [VICTIM_W-1:0] victim_index,
    input logic [  NUM_CA-1:0] victim_targets,

    // Responses and snoop data
    shn_rspin_if.sink rspin,
    shn_datin_if.sink datin,

    // Tracker completion
    shn_snpdone_if.snp snpdone,

    // Victim completion
    output logic [VICTIMS-1:0] victim_complete,
    output logic [VICTIMS-1:0] victim_data,
    output logic [VICTIMS-1:0] victim_dirty,
    input  logic [VICTIMS-1:0] victim_retire,

    // Events
    output logic response_unmatched,
    output logic beat_unmatched,
    output logic start_conflict
);

  // Map a home transaction ID to a table entry
  function automatic logic entry_ok(input logic [HTID_W-1:0] htid);
    return (htid < HTID_W'(TRACKERS))
        || ((htid >= HTID_W'(NUM_TRK)) && (htid < HTID_W'(NUM_TRK + VICTIMS)));
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_of(input logic [HTID_W-1:0] htid);
    if (htid < HTID_W'(NUM_TRK)) begin
      return ENTRY_W'(htid);
    end
    return ENTRY_W'(TRACKERS) + ENTRY_W'(htid - HTID_W'(NUM_TRK));
  endfunction

  logic [ENTRIES-1:0]             active;
  logic [ENTRIES-1:0][NUM_CA-1:0] outstanding;
  logic [ENTRIES-1:0]             fwd_valid;
  logic [ENTRIES-1:0][  CA_W-1:0] fwd_target;
  logic [ENTRIES-1:0]             data_seen;
  logic [ENTRIES-1:0]             dirty;
  logic [ENTRIES-1:0][       1:0] beats;
  logic [ENTRIES-1:0]             complete;
  logic [ENTRIES-1:0]             retire;
  logic [ENTRY_W-1:0]             track_entry;
  logic [ENTRY_W-1:0]             victim_entry;

  assign track_entry = ENTRY_W'(track_index);
  assign victim_entry = ENTRY_W'(TRACKERS) + ENTRY_W'(victim_index);

  assign start_conflict = (track_start && active[track_entry])
      || (victim_start && active[victim_entry]);

  // Match responses

  rsp_in_flit_t               response;
  logic                       response_snoop;
  logic         [ENTRY_W-1:0] response_entry;
  logic         [   CA_W-1:0] response_agent;
  logic                       response_match;

  assign response = rspin.flit;
  assign response_snoop = rspin.valid
      && (response.opcode inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA});
  assign response_entry = entry_of(response.htid);
  assign response_agent = response.src[CA_W-1:0];

  // Accept only an answer that a snoop of this job still owes
  always_comb begin
    response_match = response_snoop && entry_ok(response.htid) && (response.src < AGENT_W'(NUM_CA))
        && active[response_entry] && outstanding[response_entry][response_agent];
    if (response.opcode == RSPI_SNP_FWD) begin
      response_match = response_match && fwd_valid[response_entry]
          && (fwd_target[response_entry] == response_agent);
    end
    if (response.opcode == RSPI_SNP_DATA) begin
      response_match = response_match && !data_seen[response_entry];
    end
  end

  assign response_unmatched = response_snoop && !response_match;

  // Match snoop data beats

  // verilator lint_off UNUSEDSIGNAL
  // Only the routing fields are read here, the beat itself goes to its sink.
  dat_in_flit_t               beat_flit;
  // verilator lint_on UNUSEDSIGNAL
  logic                       beat_taken;
  logic         [ENTRY_W-1:0] beat_entry;
  logic                       beat_match;

  assign beat_flit = datin.flit;
  assign beat_taken = datin.valid && (beat_flit.kind == DATI_SNOOP)
      && ((beat_flit.htid < HTID_W'(NUM_TRK)) ? datin.ready_dbuf : datin.ready_wbb);
  assign beat_entry = entry_of(beat_flit.htid);
  assign beat_match = beat_taken && entry_ok(
      beat_flit.htid
  ) && active[beat_entry] && !beats[beat_entry][beat_flit.beat];

  assign beat_unmatched = beat_taken && !beat_match;

  // Job table

  // Finish once every snoop answered and any data has both beats
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      complete[entry] = active[entry] && (outstanding[entry] == '0)
          && (!data_seen[entry] || (beats[entry] == 2'b11));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= '0;
    end else begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        if ((track_start && (track_entry == ENTRY_W'(entry)))
            || (victim_start && (victim_entry == ENTRY_W'(entry)))) begin
          active[entry] <= 1'b1;
        end else if (retire[entry]) begin
          active[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (track_start && (track_entry == ENTRY_W'(entry))) begin
        outstanding[entry] <= track_targets;
        fwd_valid[entry]   <= track_fwd_valid;
        fwd_target[entry]  <= track_fwd_target;
        data_seen[entry]   <= 1'b0;
        dirty[entry]       <= 1'b0;
        beats[entry]       <= '0;
      end else if (victim_start && (victim_entry == ENTRY_W'(entry))) begin
        outstanding[entry] <= victim_targets;
        fwd_valid[entry]   <= 1'b0;
        fwd_target[entry]  <= '0;
        data_seen[entry]   <= 1'b0;
        dirty[entry]       <= 1'b0;
        beats[entry]       <= '0;
      end else begin
        if (response_match && (response_entry == ENTRY_W'(entry))) begin
          outstanding[entry][response_agent] <= 1'b0;
          if (response.opcode == RSPI_SNP_DATA) begin
            data_seen[entry] <= 1'b1;
            dirty[entry]     <= response.dirty;
          end
        end
        if (beat_match && (beat_entry == ENTRY_W'(entry))) begin
          beats[entry][beat_flit.beat] <= 1'b1;
        end
      end
    end
  end

  // Tracker completion

  logic [ TRACKERS-1:0] done_grant;
  logic                 done_valid;
  logic [TRACKER_W-1:0] done_index;

  shn_rr_arb #(
      .N(TRACKERS)
  ) u_done_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(complete[TRACKERS-1:0]),
      .advance(1'b1),
      .grant(done_grant),
      .grant_valid(done_valid)
  );

  always_comb begin
    done_index = '0;
    for (int unsigned index = 0; index < TRACKERS; index++) begin
      if (done_grant[index]) begin
        done_index = TRACKER_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snpdone.valid <= 1'b0;
    end else begin
      snpdone.valid <= done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (done_valid) begin
      snpdone.tracker <= TRK_W'(done_index);
      snpdone.data    <= data_seen[ENTRY_W'(done_index)];
      snpdone.dirty   <= dirty[ENTRY_W'(done_index)];
    end
  end

  assign retire[TRACKERS-1:0]       = done_valid ? done_grant : '0;

  // Victim completion

  assign victim_complete            = complete[ENTRIES-1:TRACKERS];
  assign victim_data                = data_seen[ENTRIES-1:TRACKERS];
  assign victim_dirty               = dirty[ENTRIES-1:TRACKERS];

  assign retire[ENTRIES-1:TRACKERS] = victim_retire;

endmodule
