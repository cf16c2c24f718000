// Filter transition table assertions

module shn_sf_decide_checker
  import shn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    valid,
    input req_op_e                 opcode,
    input logic      [AGENT_W-1:0] agent,
    input logic      [ PART_W-1:0] part,
    input logic                    install,
    input logic                    hit,
    // The partition of an entry plays no part in its holders.
    /* verilator lint_off UNUSEDSIGNAL */
    input sf_state_t               state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [ NUM_CA-1:0] vector,
    input logic                    pool_err,
    input act_kind_e               kind,
    input grant_e                  grant,
    input logic                    memory_data,
    input logic      [ NUM_CA-1:0] inv_mask,
    input logic      [ NUM_CA-1:0] home_mask,
    input logic                    fwd_valid,
    input snp_op_e                 fwd_op,
    input logic      [   CA_W-1:0] fwd_target,
    input logic                    entry_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input sf_state_t               entry_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                    want_alloc,
    input logic                    vector_write,
    input logic      [ NUM_CA-1:0] vector_data
);

  logic              requester_ca;
  logic [NUM_CA-1:0] requester_bit;
  logic [NUM_CA-1:0] old_owner_bit;
  logic [NUM_CA-1:0] new_owner_bit;
  logic [NUM_CA-1:0] old_listed;
  logic [NUM_CA-1:0] new_listed;
  logic [NUM_CA-1:0] held_before;
  logic [NUM_CA-1:0] removed;
  logic [NUM_CA-1:0] leaving;
  logic [NUM_CA-1:0] joining;
  logic [NUM_CA-1:0] held_after;
  logic              exclusive;
  logic              opcode_legal;
  logic              owner_named;
  logic              superset;
  logic              exclusive_alone;
  logic              owner_single;
  logic              map_written;
  logic              install_legal;
  logic              install_entry;

  // List the holders that the pointers of a state word name
  function automatic logic [NUM_CA-1:0] pointer_set(input logic [2*(CA_W+1)-1:0] payload);
    logic [NUM_CA-1:0] result;
    result = '0;
    for (int unsigned pointer = 0; pointer < 2; pointer++) begin
      if (payload[pointer*(CA_W+1)+CA_W]) begin
        result[payload[pointer*(CA_W+1)+:CA_W]] = 1'b1;
      end
    end
    return result;
  endfunction

  // Classify the requester
  assign requester_ca  = agent < AGENT_W'(NUM_CA);
  assign requester_bit = requester_ca ? NUM_CA'(1) << agent[CA_W-1:0] : '0;
  assign exclusive     = grant == ST_E || grant == ST_M;

  // Accept the opcodes that ingress lets through, each from its kind of agent
  always_comb begin
    case (opcode)
      REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT:
      opcode_legal = requester_ca;
      REQ_RD_ONCE, REQ_WR_FULL, REQ_WR_PARTIAL:
      opcode_legal = !requester_ca && agent < AGENT_W'(NUM_AGENTS);
      REQ_ATOMIC: opcode_legal = agent < AGENT_W'(NUM_AGENTS);
      default: opcode_legal = 1'b0;
    endcase
  end

  // List the holders before the lookup
  // A broadcast entry, or a map entry whose vector was lost, may be held by every CA.
  always_comb begin
    old_owner_bit = (hit && state.owner.valid) ? NUM_CA'(1) << state.owner.ca : '0;
    old_listed    = '0;
    if (state.mode == MODE_PTR) begin
      old_listed = pointer_set(state.payload);
    end else if (state.mode == MODE_MAP && !pool_err) begin
      old_listed = vector;
    end
    held_before = '0;
    if (hit) begin
      held_before = (state.mode == MODE_BCAST || (state.mode == MODE_MAP && pool_err)) ? '1
             : old_listed | old_owner_bit;
    end
  end

  // List the holders that the snoops remove, leave on their own or join
  always_comb begin
    removed = inv_mask | home_mask;
    if (fwd_valid && fwd_op == SNP_FWD_UNIQUE) begin
      removed[fwd_target] = 1'b1;
    end
    leaving = (opcode == REQ_WRITE_BACK || opcode == REQ_EVICT) ? requester_bit : '0;
    joining = (grant != ST_I) ? requester_bit : '0;
  end

  // List the holders that the written entry names
  always_comb begin
    new_owner_bit = entry_state.owner.valid ? NUM_CA'(1) << entry_state.owner.ca : '0;
    new_listed    = '0;
    if (entry_state.mode == MODE_PTR) begin
      new_listed = pointer_set(entry_state.payload);
    end else if (entry_state.mode == MODE_MAP) begin
      new_listed = vector_data;
    end
    held_after = '0;
    if (entry_valid) begin
      held_after = (entry_state.mode == MODE_BCAST) ? '1 : new_listed | new_owner_bit;
    end
  end

  // Compare the holders before and after
  always_comb begin
    superset = (((held_before & ~removed & ~leaving) | joining) & ~held_after) == '0;
    exclusive_alone = !exclusive
                   || (requester_ca && entry_valid && entry_state.mode != MODE_BCAST
                       && held_after == requester_bit && (held_before & ~requester_bit & ~removed) == '0);
    owner_named = !entry_valid || !entry_state.owner.valid
               || (exclusive && new_owner_bit == requester_bit)
               || (!exclusive && new_owner_bit == old_owner_bit && (old_owner_bit & (removed | leaving)) == '0);
    owner_single = !entry_valid || entry_state.mode == MODE_BCAST
                || (new_listed & new_owner_bit) == '0;
    map_written = !entry_valid || entry_state.mode != MODE_MAP || vector_write;
  end

  // Check an install against the entry it writes
  // An install is a read unique miss of the target, and only an install gives ACT_INSTALL.
  always_comb begin
    install_legal = !install || (opcode == REQ_RD_UNIQUE && !hit);
    install_entry = install == (kind == ACT_INSTALL) && kind != ACT_CANCEL;
    if (install) begin
      install_entry = install_entry && grant == ST_M && !memory_data && removed == '0 && !fwd_valid
                   && entry_valid && entry_state.mode == MODE_PTR && entry_state.owner.valid
                   && new_owner_bit == requester_bit && pointer_set(entry_state.payload) == '0
                   && entry_state.part == part && !want_alloc && !vector_write;
    end
  end

  // Meet only the lookups that the pipeline can send
  // These are the input rules of the proof, asserted here and assumed in its harness.
  a_opcode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || opcode_legal)
  else $error("shn_sf_decide met an opcode that ingress drops");

  a_install_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || install_legal)
  else $error("shn_sf_decide met an install that is not a read unique miss");

  a_hit_not_poisoned :
  assert property (@(posedge clk) disable iff (!rst_n) !(valid && hit) || state.mode != MODE_POISON)
  else $error("shn_sf_decide met a hit on a poisoned way");

  // Keep every holder that no snoop removes, and add the requester
  a_superset :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || superset)
  else $error("shn_sf_decide wrote an entry that misses a holder");

  // Leave an exclusive grant as the line's only holder
  a_exclusive_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || exclusive_alone)
  else $error("shn_sf_decide granted E or M beside another holder");

  // Name as owner only the requester granted E or M, or the old owner that kept its copy
  a_owner_named :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || owner_named)
  else $error("shn_sf_decide named a second owner");

  // Never list the owner as a sharer too
  a_owner_single :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || owner_single)
  else $error("shn_sf_decide listed the owner among the sharers");

  // Install the target alone in a pointer entry, with no snoop, read or vector
  a_install_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || install_entry)
  else $error("shn_sf_decide wrote a wrong install entry");

  // Write the vector of every map entry
  a_map_written :
  assert property (@(posedge clk) disable iff (!rst_n) !valid || map_written)
  else $error("shn_sf_decide left a map entry without its vector");

endmodule
