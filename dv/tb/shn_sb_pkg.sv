// Salween-HN scoreboard

package shn_sb_pkg;
  import shn_pkg::*;

  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned WORDS_PER_LINE = LINE_BYTES / 8;
  localparam int unsigned HISTORY_DEPTH = 64;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [NUM_CA-1:0] ca_mask_t;

  // Holding pair reported by an agent or the directory
  typedef struct packed {
    logic [AGENT_W-1:0] agent;
    line_t              line;
  } hold_key_t;

  // Version state per line
  line_data_t latest[line_t];
  int unsigned version[line_t];
  int unsigned writer[line_t];
  line_data_t history[line_t][$];

  // Counters
  int unsigned writes_seen;
  int unsigned reads_checked;
  int unsigned mismatches;
  int unsigned stale_reads;

  // Caching-agent holdings and the reference directory cover
  bit ca_holds[hold_key_t];
  bit ca_owns[hold_key_t];

  // Holdings given up since the filter monitor last read the design's filter
  bit dropped_holds[hold_key_t];
  ca_mask_t dir_cover[line_t];
  ca_mask_t dir_may_own[line_t];
  hold_key_t changed[$];
  int unsigned filter_checks;
  int unsigned filter_errors;

  // Mix one 64-bit word
  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Return the memory's initial value of a line
  function automatic line_data_t line_init(line_t line);
    line_data_t data;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      data[word*64+:64] = mix64({line, 3'(word)});
    end
    return data;
  endfunction

  // Return the memory's initial value of a line
  function automatic line_data_t sb_initial_line(line_t line);
    return line_init(line);
  endfunction

  // Return the latest written value of a line
  function automatic line_data_t sb_expected(line_t line);
    if (latest.exists(line)) return latest[line];
    return line_init(line);
  endfunction

  // Return the number of writes applied to a line
  function automatic int unsigned sb_version(line_t line);
    if (version.exists(line)) return version[line];
    return 0;
  endfunction

  // Merge bytes into a line
  function automatic line_data_t merge_bytes(line_data_t base, line_mask_t mask, line_data_t data);
    line_data_t result;
    result = base;
    for (int byte_index = 0; byte_index < LINE_BYTES; byte_index++) begin
      if (mask[byte_index]) result[byte_index*8+:8] = data[byte_index*8+:8];
    end
    return result;
  endfunction

  // Append a new version of a line
  function automatic void sb_write(line_t line, line_mask_t mask, line_data_t data, int agent);
    line_data_t next;
    next = merge_bytes(sb_expected(line), mask, data);
    if (!history.exists(line)) history[line].push_back(sb_expected(line));
    history[line].push_back(next);
    if (history[line].size() > HISTORY_DEPTH) void'(history[line].pop_front());
    latest[line]  = next;
    version[line] = sb_version(line) + 1;
    writer[line]  = agent;
    writes_seen++;
  endfunction

  // Find how many versions back a value lies, or -1
  function automatic int version_age(line_t line, line_data_t data);
    if (!history.exists(line)) return -1;
    for (int age = 0; age < history[line].size(); age++) begin
      if (history[line][history[line].size()-1-age] == data) return age;
    end
    return -1;
  endfunction

  // Report a read that matches no allowed version
  function automatic void report_mismatch(line_t line, line_data_t data, line_data_t expected, int agent);
    int age;
    mismatches++;
    age = version_age(line, data);
    if (age > 0) stale_reads++;
    for (int word = 0; word < WORDS_PER_LINE; word++) begin
      if (data[word*64+:64] !== expected[word*64+:64]) begin
        $display("[%0t] SB MISMATCH agent %0d line 0x%0h version %0d word %0d expected 0x%016h seen 0x%016h (%s)",
                 $time, agent, line, sb_version(line), word, expected[word*64+:64], data[word*64+:64],
                 age > 0 ? $sformatf("stale by %0d versions", age) : "unknown value");
        break;
      end
    end
  endfunction

  // Check a read against the latest version
  function automatic void sb_check_read(line_t line, line_data_t data, int agent);
    reads_checked++;
    if (data !== sb_expected(line)) report_mismatch(line, data, sb_expected(line), agent);
  endfunction

  // Return the version count of a line, to bound a later read
  function automatic int unsigned sb_stamp(line_t line);
    return sb_version(line);
  endfunction

  // Check a read against every version current at or after a stamp
  function automatic void sb_check_read_since(line_t line, line_data_t data, int agent, int unsigned stamp);
    int age;
    int unsigned versions_since;
    reads_checked++;
    if (data === sb_expected(line)) return;

    // Accept an older version that was still current at the stamp
    versions_since = sb_version(line) - stamp;
    age = version_age(line, data);
    if (age > 0 && age <= int'(versions_since)) return;
    if (versions_since >= HISTORY_DEPTH) begin
      $display("[%0t] SB line 0x%0h history too short for stamp %0d", $time, line, stamp);
    end
    report_mismatch(line, data, sb_expected(line), agent);
  endfunction

  // Set the expected value of a line, as after a reset
  function automatic void sb_set_line(line_t line, line_data_t data);
    sb_write(line, '1, data, -1);
    writes_seen--;
  endfunction

  // Return the mismatch count
  function automatic int unsigned sb_mismatch_count();
    return mismatches;
  endfunction

  // Record an agent's holding of a line, and whether it holds it in M, E or O
  function automatic void sb_ca_holds(int agent, line_t line, bit valid, bit owned = 1'b0);
    hold_key_t key;
    key.agent = AGENT_W'(agent);
    key.line  = line;
    if (valid) ca_holds[key] = 1'b1;
    else if (ca_holds.exists(key)) ca_holds.delete(key);
    if (!valid) dropped_holds[key] = 1'b1;
    if (valid && owned) ca_owns[key] = 1'b1;
    else if (ca_owns.exists(key)) ca_owns.delete(key);
    changed.push_back(key);
  endfunction

  // Record the reference directory cover of a line and the CAs that may own it
  function automatic void sb_dir_cover(line_t line, ca_mask_t covered, ca_mask_t may_own = '1);
    ca_mask_t  previous;
    ca_mask_t  previous_own;
    hold_key_t key;
    previous = dir_cover.exists(line) ? dir_cover[line] : '0;
    previous_own = dir_may_own.exists(line) ? dir_may_own[line] : '0;
    if (covered == '0) begin
      if (dir_cover.exists(line)) dir_cover.delete(line);
      if (dir_may_own.exists(line)) dir_may_own.delete(line);
    end else begin
      dir_cover[line]   = covered;
      dir_may_own[line] = may_own;
    end
    previous = previous | (previous_own & ~may_own);

    // Queue the agents that left the covered
    for (int agent = 0; agent < NUM_CA; agent++) begin
      if (previous[agent] && !covered[agent]) begin
        key.agent = AGENT_W'(agent);
        key.line  = line;
        changed.push_back(key);
      end
    end
  endfunction

  // Check one holding against the directory cover
  function automatic void sb_check_holding(hold_key_t key, string cause);
    ca_mask_t covered;
    if (!ca_holds.exists(key)) return;
    filter_checks++;
    covered = dir_cover.exists(key.line) ? dir_cover[key.line] : '0;
    if (!covered[key.agent[CA_W-1:0]] || key.agent >= NUM_CA) begin
      filter_errors++;
      $display("[%0t] FILTER SUPERSET agent %0d holds line 0x%0h, directory lists 0x%04h (%s)", $time, key.agent,
               key.line, covered, cause);
      return;
    end

    // Check that an owning CA is the directory's owner or is being invalidated
    if (ca_owns.exists(key) && dir_may_own.exists(key.line) && !dir_may_own[key.line][key.agent[CA_W-1:0]]) begin
      filter_errors++;
      $display("[%0t] FILTER OWNER agent %0d owns line 0x%0h, directory allows 0x%04h (%s)", $time, key.agent,
               key.line, dir_may_own[key.line], cause);
    end
  endfunction

  // Check the holdings changed since the last call
  function automatic void sb_check_changed();
    bit seen[hold_key_t];
    hold_key_t key;
    while (changed.size() > 0) begin
      key = changed.pop_front();
      if (!seen.exists(key)) sb_check_holding(key, "on change");
      seen[key] = 1'b1;
    end
  endfunction

  // Check every holding
  function automatic void sb_check_all_holdings();
    foreach (ca_holds[key]) sb_check_holding(key, "sweep");
  endfunction

  // Return the scoreboard's error count
  function automatic int unsigned sb_errors();
    return mismatches + filter_errors;
  endfunction

  // Atomic results waiting for their place in a line's order
  typedef struct packed {
    logic [31:0]        id;
    logic [AGENT_W-1:0] agent;
    logic [5:0]         offset;
    amo_op_e            op;
    logic [63:0]        operand;
    logic [63:0]        swap;
    logic [63:0]        old_value;
  } atomic_result_t;

  atomic_result_t atomic_waiting[line_t][$];
  int unsigned atomic_next_id;
  int unsigned atomics_placed;
  int unsigned atomics_waited;

  // Return an atomic's new doubleword
  function automatic logic [63:0] atomic_new_value(atomic_result_t entry);
    case (entry.op)
      AMO_ADD:  return entry.old_value + entry.operand;
      AMO_SMIN: return $signed(entry.old_value) < $signed(entry.operand) ? entry.old_value : entry.operand;
      AMO_SMAX: return $signed(entry.old_value) > $signed(entry.operand) ? entry.old_value : entry.operand;
      AMO_UMIN: return entry.old_value < entry.operand ? entry.old_value : entry.operand;
      AMO_UMAX: return entry.old_value > entry.operand ? entry.old_value : entry.operand;
      AMO_SWAP: return entry.operand;
      default:  return entry.old_value == entry.operand ? entry.swap : entry.old_value;
    endcase
  endfunction

  // Place waiting atomics of a line, each at the point whose value it returned
  function automatic void sb_atomic_place(line_t line);
    bit placed;
    placed = 1'b1;
    while (placed) begin
      line_data_t current;
      atomic_result_t entry;
      int pick;
      if (!atomic_waiting.exists(line)) return;
      current = sb_expected(line);
      pick = -1;

      // Take one that leaves the value unchanged first, because it can never take another one's place
      for (int index = 0; index < atomic_waiting[line].size(); index++) begin
        entry = atomic_waiting[line][index];
        if (entry.old_value == current[entry.offset*8+:64]) begin
          if (pick < 0) pick = index;
          if (atomic_new_value(entry) == entry.old_value) begin
            pick = index;
            break;
          end
        end
      end
      placed = pick >= 0;
      if (placed) begin
        entry = atomic_waiting[line][pick];
        current[entry.offset*8+:64] = atomic_new_value(entry);
        sb_write(line, 64'hff << entry.offset, current, int'(entry.agent));
        atomics_placed++;
        atomic_waiting[line].delete(pick);
        if (atomic_waiting[line].size() == 0) atomic_waiting.delete(line);
      end
    end
  endfunction

  // Return whether an atomic still waits for its place, after placing what can be placed
  function automatic bit sb_atomic_waiting(line_t line, int unsigned id);
    sb_atomic_place(line);
    if (!atomic_waiting.exists(line)) return 1'b0;
    foreach (atomic_waiting[line][index]) begin
      if (atomic_waiting[line][index].id == id) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Record an atomic's old value and return its id
  function automatic int unsigned sb_atomic_result(line_t line, int unsigned offset, amo_op_e op, logic [63:0] operand,
                                                   logic [63:0] swap, logic [63:0] old_value, int agent);
    atomic_result_t entry;
    entry.id = atomic_next_id++;
    entry.agent = AGENT_W'(agent);
    entry.offset = 6'(offset);
    entry.op = op;
    entry.operand = operand;
    entry.swap = swap;
    entry.old_value = old_value;
    atomic_waiting[line].push_back(entry);
    if (sb_atomic_waiting(line, entry.id)) atomics_waited++;
    return entry.id;
  endfunction

  // Forget a waiting atomic
  function automatic void sb_atomic_drop(line_t line, int unsigned id);
    if (!atomic_waiting.exists(line)) return;
    for (int index = 0; index < atomic_waiting[line].size(); index++) begin
      if (atomic_waiting[line][index].id == id) begin
        atomic_waiting[line].delete(index);
        break;
      end
    end
    if (atomic_waiting[line].size() == 0) atomic_waiting.delete(line);
  endfunction

  // Forget all state
  function automatic void sb_clear();
    latest.delete();
    version.delete();
    writer.delete();
    history.delete();
    ca_holds.delete();
    dir_cover.delete();
    ca_owns.delete();
    dir_may_own.delete();
    changed.delete();
    atomic_waiting.delete();
    atomics_placed = 0;
    atomics_waited = 0;
    writes_seen = 0;
    reads_checked = 0;
    mismatches = 0;
    stale_reads = 0;
    filter_checks = 0;
    filter_errors = 0;
  endfunction

  // Print the totals
  function automatic void sb_report();
    $display("SB writes %0d reads checked %0d mismatches %0d (stale %0d) filter checks %0d filter errors %0d",
             writes_seen, reads_checked, mismatches, stale_reads, filter_checks, filter_errors);
    if (atomics_placed != 0)
      $display("SB atomics placed %0d, %0d of them after waiting", atomics_placed, atomics_waited);

    // An atomic still waiting at the end returned a value that no point of its line's order holds
    foreach (atomic_waiting[line]) begin
      foreach (atomic_waiting[line][index]) begin
        mismatches++;
        $display("SB ATOMIC agent %0d line 0x%0h offset %0d returned 0x%016h, which no point of the line's order holds",
                 atomic_waiting[line][index].agent, line, atomic_waiting[line][index].offset,
                 atomic_waiting[line][index].old_value);
      end
    end
  endfunction

endpackage
