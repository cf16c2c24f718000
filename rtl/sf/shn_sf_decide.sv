// Filter transition table

module shn_sf_decide
  import shn_pkg::*;
(
    // Lookup
    input req_op_e                 opcode,
    input logic      [AGENT_W-1:0] agent,
    input logic      [ PART_W-1:0] part,
    input logic                    install,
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

  logic                   requester_ca;
  logic      [NUM_CA-1:0] requester_bit;
  logic      [NUM_CA-1:0] owner_bit;
  logic                   broadcast;
  logic                   map_entry;
  logic      [NUM_CA-1:0] map_sharers;
  logic      [NUM_CA-1:0] pointer_list;
  logic      [NUM_CA-1:0] sharers;
  logic      [NUM_CA-1:0] listed;
  logic                   is_owner;
  logic                   is_listed;
  logic                   as_unique;
  logic                   allocate;
  logic                   invalidate;
  logic                   empties;
  logic                   keeps_broadcast;
  sf_ptr_t                new_owner;
  logic      [NUM_CA-1:0] pointer_next;
  logic      [NUM_CA-1:0] map_next;
  logic                   pointer_many;
  logic                   map_many;
  logic      [NUM_CA-1:0] pointer_sharers;
  logic                   pointer_kept;
  logic                   reads_early;
  logic                   entry_kept;
  sf_state_t              base_state;
  sf_state_t              pointer_state;
  sf_state_t              map_state;
  logic                   pointer_alloc;
  logic                   pointer_vector_write;

  // OR each bit with every bit below it, in log2 levels
  function automatic logic [NUM_CA-1:0] or_below(input logic [NUM_CA-1:0] bits);
    logic [NUM_CA-1:0] result;
    result = bits;
    for (int unsigned span = 1; span < NUM_CA; span = span * 2) begin
      result = result | (result << span);
    end
    return result;
  endfunction

  // OR each bit with every bit above it, in log2 levels
  function automatic logic [NUM_CA-1:0] or_above(input logic [NUM_CA-1:0] bits);
    logic [NUM_CA-1:0] result;
    result = bits;
    for (int unsigned span = 1; span < NUM_CA; span = span * 2) begin
      result = result | (result >> span);
    end
    return result;
  endfunction

  // Mark the agents whose number has a given bit set
  function automatic logic [NUM_CA-1:0] ca_bit_mask(input int unsigned bit_index);
    logic [NUM_CA-1:0] mask;
    for (int unsigned agent_index = 0; agent_index < NUM_CA; agent_index++) begin
      mask[agent_index] = ((agent_index >> bit_index) & 1) != 0;
    end
    return mask;
  endfunction

  // Encode a one-hot agent vector
  function automatic logic [CA_W-1:0] encode_ca(input logic [NUM_CA-1:0] onehot);
    logic [CA_W-1:0] ca;
    for (int unsigned bit_index = 0; bit_index < CA_W; bit_index++) begin
      ca[bit_index] = |(onehot & ca_bit_mask(bit_index));
    end
    return ca;
  endfunction

  // Lowest holder of a sharer vector
  function automatic logic [NUM_CA-1:0] lowest_of(input logic [NUM_CA-1:0] bits);
    return bits & ~(or_below(bits) << 1);
  endfunction

  // Highest holder of a sharer vector
  function automatic logic [NUM_CA-1:0] highest_of(input logic [NUM_CA-1:0] bits);
    return bits & ~(or_above(bits) >> 1);
  endfunction

  // Tell a vector of three or more holders
  // Without its lowest and highest holder such a vector is not empty.
  function automatic logic more_than_two(input logic [NUM_CA-1:0] bits);
    return (bits & ~lowest_of(bits) & ~highest_of(bits)) != '0;
  endfunction

  // Name up to two holders by pointers, the lowest one in the low pointer
  function automatic logic [2*$bits(sf_ptr_t)-1:0] pointers_of(input logic [NUM_CA-1:0] bits);
    sf_ptr_t low;
    sf_ptr_t high;
    low.valid  = bits != '0;
    low.ca     = encode_ca(lowest_of(bits));
    high.valid = (bits & ~lowest_of(bits)) != '0;
    high.ca    = high.valid ? encode_ca(highest_of(bits)) : '0;
    return {high, low};
  endfunction

  // Sharers after the lookup
  function automatic logic [NUM_CA-1:0] next_sharers(
      input req_op_e lookup_opcode, input logic lookup_hit, input logic [NUM_CA-1:0] current,
      input logic [NUM_CA-1:0] requester, input logic [NUM_CA-1:0] owner);
    case (lookup_opcode)
      REQ_RD_SHARED: return lookup_hit ? (current | requester) & ~owner : '0;
      REQ_RD_UNIQUE, REQ_UPGRADE: return '0;
      REQ_EVICT: return current & ~requester;
      default: return current;
    endcase
  endfunction

  // Classify the requester against the entry
  assign requester_ca  = agent < AGENT_W'(NUM_CA);
  assign requester_bit = requester_ca ? NUM_CA'(1) << agent[CA_W-1:0] : '0;
  assign owner_bit     = (hit && state.owner.valid) ? NUM_CA'(1) << state.owner.ca : '0;
  assign broadcast     = hit && (state.mode == MODE_BCAST || (state.mode == MODE_MAP && pool_err));

  // Keep the pool vector apart from the pointer sharers
  // A full-map hit takes its sharers from the pool read late in HP4, so the entries built from
  // each source are formed side by side and chosen by the mode alone.
  assign map_entry     = hit && state.mode == MODE_MAP;
  assign map_sharers   = pool_err ? '0 : vector & ~owner_bit;
  assign pointer_list  = (hit && state.mode == MODE_PTR) ? pointer_sharers : '0;
  assign sharers       = map_entry ? map_sharers : pointer_list;

  assign listed        = sharers | owner_bit;
  assign is_owner      = (owner_bit & requester_bit) != '0;
  assign is_listed     = (listed & requester_bit) != '0;
  assign as_unique     = opcode == REQ_RD_UNIQUE || (opcode == REQ_UPGRADE && !is_listed);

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
      end

      REQ_RD_UNIQUE, REQ_UPGRADE: begin
        empties = 1'b1;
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
        kind = ACT_EVICT;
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

    // Install a taken stash as a read unique miss
    // The line already waits in the data buffer, so nothing is read from memory.
    if (install) begin
      kind        = ACT_INSTALL;
      grant       = ST_M;
      memory_data = 1'b0;
    end

    if (!hit) begin
      inv_mask  = '0;
      home_mask = '0;
    end
    if (allocate) begin
      new_owner.valid = 1'b1;
      new_owner.ca    = agent[CA_W-1:0];
    end
  end

  assign snooped = fwd_valid || inv_mask != '0 || home_mask != '0;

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

  // Keep the entry's presence off the pool vector
  // The opcode decode is repeated here because allocate and invalidate above sit behind the
  // vector's sharer compare, which would put the pool read on the HP3 bypass path.
  assign reads_early = opcode == REQ_RD_SHARED || opcode == REQ_RD_UNIQUE || opcode == REQ_UPGRADE;
  assign entry_kept = !(opcode == REQ_WR_FULL || opcode == REQ_WR_PARTIAL || opcode == REQ_ATOMIC)
                   && ((!hit && reads_early)
                       || (hit && (state.mode != MODE_PTR || pointer_kept)));
  assign keeps_broadcast = !empties && !invalidate;

  // Find the sharers after the lookup from each source
  assign pointer_next = next_sharers(opcode, hit, pointer_list, requester_bit, owner_bit);
  assign map_next = next_sharers(opcode, hit, map_sharers, requester_bit, owner_bit);
  assign pointer_many = more_than_two(pointer_next);
  assign map_many = more_than_two(map_next);

  // Build the new entry of a pointer, broadcast or missing entry
  // A third sharer takes a pool vector; with none left the entry becomes broadcast.
  always_comb begin
    base_state           = '0;
    base_state.owner     = new_owner;
    base_state.part      = hit ? state.part : part;

    pointer_state        = base_state;
    pointer_alloc        = 1'b0;
    pointer_vector_write = 1'b0;
    if (hit && state.mode == MODE_BCAST && keeps_broadcast) begin
      pointer_state.mode = MODE_BCAST;
    end else if (!pointer_many) begin
      pointer_state.mode    = MODE_PTR;
      pointer_state.payload = pointers_of(pointer_next);
    end else begin
      pointer_alloc = entry_kept;
      if (alloc_ok) begin
        pointer_state.mode    = MODE_MAP;
        pointer_state.payload = 10'(alloc_index);
        pointer_vector_write  = entry_kept;
      end else begin
        pointer_state.mode = MODE_BCAST;
      end
    end
  end

  // Build the new entry of a full-map hit
  // An uncorrectable vector turns the entry to broadcast.
  always_comb begin
    map_state = base_state;
    if (pool_err && keeps_broadcast) begin
      map_state.mode = MODE_BCAST;
    end else if (!map_many) begin
      map_state.mode    = MODE_PTR;
      map_state.payload = pointers_of(map_next);
    end else begin
      map_state.mode    = MODE_MAP;
      map_state.payload = state.payload;
    end
  end

  // Choose the entry by the mode read
  assign entry_valid = entry_kept;
  assign entry_state = map_entry ? map_state : pointer_state;
  assign want_alloc = !map_entry && pointer_alloc;
  assign vector_write   = map_entry ? entry_kept && !(pool_err && keeps_broadcast) && map_many
                                    : pointer_vector_write;
  assign vector_data = map_entry ? map_next : pointer_next;
  assign vector_release = map_entry && (pool_err || !entry_kept || !map_many);
  assign touch = reads_early && entry_kept;

endmodule
