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
    input logic [   NUM_CA-1:0] track_home,
    input logic                 track_fwd_valid,
    input logic [     CA_W-1:0] track_fwd_target,

    // Victim job
    input logic                victim_start,
    input logic [VICTIM_W-1:0] victim_index,
    input logic [  NUM_CA-1:0] victim_targets,
    input logic [  NUM_CA-1:0] victim_home,

    // Responses and snoop data
    shn_rspin_if.sink rspin,
    shn_datin_if.snp  datin,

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
    output logic [1:0] beats_disowned,
    output logic start_conflict
);

  // Map a home transaction ID to a table entry
  function automatic logic entry_ok(input logic [HTID_W-1:0] htid);
    return htid_is_victim(htid) ? (htid < HTID_W'(NUM_TRK + VICTIMS)) : (htid < HTID_W'(TRACKERS));
  endfunction

  function automatic logic [ENTRY_W-1:0] entry_of(input logic [HTID_W-1:0] htid);
    if (!htid_is_victim(htid)) begin
      return ENTRY_W'(htid);
    end
    return ENTRY_W'(TRACKERS) + ENTRY_W'(htid - HTID_W'(NUM_TRK));
  endfunction

  function automatic logic [VICTIM_W-1:0] slot_of(input logic [HTID_W-1:0] htid);
    return VICTIM_W'(htid - HTID_W'(NUM_TRK));
  endfunction

  logic [  ENTRIES-1:0]                       active;
  logic [  ENTRIES-1:0][NUM_CA-1:0]           outstanding;
  logic [  ENTRIES-1:0]                       data_seen;
  logic [  ENTRIES-1:0]                       dirty;
  logic [  ENTRIES-1:0]                       complete;
  logic [  ENTRIES-1:0]                       retire;
  logic [  ENTRY_W-1:0]                       track_entry;
  logic [  ENTRY_W-1:0]                       victim_entry;

  // Tracker beats and forward target, one data answer per job from its SNP_INV_HOME target
  logic [ TRACKERS-1:0][       1:0]           beats;
  logic [ TRACKERS-1:0][       1:0]           beats_seen;
  logic [ TRACKERS-1:0]                       fwd_valid;
  logic [ TRACKERS-1:0][  CA_W-1:0]           fwd_target;
  logic [ TRACKERS-1:0]                       home_valid;
  logic [ TRACKERS-1:0][  CA_W-1:0]           home_agent;
  logic                                       track_home_valid;
  logic [     CA_W-1:0]                       track_home_agent;
  logic                                       record_valid;
  logic [TRACKER_W-1:0]                       record_tracker;
  logic                                       record_beat;

  // Victim answers, one data answer per CA sent SNP_INV_HOME
  logic [  VICTIMS-1:0][NUM_CA-1:0]           data_allowed;
  logic [  VICTIMS-1:0][NUM_CA-1:0]           data_from;
  logic [  VICTIMS-1:0][NUM_CA-1:0]           beat_low;
  logic [  VICTIMS-1:0][NUM_CA-1:0]           beat_high;
  logic [  VICTIMS-1:0][       1:0]           kept_dirty;
  logic [  VICTIMS-1:0][       1:0][CA_W-1:0] kept_agent;

  assign track_entry = ENTRY_W'(track_index);
  assign victim_entry = ENTRY_W'(TRACKERS) + ENTRY_W'(victim_index);

  assign start_conflict = (track_start && active[track_entry])
      || (victim_start && active[victim_entry]);

  // Encode the one CA a tracker job sends SNP_INV_HOME
  always_comb begin
    track_home_valid = track_home != '0;
    track_home_agent = '0;
    for (int unsigned agent = 0; agent < NUM_CA; agent++) begin
      if (track_home[agent]) begin
        track_home_agent = CA_W'(agent);
      end
    end
  end

  // Match responses

  // verilator lint_off UNUSEDSIGNAL
  // A take answer's txn is read by the trackers.
  rsp_in_flit_t                response;
  // verilator lint_on UNUSEDSIGNAL
  logic                        response_snoop;
  logic                        response_victim;
  logic         [ ENTRY_W-1:0] response_entry;
  logic         [VICTIM_W-1:0] response_slot;
  logic         [    CA_W-1:0] response_agent;
  logic         [  NUM_CA-1:0] response_agent_bit;
  logic                        response_match;
  logic                        response_data;
  logic                        response_ack;
  logic         [         1:0] response_had_beats;
  logic                        response_home;
  logic                        response_lost;

  // Leave completion and stash answers to the trackers
  assign response = rspin.flit;
  assign response_snoop = rspin.valid
      && (response.opcode inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA});
  assign response_victim = htid_is_victim(response.htid);
  assign response_entry = entry_of(response.htid);
  assign response_slot = slot_of(response.htid);
  assign response_agent = response.src[CA_W-1:0];
  assign response_agent_bit = NUM_CA'(1) << response_agent;

  // Accept only an answer that a snoop of this job still owes
  // A tracker job sends SNP_INV_HOME to one CA at most, so it takes one data
  // answer. A victim takes one from every CA it sent SNP_INV_HOME, which is
  // every CA for a broadcast entry.
  always_comb begin
    response_match = response_snoop && entry_ok(response.htid) && (response.src < AGENT_W'(NUM_CA))
        && active[response_entry] && outstanding[response_entry][response_agent];
    if (response.opcode == RSPI_SNP_FWD) begin
      response_match = response_match && !response_victim && fwd_valid[TRACKER_W'(response.htid)]
          && (fwd_target[TRACKER_W'(response.htid)] == response_agent);
    end
    if ((response.opcode == RSPI_SNP_ACK) && !response_victim) begin
      response_match = response_match && !(fwd_valid[TRACKER_W'(response.htid)]
          && (fwd_target[TRACKER_W'(response.htid)] == response_agent));
    end
    if (response.opcode == RSPI_SNP_DATA) begin
      response_match = response_match && (response_victim
          ? data_allowed[response_slot][response_agent]
          : (home_valid[TRACKER_W'(response.htid)] && !data_seen[response_entry]
             && (home_agent[TRACKER_W'(response.htid)] == response_agent)));
    end
  end

  assign response_data = response_match && (response.opcode == RSPI_SNP_DATA);
  assign response_ack = response_match && (response.opcode == RSPI_SNP_ACK);

  // Report beats that came ahead of an answer without data, one event a beat
  // Such beats were taken while the answer was still owed, so the answer
  // reports them.
  assign response_home = home_valid[TRACKER_W'(response.htid)]
      && (home_agent[TRACKER_W'(response.htid)] == response_agent);

  always_comb begin
    for (int half = 0; half < 2; half++) begin
      if (response_victim) begin
        response_had_beats[half] = (half == 1) ? beat_high[response_slot][response_agent]
                                               : beat_low[response_slot][response_agent];
      end else begin
        response_had_beats[half] = response_home && beats_seen[TRACKER_W'(response.htid)][half];
      end
    end
  end

  assign beats_disowned = response_ack ? response_had_beats : '0;

  // Report an acknowledgment from the CA that owes a tracker its line
  // The filter names that CA as owner, so it must answer with data. The answer
  // still ends its snoop, so that the tracker can end with an error.
  assign response_lost = response_ack && !response_victim && response_home;

  assign response_unmatched = (response_snoop && !response_match) || response_lost;

  // Match snoop data beats
  // A tracker beat that no snoop owes is dropped here, so it never reaches the data buffer.
  // Victim beats of either kind are judged here, tracker write beats by the trackers.

  // verilator lint_off UNUSEDSIGNAL
  // Only the routing fields are read here, the beat itself goes to its sink.
  dat_in_flit_t                 beat_flit;
  // verilator lint_on UNUSEDSIGNAL
  logic                         beat_snoop;
  logic                         beat_victim;
  logic                         beat_taken;
  logic         [  ENTRY_W-1:0] beat_entry;
  logic         [TRACKER_W-1:0] beat_tracker;
  logic         [ VICTIM_W-1:0] beat_slot;
  logic         [     CA_W-1:0] beat_agent;
  logic         [   NUM_CA-1:0] beat_agent_bit;
  logic         [   NUM_CA-1:0] beat_outstanding;
  logic                         beat_known;
  logic                         beat_owed;
  logic                         beat_acked_now;
  logic                         beat_kept_owed;
  logic                         beat_match;
  logic                         victim_accepted;
  logic                         tracker_accepted;
  logic                         tracker_seen;
  logic                         beat_store;

  assign beat_flit = datin.flit;
  assign beat_snoop = beat_flit.kind == DATI_SNOOP;
  assign beat_victim = htid_is_victim(beat_flit.htid);
  assign beat_taken = (datin.valid && beat_victim && datin.ready_wbb)
      || (datin.valid && !beat_victim && beat_snoop && datin.ready_dbuf);
  assign beat_entry = entry_of(beat_flit.htid);
  assign beat_tracker = TRACKER_W'(beat_flit.htid);
  assign beat_slot = slot_of(beat_flit.htid);
  assign beat_agent = beat_flit.src[CA_W-1:0];
  assign beat_agent_bit = NUM_CA'(1) << beat_agent;

  // Read the job's outstanding CAs once, for the beat's CA and for the CA of a kept beat
  assign beat_outstanding = outstanding[beat_entry];

  // Record a tracker beat a cycle late
  // The table as the record will leave it serves both the beat and the response lookup.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid <= 1'b0;
    end else begin
      record_valid <= tracker_accepted;
    end
  end

  always_ff @(posedge clk) begin
    record_tracker <= beat_tracker;
    record_beat    <= beat_flit.beat;
  end

  always_comb begin
    beats_seen = beats;
    if (record_valid) begin
      beats_seen[record_tracker][record_beat] = 1'b1;
    end
  end

  assign tracker_seen = beats_seen[beat_tracker][beat_flit.beat];

  // Owe a beat to a CA that owes or gave a data answer
  // A beat that meets its CA's acknowledgment in one cycle is owed nothing.
  assign beat_acked_now = response_ack && (response_entry == beat_entry)
      && (response_agent == beat_agent);

  always_comb begin
    if (beat_victim) begin
      beat_owed = data_allowed[beat_slot][beat_agent]
          && (beat_outstanding[beat_agent] || data_from[beat_slot][beat_agent])
          && !(beat_flit.beat ? beat_high[beat_slot][beat_agent] : beat_low[beat_slot][beat_agent]);
    end else begin
      beat_owed = home_valid[beat_tracker] && (home_agent[beat_tracker] == beat_agent)
          && (beat_outstanding[beat_agent] || data_seen[beat_entry])
          && !tracker_seen;
    end
  end

  assign beat_known = (beat_flit.src < AGENT_W'(NUM_CA)) && entry_ok(beat_flit.htid);
  assign beat_match = datin.valid && beat_snoop && beat_known && active[beat_entry] && beat_owed
      && !beat_acked_now;

  // Take the sink's ready last, because it arrives late
  assign victim_accepted = beat_match && beat_victim && datin.ready_wbb;
  assign tracker_accepted = beat_match && !beat_victim && datin.ready_dbuf;

  assign beat_unmatched = beat_taken && !beat_match;

  // Keep a dirty line in the write-back buffer
  // The answer's RSP_IN flit can arrive after its beats, so the beat's own
  // copy of dirty decides. A beat is stored only while its half of the line
  // holds no dirty beat. A dirty beat is never replaced, because only one
  // CA may answer dirty. A CA that then acknowledges without data frees the
  // half it took.
  assign beat_store = beat_match && beat_victim && !kept_dirty[beat_slot][beat_flit.beat];

  // Hold a second dirty beat while the CA of the kept one has not answered
  // Either that CA acknowledges, and the held beat takes the half, or it
  // answers with data, and the held beat is dropped.
  assign beat_kept_owed = beat_outstanding[kept_agent[beat_slot][beat_flit.beat]];
  assign datin.hold = beat_match && beat_victim && beat_flit.dirty
      && kept_dirty[beat_slot][beat_flit.beat] && beat_kept_owed;

  assign datin.discard = datin.valid && (beat_victim ? !beat_store : (beat_snoop && !beat_match));

  // Job table

  // Finish once every snoop answered and every data answer has both beats
  always_comb begin
    for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
      complete[entry] = active[entry] && (outstanding[entry] == '0)
          && (!data_seen[entry] || (beats[entry] == 2'b11));
    end
    for (int unsigned slot = 0; slot < VICTIMS; slot++) begin
      complete[TRACKERS+slot] = active[TRACKERS+slot] && (outstanding[TRACKERS+slot] == '0)
          && ((data_from[slot] & ~(beat_low[slot] & beat_high[slot])) == '0);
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

  // Record answers
  // A victim is dirty once any answer is, so a clean answer after the dirty
  // one changes nothing.
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (track_start && (track_entry == ENTRY_W'(entry))) begin
        outstanding[entry] <= track_targets;
        data_seen[entry]   <= 1'b0;
        dirty[entry]       <= 1'b0;
      end else if (victim_start && (victim_entry == ENTRY_W'(entry))) begin
        outstanding[entry] <= victim_targets;
        data_seen[entry]   <= 1'b0;
        dirty[entry]       <= 1'b0;
      end else if (response_match && (response_entry == ENTRY_W'(entry))) begin
        outstanding[entry] <= outstanding[entry] & ~response_agent_bit;
        if (response.opcode == RSPI_SNP_DATA) begin
          data_seen[entry] <= 1'b1;
          dirty[entry]     <= dirty[entry] || response.dirty;
        end
      end
    end
  end

  // Record tracker beats
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < TRACKERS; entry++) begin
      if (track_start && (track_index == TRACKER_W'(entry))) begin
        beats[entry]      <= '0;
        home_valid[entry] <= track_home_valid;
        home_agent[entry] <= track_home_agent;
        fwd_valid[entry]  <= track_fwd_valid;
        fwd_target[entry] <= track_fwd_target;
      end else begin
        beats[entry] <= beats_seen[entry];
      end
    end
  end

  // Record victim data answers and beats
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < VICTIMS; slot++) begin
      if (victim_start && (victim_index == VICTIM_W'(slot))) begin
        data_allowed[slot] <= victim_home;
        data_from[slot]    <= '0;
        beat_low[slot]     <= '0;
        beat_high[slot]    <= '0;
        kept_dirty[slot]   <= '0;
      end else begin
        if (response_data && response_victim && (response_slot == VICTIM_W'(slot))) begin
          data_from[slot] <= data_from[slot] | response_agent_bit;
        end
        if (victim_accepted && (beat_slot == VICTIM_W'(slot))) begin
          if (beat_flit.beat) begin
            beat_high[slot] <= beat_high[slot] | beat_agent_bit;
          end else begin
            beat_low[slot] <= beat_low[slot] | beat_agent_bit;
          end
        end
        if (victim_accepted && beat_store && beat_flit.dirty && (beat_slot == VICTIM_W'(slot))) begin
          kept_dirty[slot][beat_flit.beat] <= 1'b1;
          kept_agent[slot][beat_flit.beat] <= beat_agent;
        end
        for (int half = 0; half < 2; half++) begin
          if (response_ack && response_victim && (response_slot == VICTIM_W'(slot))
              && kept_dirty[slot][half] && (kept_agent[slot][half] == response_agent)) begin
            kept_dirty[slot][half] <= 1'b0;
          end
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
      snpdone.lost    <= home_valid[done_index] && !data_seen[ENTRY_W'(done_index)];
    end
  end

  assign retire[TRACKERS-1:0]       = done_valid ? done_grant : '0;

  // Victim completion

  assign victim_complete            = complete[ENTRIES-1:TRACKERS];
  assign victim_data                = data_seen[ENTRIES-1:TRACKERS];
  assign victim_dirty               = dirty[ENTRIES-1:TRACKERS];

  assign retire[ENTRIES-1:TRACKERS] = victim_retire;

endmodule
