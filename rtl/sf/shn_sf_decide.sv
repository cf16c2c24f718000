// Filter transition table

module shn_sf_decide
  import shn_pkg::*;
(
    // Lookup
    input req_op_e                 opcode,
    input logic      [AGENT_W-1:0] agent,
    input logic      [ PART_W-1:0] part,
    input logic                    hit,
    input sf_state_t               state,

    // Pool vector of a full-map entry
    input logic [     NUM_CA-1:0] vector,
    input logic                   pool_err,
    input logic                   alloc_ok,
    input logic [FMP_INDEX_W-1:0] alloc_index,

    // Tracker action
    output act_kind_e kind,
    output grant_e    grant,
    output logic      fwd_unique,
    output logic      memory_data,

    // Snoops
    output logic                 snooped,
    output logic    [NUM_CA-1:0] inv_mask,
    output logic    [NUM_CA-1:0] home_mask,
    output logic                 fwd_valid,
    output snp_op_e              fwd_op,
    output logic    [  CA_W-1:0] fwd_target,

    // Entry after the lookup
    output logic      entry_valid,
    output sf_state_t entry_state,
    output logic      touch,

    // Pool updates
    output logic              want_alloc,
    output logic              vector_write,
    output logic [NUM_CA-1:0] vector_data,
    output logic              vector_release
);

  logic                 requester_ca;
  logic    [NUM_CA-1:0] requester_bit;
  logic    [NUM_CA-1:0] owner_bit;
  logic                 broadcast;
  logic    [NUM_CA-1:0] sharers;
  logic    [NUM_CA-1:0] listed;
  logic                 is_owner;
  logic                 is_listed;
  logic                 as_unique;
  logic                 allocate;
  logic                 invalidate;
  logic                 empties;
  sf_ptr_t              new_owner;
  logic    [NUM_CA-1:0] new_sharers;
  logic                 new_broadcast;
  logic                 many_sharers;
  sf_ptr_t              low_pointer;
  sf_ptr_t              high_pointer;
  logic    [NUM_CA-1:0] pointer_sharers;
  logic                 pointer_kept;
  logic                 reads_early;
  logic                 entry_kept;

  // Classify the requester against the entry
  assign requester_ca  = agent < AGENT_W'(NUM_CA);
  assign requester_bit = requester_ca ? NUM_CA'(1) << agent[CA_W-1:0] : '0;
  assign owner_bit     = (hit && state.owner.valid) ? NUM_CA'(1) << state.owner.ca : '0;
  assign broadcast     = hit && (state.mode == MODE_BCAST || (state.mode == MODE_MAP && pool_err));

  always_comb begin
    sharers = '0;
    if (hit && state.mode == MODE_PTR) begin
      for (int unsigned pointer = 0; pointer < 2; pointer++) begin
        if (state.payload[pointer*(CA_W+1)+CA_W]) begin
          sharers[state.payload[pointer*(CA_W+1)+:CA_W]] = 1'b1;
        end
      end
    end else if (hit && state.mode == MODE_MAP && !pool_err) begin
      sharers = vector;
    end
    sharers &= ~owner_bit;
  end

  assign listed    = sharers | owner_bit;
  assign is_owner  = (owner_bit & requester_bit) != '0;
  assign is_listed = (listed & requester_bit) != '0;
  assign as_unique = opcode == REQ_RD_UNIQUE || (opcode == REQ_UPGRADE && !is_listed);

  // Decide the action
  always_comb begin
    kind        = ACT_STALE;
    grant       = ST_I;
    fwd_unique  = 1'b0;
    memory_data = 1'b0;
    inv_mask    = '0;
    home_mask   = '0;
    fwd_valid   = 1'b0;
    fwd_op      = SNP_FWD_SHARED;
    fwd_target  = state.owner.ca;
    allocate    = 1'b0;
    invalidate  = 1'b0;
    empties     = 1'b0;
    new_owner   = hit ? state.owner : '0;
    new_sharers = sharers;

    case (opcode)
      REQ_RD_SHARED: begin
        if (!hit) begin
          kind        = ACT_READ_MEM;
          grant       = ST_E;
          memory_data = 1'b1;
          allocate    = 1'b1;
        end else if (state.owner.valid && !is_owner) begin
          kind      = ACT_READ_FWD;
          grant     = ST_S;
          fwd_valid = 1'b1;
          fwd_op    = SNP_FWD_SHARED;
        end else begin
          kind        = ACT_READ_MEM;
          grant       = ST_S;
          memory_data = 1'b1;
        end
        new_sharers = (sharers | requester_bit) & ~owner_bit;
      end

      REQ_RD_UNIQUE, REQ_UPGRADE: begin
        empties    = 1'b1;
        if (as_unique) begin
          inv_mask = (broadcast ? '1 : listed) & ~requester_bit & ~owner_bit;
          if (!hit) begin
            kind        = ACT_READ_MEM;
            grant       = ST_E;
            memory_data = 1'b1;
            allocate    = 1'b1;
          end else if (state.owner.valid && !is_owner && opcode == REQ_UPGRADE && broadcast) begin
            // Answer with home data, never a forward
            // The requester may still hold S, and a completion could overtake forwarded beats.
            kind      = ACT_READ_MEM;
            grant     = ST_M;
            inv_mask  = ~requester_bit & ~owner_bit;
            home_mask = owner_bit;
          end else if (state.owner.valid && !is_owner) begin
            kind       = ACT_READ_FWD;
            grant      = ST_M;
            fwd_unique = 1'b1;
            fwd_valid  = 1'b1;
            fwd_op     = SNP_FWD_UNIQUE;
          end else begin
            kind        = ACT_READ_MEM;
            grant       = ST_E;
            memory_data = 1'b1;
          end
        end else begin
          kind     = ACT_UPGRADE;
          grant    = state.owner.valid ? ST_M : ST_E;
          inv_mask = (broadcast ? '1 : listed) & ~requester_bit;
        end
        new_owner.valid = 1'b1;
        new_owner.ca    = agent[CA_W-1:0];
        new_sharers     = '0;
      end

      REQ_WRITE_BACK: begin
        if (is_owner) begin
          kind            = ACT_WRITE_BACK;
          new_owner.valid = 1'b0;
        end else begin
          kind = ACT_STALE;
        end
      end

      REQ_EVICT: begin
        kind        = ACT_EVICT;
        new_sharers = sharers & ~requester_bit;
        if (is_owner) begin
          new_owner.valid = 1'b0;
        end
      end

      REQ_RD_ONCE: begin
        if (hit && state.owner.valid) begin
          kind      = ACT_READ_FWD;
          fwd_valid = 1'b1;
          fwd_op    = SNP_FWD_ONCE;
        end else begin
          kind        = ACT_READ_MEM;
          memory_data = 1'b1;
        end
      end

      REQ_WR_FULL: begin
        kind       = ACT_WRITE;
        invalidate = 1'b1;
        inv_mask   = broadcast ? '1 : listed;
      end

      REQ_WR_PARTIAL, REQ_ATOMIC: begin
        kind        = (opcode == REQ_ATOMIC) ? ACT_ATOMIC : ACT_WRITE;
        invalidate  = 1'b1;
        memory_data = !(hit && state.owner.valid);
        home_mask   = owner_bit;
        inv_mask    = (broadcast ? '1 : sharers) & ~owner_bit;
      end

      default: begin
        kind = ACT_STALE;
      end
    endcase

    if (!hit) begin
      inv_mask  = '0;
      home_mask = '0;
    end
    if (allocate) begin
      new_owner.valid = 1'b1;
      new_owner.ca    = agent[CA_W-1:0];
      new_sharers     = '0;
    end
  end

  assign snooped = fwd_valid || inv_mask != '0 || home_mask != '0;

  // Pick the pointers of a short sharer set
  always_comb begin
    low_pointer  = '0;
    high_pointer = '0;
    for (int way = NUM_CA - 1; way >= 0; way--) begin
      if (new_sharers[way]) begin
        low_pointer.valid = 1'b1;
        low_pointer.ca    = CA_W'(way);
      end
    end
    for (int way = 0; way < NUM_CA; way++) begin
      if (new_sharers[way] && CA_W'(way) != low_pointer.ca) begin
        high_pointer.valid = 1'b1;
        high_pointer.ca    = CA_W'(way);
      end
    end
  end

  // Keep a pointer entry that still lists a holder
  // Found from the state word alone, so the pool vector stays off the HP3 bypass path. A map
  // entry has three or more sharers and a broadcast entry only empties on a unique request.
  always_comb begin
    pointer_sharers = '0;
    for (int unsigned pointer = 0; pointer < 2; pointer++) begin
      if (state.payload[pointer*(CA_W+1)+CA_W]) begin
        pointer_sharers[state.payload[pointer*(CA_W+1)+:CA_W]] = 1'b1;
      end
    end
    pointer_sharers &= ~owner_bit;
    case (opcode)
      REQ_EVICT:
      pointer_kept = (pointer_sharers & ~requester_bit) != '0 || (owner_bit != '0 && !is_owner);
      REQ_WRITE_BACK: pointer_kept = !is_owner || pointer_sharers != '0;
      default: pointer_kept = 1'b1;
    endcase
  end

  assign many_sharers  = $countones(new_sharers) > 2;
  assign new_broadcast = broadcast && !empties && !invalidate;

  // Keep the entry's presence off the pool vector
  // The opcode decode is repeated here because allocate and invalidate above sit behind the
  // vector's sharer compare, which would put the pool read on the HP3 bypass path.
  assign reads_early = opcode == REQ_RD_SHARED || opcode == REQ_RD_UNIQUE || opcode == REQ_UPGRADE;
  assign entry_kept = !(opcode == REQ_WR_FULL || opcode == REQ_WR_PARTIAL || opcode == REQ_ATOMIC)
                   && ((!hit && reads_early)
                       || (hit && (state.mode != MODE_PTR || pointer_kept)));

  // Build the new entry
  // A third sharer takes a pool vector; with none left the entry becomes broadcast.
  always_comb begin
    entry_state = '0;
    entry_state.owner = new_owner;
    entry_state.part = hit ? state.part : part;
    entry_valid = entry_kept;
    want_alloc = 1'b0;
    vector_write = 1'b0;
    vector_data = new_sharers;
    if (new_broadcast) begin
      entry_state.mode = MODE_BCAST;
    end else if (!many_sharers) begin
      entry_state.mode    = MODE_PTR;
      entry_state.payload = {high_pointer, low_pointer};
    end else if (hit && state.mode == MODE_MAP) begin
      entry_state.mode    = MODE_MAP;
      entry_state.payload = state.payload;
      vector_write        = entry_valid;
    end else begin
      want_alloc = entry_valid;
      if (alloc_ok) begin
        entry_state.mode    = MODE_MAP;
        entry_state.payload = 10'(alloc_index);
        vector_write        = entry_valid;
      end else begin
        entry_state.mode = MODE_BCAST;
      end
    end
    vector_release = hit && state.mode == MODE_MAP
                  && (pool_err || !entry_valid || entry_state.mode != MODE_MAP);
    touch = reads_early && entry_kept;
  end

endmodule
