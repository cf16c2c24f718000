// Snoop filter unit testbench

module tb_sf;
  import shn_pkg::*;

  localparam int SETS = 16;
  localparam int SET_BITS = 4;
  localparam int VECTORS = 8;
  localparam int LINES = 48;
  localparam int USED_SETS = 6;
  localparam int NO_LINE = -1;
  localparam int POISONED = -2;
  localparam int FOREVER = 1 << 30;

  // Agent states in the reference
  localparam int I = 0;
  localparam int S = 1;
  localparam int E = 2;
  localparam int M = 3;
  localparam int O = 4;

  // Row layout at 16 sets
  localparam int TAG_CODE_W = 48;
  localparam int STATE_CODE_W = 25;
  localparam int WAY_CODE_W = TAG_CODE_W + STATE_CODE_W;
  localparam int ROW_CODE_W = SF_WAYS * WAY_CODE_W + PLRU_W + TAG_CODE_W + STATE_CODE_W;
  localparam int XOR_LSB = SF_WAYS * WAY_CODE_W + PLRU_W;

  int unsigned seed;
  int trace_line;
  int unsigned cycles_random;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [5:0] sf_events;
  logic [1:0] fmp_events;

  shn_look_if look ();
  shn_busy_if busy ();
  shn_act_if act ();
  shn_snpjob_if snpjob ();
  shn_vic_if vic ();
  shn_mrd_if mrd ();
  shn_fmp_if fmp ();

  // Maintenance runs only the poisoned-way clear in this test
  maint_t                                maint;
  sf_status_t                            sf_status;
  err_event_t                            sf_context;
  logic       [NUM_PARTS-1:0][FMP_INDEX_W:0] pool_held;

  shn_sf #(
      .SETS(SETS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .look      (look),
      .busy      (busy),
      .act       (act),
      .snpjob    (snpjob),
      .vic       (vic),
      .mrd       (mrd),
      .fmp        (fmp),
      .err_events (sf_events),
      .err_context(sf_context),
      .maint      (maint),
      .status     (sf_status)
  );

  shn_fmp #(
      .VECTORS(VECTORS)
  ) u_fmp (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .fmp       (fmp),
      .err_events(fmp_events),
      .held      (pool_held)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Line pool
  logic [LINE_W-1:0] line_addr[LINES];
  int line_set[LINES];

  // Reference filter and agent states
  int st[LINES][NUM_CA];
  bit in_f[LINES];
  int way_of[LINES];
  int part_of[LINES];
  bit bcast[LINES];
  bit mapped[LINES];
  int vidx[LINES];
  bit vcorrupt[LINES];
  bit state_lost[LINES];
  bit tag_lost[LINES];
  bit xor_lost[SETS];
  int way_line[SETS][SF_WAYS];

  // Age bits of every set, as the filter replacement rules give them
  bit age[SETS][PLRU_W];
  int plru_victims;

  // Pool reference
  int pool_free;
  int part_count[NUM_PARTS];

  // Transactions, trk = line index
  bit active[LINES];
  int last_accept[LINES];
  int rec_start[LINES];
  int rec_end[LINES];
  int end_at[LINES];
  bit rec_valid[LINES];
  int rec_set[LINES];
  int rec_way[LINES];
  int pend_rec[$];

  // Replays waiting to re-enter
  bit wait_replay[LINES];
  int replay_at[LINES];
  int replay_vic_of[LINES];
  look_t replay_look[LINES];

  // Lookups in flight
  typedef struct {
    look_t look;
    int    accepted;
    bit    ahead;
    bit    ahead_sweep;
    int    ahead_vic;
  } flight_t;
  flight_t flight[$];

  // Victim buffer model
  bit vic_used[NUM_VIC];
  int vic_line[NUM_VIC];
  int vic_done_at[NUM_VIC];
  int avail_hold;

  // Set reservations, the one held and the one before it
  // A reservation binds lookups whose HP3 stage came after it was taken and before it ended.
  typedef struct {
    bit valid;
    int trk;
    int set;
    int way;
    bit known;
    int take_at;
    int end_at;
  } resv_t;
  resv_t resv[2];

  // Lookups refused the reservation, oldest first
  int refused[$];

  // Presentation
  bit presenting;
  look_t present;

  int cycle;
  int errors;
  int acts;
  int replays;
  int victims;
  int error_victims;
  int lost_state_releases;
  int sweeps;
  int forwards;
  int broadcasts_seen;
  int pool_allocs;
  int pool_fails;
  bit traffic_on;
  bit only_hits;
  bit running;
  bit clearing;
  bit new_traffic;
  int forced[$];
  int event_error_victims;
  int event_corrected;
  int event_tag_rebuilt;
  int event_pool_errors;
  int pool_errors;
  int injected_single;
  int order[$];
  int position;
  int measured;
  int first_measured;
  int last_measured;

  // Stash checks and install outcomes
  int stash_go_count;
  int stash_refused[4];
  int stash_behind_ordinary;
  int stash_behind_error;
  int installs;
  int install_victims;
  int install_no_victim;
  int cancel_busy;
  int cancel_reserved;
  int cancel_error;
  int cancel_poison;

  // Row errors logged for one watched set
  typedef struct {
    int code;
    int way;
    logic [LINE_W-1:0] line;
  } row_log_t;
  int watch_set = -1;
  row_log_t watch_log[$];

  // Directed lookups and held trackers
  look_t directed[$];
  bit long_hold;
  bit avail_steady;

  // Misses served in I because every masked way of their set is poisoned
  int uncached_reads;
  act_kind_e last_kind[LINES];
  grant_e last_grant[LINES];
  bit last_record[LINES];
  bit last_victim[LINES];

  // Answer the busy query from the tracker records
  always_comb begin
    busy.busy = '0;
    for (int line = 0; line < LINES; line++) begin
      if (rec_valid[line] && rec_set[line] == int'(busy.query_set)) begin
        busy.busy[rec_way[line]] = 1'b1;
      end
    end
  end

  // Report a mismatch
  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic int set_of_line(input logic [LINE_W-1:0] line);
    return int'(line[SET_BITS-1:0]) ^ int'(line[2*SET_BITS-1:SET_BITS]);
  endfunction

  function automatic int line_index(input logic [LINE_W-1:0] line);
    for (int index = 0; index < LINES; index++) begin
      if (line_addr[index] == line) return index;
    end
    return NO_LINE;
  endfunction

  // Holders and owner from the agent states
  function automatic logic [NUM_CA-1:0] holders_of(input int line);
    logic [NUM_CA-1:0] mask;
    mask = '0;
    for (int ca = 0; ca < NUM_CA; ca++) begin
      if (st[line][ca] != I) mask[ca] = 1'b1;
    end
    return mask;
  endfunction

  function automatic int owner_of(input int line);
    for (int ca = 0; ca < NUM_CA; ca++) begin
      if (st[line][ca] == M || st[line][ca] == E || st[line][ca] == O) return ca;
    end
    return -1;
  endfunction

  function automatic int count_ones(input logic [NUM_CA-1:0] mask);
    int count;
    count = 0;
    for (int bit_index = 0; bit_index < NUM_CA; bit_index++) count += int'(mask[bit_index]);
    return count;
  endfunction

  // Point every node on the path to a way at the half not taken
  function automatic void age_touch(input int set, input int way);
    int node;
    int first;
    int size;
    node  = 0;
    first = 0;
    size  = SF_WAYS;
    while (size > 1) begin
      size = size / 2;
      if (way >= first + size) begin
        age[set][node] = 1'b0;
        first = first + size;
        node = 2 * node + 2;
      end else begin
        age[set][node] = 1'b1;
        node = 2 * node + 1;
      end
    end
  endfunction

  // Walk to the older half that holds a candidate
  function automatic int age_victim(input int set, input logic [SF_WAYS-1:0] candidates);
    int node;
    int first;
    int size;
    bit lower_has;
    bit upper_has;
    node  = 0;
    first = 0;
    size  = SF_WAYS;
    if (candidates == '0) return -1;
    while (size > 1) begin
      size = size / 2;
      lower_has = 1'b0;
      upper_has = 1'b0;
      for (int way = first; way < first + size; way++) lower_has |= candidates[way];
      for (int way = first + size; way < first + 2 * size; way++) upper_has |= candidates[way];
      if ((age[set][node] && upper_has) || (!age[set][node] && !lower_has)) begin
        first = first + size;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
    end
    return first;
  endfunction

  // A line is busy for a lookup whose act is at cycle now
  function automatic bit line_busy(input int line, input int now);
    if (last_accept[line] >= now - 3 && last_accept[line] <= now - 2) return 1'b1;
    if (rec_start[line] <= now && rec_end[line] > now - 2) return 1'b1;
    return 1'b0;
  endfunction

  // Release a pool vector in the reference
  task automatic ref_release(input int line, input bit expect_port);
    if (!mapped[line]) return;
    mapped[line] = 1'b0;
    if (expect_port) begin
      if (state_lost[line]) lost_state_releases++;
      pool_free++;
      part_count[part_of[line]]--;
      if (!fmp.release_valid || int'(fmp.release_index) != vidx[line]) begin
        fail($sformatf("line %0d: pool release of %0d expected", line, vidx[line]));
      end
    end
  endtask

  // Remove a line from the filter
  task automatic ref_remove(input int line, input bit expect_release);
    ref_release(line, expect_release);
    if (in_f[line] && way_line[line_set[line]][way_of[line]] == line) begin
      way_line[line_set[line]][way_of[line]] = NO_LINE;
    end
    in_f[line] = 1'b0;
    bcast[line] = 1'b0;
    vcorrupt[line] = 1'b0;
    state_lost[line] = 1'b0;
    tag_lost[line] = 1'b0;
  endtask

  // Check a victim record against the reference
  task automatic check_victim(input int line, input bit error_kind, input int part);
    logic [NUM_CA-1:0] holders;
    int owner;
    int vic_index;
    holders = holders_of(line);
    owner = owner_of(line);
    vic_index = int'(vic.victim.vic);
    if (!vic.alloc) begin
      fail($sformatf("victim of line %0d expected", line));
      return;
    end
    if (int'(vic.victim.part) != part) fail("victim partition");
    if (vic.victim.line != line_addr[line]) begin
      fail($sformatf("victim line %h, expected line %0d", vic.victim.line, line));
    end
    if (vic_used[vic_index] || vic_index != int'(vic.next_vic))
      fail("victim entry not the free one");
    if (error_kind) begin
      if (!vic.victim.broadcast) fail("error victim not broadcast");
      if (!state_lost[line] && (vic.victim.owner.valid != (owner >= 0)
                                || (owner >= 0 && int'(vic.victim.owner.ca) != owner))) begin
        fail("error victim owner");
      end
    end else begin
      if (vic.victim.broadcast != (bcast[line] || vcorrupt[line])) fail("victim broadcast flag");
      if (vic.victim.owner.valid != (owner >= 0)
          || (owner >= 0 && int'(vic.victim.owner.ca) != owner)) begin
        fail($sformatf("victim owner %0d expected", owner));
      end
      if (!vic.victim.broadcast) begin
        if (owner >= 0) holders[owner] = 1'b0;
        if (vic.victim.holders != holders) begin
          fail($sformatf("victim holders %h expected %h", vic.victim.holders, holders));
        end
      end
    end

    // Mark younger lookups of the line
    begin
      bit behind;
      behind = 1'b0;
      foreach (flight[index]) begin
        if (flight[index].look.line == line_addr[line] && flight[index].accepted >= cycle - 3) begin
          flight[index].ahead = 1'b1;
          flight[index].ahead_sweep |= error_kind;
          flight[index].ahead_vic = vic_index;
          behind = 1'b1;
        end
      end
      if (!error_kind && vic.victim.behind_lookup != behind) fail("victim behind_lookup");
    end

    // Back-invalidate everywhere
    for (int ca = 0; ca < NUM_CA; ca++) st[line][ca] = I;
    vic_used[vic_index] = 1'b1;
    vic_line[vic_index] = line;
    vic_done_at[vic_index] = cycle + 5 + int'($urandom_range(30));
    victims++;
  endtask

  // Expected snoop job
  task automatic check_job(input bit expect_valid, input logic [NUM_CA-1:0] inv,
                           input logic [NUM_CA-1:0] home, input bit fwd, input snp_op_e op,
                           input int target, input look_t look_value);
    if (snpjob.valid != expect_valid) begin
      fail($sformatf(
           "snoop job valid %0d expected %0d (op %s)",
           snpjob.valid,
           expect_valid,
           look_value.opcode.name()
           ));
      return;
    end
    if (!expect_valid) return;
    if (snpjob.job.inv_mask != inv) begin
      fail($sformatf(
           "inv_mask %h expected %h (op %s)", snpjob.job.inv_mask, inv, look_value.opcode.name()));
    end
    if (snpjob.job.home_mask != home) fail("home_mask");
    if (snpjob.job.fwd_valid != fwd) fail("fwd_valid");
    if (fwd && (snpjob.job.fwd_op != op || int'(snpjob.job.fwd_target) != target)) begin
      fail("forwarding snoop op or target");
    end
    if (snpjob.job.line != look_value.line || snpjob.job.htid != HTID_W'(look_value.trk)
        || snpjob.job.req_agent != look_value.agent || snpjob.job.req_txn != look_value.txn) begin
      fail("snoop job fields");
    end
  endtask

  // Replay bookkeeping
  // A replay behind an error or sweep victim of the line bars the stash at every later lookup.
  task automatic take_replay(input int line, input look_t look_value, input int delay,
                             input int wait_vic, input bit behind_sweep = 1'b0);
    if (act.act.stash_go) fail($sformatf("line %0d: stash_go on a replay", line));
    if (act.act.replay_sweep != behind_sweep) begin
      fail($sformatf("line %0d: replay_sweep %0d expected %0d", line, act.act.replay_sweep,
                     behind_sweep));
    end
    wait_replay[line] = 1'b1;
    replay_at[line] = cycle + delay;
    replay_vic_of[line] = wait_vic;
    replay_look[line] = look_value;
    replay_look[line].stash_blocked = look_value.stash_blocked || behind_sweep;
    active[line] = 1'b0;
    replays++;
  endtask

  function automatic bit speculates(input req_op_e opcode);
    return opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_RD_ONCE,
                          REQ_WR_PARTIAL, REQ_ATOMIC};
  endfunction

  // Drop a line from the refusal order
  function automatic void refused_drop(input int line);
    for (int index = refused.size() - 1; index >= 0; index--) begin
      if (refused[index] == line) refused.delete(index);
    end
  endfunction

  function automatic bit refused_has(input int line);
    foreach (refused[index]) begin
      if (refused[index] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Free ways of a mask for a new entry of a line
  // A reservation binds lookups whose HP3 stage came after it was taken and before it ended.
  task automatic free_ways(input int set, input logic [SF_WAYS-1:0] mask, input int line,
                           output logic [SF_WAYS-1:0] invalid_free,
                           output logic [SF_WAYS-1:0] valid_free);
    invalid_free = '0;
    valid_free = '0;
    for (int way = 0; way < SF_WAYS; way++) begin
      int other;
      other = way_line[set][way];
      if (mask[way] && other == NO_LINE) invalid_free[way] = 1'b1;
      if (mask[way] && other >= 0 && !line_busy(
              other, cycle
          ) && !state_lost[other] && !tag_lost[other]) begin
        valid_free[way] = 1'b1;
      end
    end

    // Keep the reserved way for its reserving lookup
    for (int index = 0; index < 2; index++) begin
      logic [SF_WAYS-1:0] reserved;
      if (resv[index].valid && resv[index].known && resv[index].set == set
          && cycle >= resv[index].take_at + 2
          && (resv[index].end_at < 0 || cycle <= resv[index].end_at + 1)) begin
        reserved = SF_WAYS'(1) << resv[index].way;
        if (resv[index].trk != line) begin
          invalid_free &= ~reserved;
          valid_free &= ~reserved;
        end else if (way_line[set][resv[index].way] != POISONED) begin
          invalid_free &= reserved;
          valid_free &= reserved;
        end
      end
    end
  endtask

  // Check the way a new entry takes and move its victim out
  task automatic take_way(input int line, input int set, input look_t lk,
                          input logic [SF_WAYS-1:0] invalid_free,
                          input logic [SF_WAYS-1:0] valid_free);
    if (invalid_free != '0) begin
      if (!invalid_free[act.act.way]) fail("new entry not in a free invalid way");
      if (vic.alloc) fail("victim made while an invalid way was free");
    end else begin
      int victim_line;
      victim_line = way_line[set][act.act.way];
      if (!valid_free[act.act.way]) begin
        fail($sformatf("victim way %0d busy or outside the mask", act.act.way));
      end else begin
        if (int'(act.act.way) != age_victim(set, valid_free)) begin
          fail($sformatf("victim way %0d, pseudo-LRU order gives way %0d", act.act.way,
                         age_victim(set, valid_free)));
        end
        plru_victims++;
        check_victim(victim_line, 1'b0, int'(lk.part));
        if (vcorrupt[victim_line]) begin
          pool_errors++;
          ref_release(victim_line, 1'b1);
        end
        ref_remove(victim_line, 1'b1);
      end
    end
    way_line[set][act.act.way] = line;
    way_of[line] = int'(act.act.way);
    part_of[line] = int'(lk.part);
    in_f[line] = 1'b1;
    bcast[line] = 1'b0;
    mapped[line] = 1'b0;
  endtask

  // Expected stash check of a write, with the reason for a refusal
  // The reasons are 0 disabled, 1 target in another partition, 2 row error or poisoned way,
  // 3 replayed behind an error or sweep victim of its own line, each counted only when no
  // earlier one applies.
  function automatic bit stash_expected(input look_t lk, input int set, output int reason);
    reason = -1;
    if (!lk.stash || lk.install || !(lk.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL})) return 1'b0;
    if (!cfg.stash_enable[lk.part]) reason = 0;
    else if (cfg.agent_part[lk.stash_target] != lk.part) reason = 1;
    else if (xor_lost[set]) reason = 2;
    for (int way = 0; way < SF_WAYS && reason < 0; way++) begin
      int other;
      other = way_line[set][way];
      if (other == POISONED || (other >= 0 && (state_lost[other] || tag_lost[other]))) reason = 2;
    end
    if (reason < 0 && lk.stash_blocked) reason = 3;
    return reason < 0;
  endfunction

  // Send the install lookup of a taken stash later
  task automatic schedule_install(input int line, input look_t write_look);
    look_t install_look;
    install_look         = '0;
    install_look.trk     = write_look.trk;
    install_look.opcode  = REQ_RD_UNIQUE;
    install_look.line    = write_look.line;
    install_look.agent   = AGENT_W'(write_look.stash_target);
    install_look.txn     = TXN_W'($urandom_range(255));
    install_look.part    = write_look.part;
    install_look.install = 1'b1;
    wait_replay[line]    = 1'b1;
    replay_at[line]      = cycle + 4 + int'($urandom_range(40));
    replay_vic_of[line]  = -1;
    replay_look[line]    = install_look;
    active[line]         = 1'b0;
  endtask

  // Check an install lookup against the reference
  task automatic process_install(input look_t lk, input int line, input int set);
    logic [SF_WAYS-1:0] invalid_free;
    logic [SF_WAYS-1:0] valid_free;
    logic [SF_WAYS-1:0] open_ways;
    bit poison_set;
    bit row_error;
    int target;
    target = int'(lk.agent);
    if (in_f[line]) fail($sformatf("line %0d: install found its line in the filter", line));

    // Find errors and free ways in the set
    poison_set = 1'b0;
    row_error  = xor_lost[set];
    open_ways  = '0;
    for (int way = 0; way < SF_WAYS; way++) begin
      int other;
      other = way_line[set][way];
      if (other == POISONED) poison_set = 1'b1;
      if (other >= 0 && (state_lost[other] || tag_lost[other])) row_error = 1'b1;
      if (other == NO_LINE || (other >= 0 && !line_busy(other, cycle))) open_ways[way] = 1'b1;
    end
    free_ways(set, cfg.way_mask[lk.part], line, invalid_free, valid_free);

    // Send nothing else for an install
    if (act.act.stash_go) fail("stash_go on an install");
    if (snpjob.valid) fail("install sent a snoop job");
    if (mrd.cancel) fail("install cancelled a memory read");
    if (fmp.alloc || fmp.write) fail("install used a pool vector");

    // Cancel on an error or when every way is busy or reserved
    if (poison_set || row_error || (invalid_free == '0 && valid_free == '0)) begin
      if (act.act.kind != ACT_CANCEL || act.act.grant != ST_I || act.act.record_valid) begin
        fail($sformatf("line %0d: install cancel expected, got %s %s", line, act.act.kind.name(),
                       act.act.replay.name()));
      end
      if (vic.alloc || fmp.release_valid) fail("cancelled install made a victim or a release");
      if (poison_set) cancel_poison++;
      else if (row_error) cancel_error++;
      else if ((open_ways & cfg.way_mask[lk.part]) != '0) cancel_reserved++;
      else cancel_busy++;
      end_at[line] = cycle + 1 + int'($urandom_range(12));
      return;
    end

    // Replay while no victim entry can be given
    if (invalid_free == '0 && !vic.avail[lk.part]) begin
      if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_NO_VICTIM) begin
        fail($sformatf("line %0d: install no-victim replay expected, got %s", line,
                       act.act.kind.name()));
      end
      install_no_victim++;
      take_replay(line, lk, 3, -1);
      return;
    end

    // Install the target as sole owner
    if (act.act.kind != ACT_INSTALL || act.act.grant != ST_M || !act.act.record_valid) begin
      fail($sformatf("line %0d: install expected, got %s/%s", line, act.act.kind.name(),
                     act.act.grant.name()));
      end_at[line] = cycle + 1;
      return;
    end
    take_way(line, set, lk, invalid_free, valid_free);
    if (vic.alloc) install_victims++;
    for (int ca = 0; ca < NUM_CA; ca++) st[line][ca] = I;
    st[line][target] = M;
    age_touch(set, way_of[line]);
    pend_rec.push_back(line);
    end_at[line] = cycle + 1 + int'($urandom_range(12));
    installs++;
  endtask

  // Check one action against the reference
  task automatic process_act(input flight_t entry);
    look_t lk;
    int line;
    int set;
    int requester;
    int owner;
    bit hit;
    bit is_bcast;
    logic [NUM_CA-1:0] holders;
    logic [NUM_CA-1:0] requester_bit;
    logic [NUM_CA-1:0] owner_bit;
    logic [NUM_CA-1:0] all;
    bit need_alloc;
    bit uncached;
    int lost_way;
    bit poison_set;
    act_kind_e kind;
    grant_e grant;
    logic [NUM_CA-1:0] inv;
    logic [NUM_CA-1:0] home;
    bit fwd;
    snp_op_e fwd_op;
    bit fwd_unique;
    bit memory_data;
    bit listed;
    bit unique_op;
    bit invalidates;
    bit expect_go;

    lk   = entry.look;
    line = int'(lk.trk);

    // Learn the reserved way from the line the filter reports
    if (resv[0].valid && !resv[0].known && busy.resv_valid) begin
      for (int other = 0; other < LINES; other++) begin
        if (line_addr[other] == busy.resv_line && in_f[other]) begin
          resv[0].way   = way_of[other];
          resv[0].known = 1'b1;
        end
      end
    end
    if (line == trace_line) begin
      $display(
          "trace %0d: %s agent %0d swept %0d: act %s %s way %0d; in_f %0d bcast %0d mapped %0d vidx %0d holders %h owner %0d; release %0d/%0d alloc %0d/%0d",
          cycle, lk.opcode.name(), lk.agent, lk.swept, act.act.kind.name(), act.act.replay.name(),
          act.act.way, in_f[line], bcast[line], mapped[line], vidx[line], holders_of(line),
          owner_of(line), fmp.release_valid, fmp.release_index, fmp.alloc, fmp.alloc_index);
    end
    set = line_set[line];
    requester = int'(lk.agent);
    acts++;
    last_kind[line] = act.act.kind;
    last_grant[line] = act.act.grant;
    last_record[line] = act.act.record_valid;
    last_victim[line] = vic.alloc;
    if (act.act.trk != lk.trk) fail("act for the wrong tracker");
    if (int'(act.act.set) != set) fail("act set");

    // Replay behind a victim of the line
    if (entry.ahead) begin
      if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_VICTIM_AHEAD
          || int'(act.act.replay_vic) != entry.ahead_vic) begin
        fail($sformatf("line %0d: replay behind victim %0d expected", line, entry.ahead_vic));
      end
      if (vic.alloc || snpjob.valid) fail("replayed lookup made a victim or snoop");
      if (speculates(lk.opcode) && !mrd.cancel) fail("replay did not cancel the read");
      lk.swept = 1'b1;
      if (lk.stash && !entry.ahead_sweep) stash_behind_ordinary++;
      if (lk.stash && entry.ahead_sweep) stash_behind_error++;
      take_replay(line, lk, 1, entry.ahead_vic, entry.ahead_sweep);
      return;
    end

    // Install a taken stash
    if (lk.install) begin
      process_install(lk, line, set);
      return;
    end

    hit = in_f[line];

    // Errors in the set
    lost_way = -1;
    poison_set = 1'b0;
    for (int way = 0; way < SF_WAYS; way++) begin
      int other;
      other = way_line[set][way];
      if (other == POISONED) poison_set = 1'b1;
      if (other >= 0 && other != line && lost_way < 0 && (state_lost[other] || tag_lost[other])
          && !line_busy(
              other, cycle
          )) begin
        lost_way = way;
      end
    end

    if (hit && (state_lost[line] || tag_lost[line])) begin
      // Own line lost a word
      if (vic.avail[part_of[line]]) begin
        if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_VICTIM_AHEAD
            || act.act.replay_vic != vic.victim.vic) begin
          fail("own-line error: replay behind the victim expected");
        end
        if (!vic.victim.behind_lookup) fail("own-line error victim not behind the lookup");
        check_victim(line, 1'b1, part_of[line]);
        ref_remove(line, 1'b1);
        error_victims++;
        lk.swept = 1'b1;
        take_replay(line, lk, 1, int'(vic.victim.vic), 1'b1);
      end else begin
        if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_NO_VICTIM)
          fail("own-line error replay");
        take_replay(line, lk, 3, -1);
      end
      return;
    end

    if (!hit && poison_set && !lk.swept) begin
      // Sweep the poisoned set
      if (vic.avail[lk.part]) begin
        if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_VICTIM_AHEAD) fail("sweep replay");
        if (!vic.alloc || vic.victim.line != lk.line || !vic.victim.broadcast
            || !vic.victim.behind_lookup) begin
          fail("sweep victim");
        end else begin
          for (int ca = 0; ca < NUM_CA; ca++) st[line][ca] = I;
          vic_used[vic.victim.vic] = 1'b1;
          vic_line[vic.victim.vic] = line;
          vic_done_at[vic.victim.vic] = cycle + 5 + int'($urandom_range(20));
          sweeps++;
        end
        lk.swept = 1'b1;
        take_replay(line, lk, 1, int'(vic.victim.vic), 1'b1);
      end else begin
        if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_NO_VICTIM) fail("sweep replay");
        take_replay(line, lk, 3, -1);
      end
      return;
    end

    if (lost_way >= 0) begin
      // Another idle way lost a word
      int other;
      other = way_line[set][lost_way];
      if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_NO_VICTIM)
        fail("error eviction replay");
      if (vic.avail[part_of[other]]) begin
        bit matched;
        matched = 1'b0;
        for (int way = 0; way < SF_WAYS; way++) begin
          int candidate;
          candidate = way_line[set][way];
          if (!matched && candidate >= 0 && candidate != line
              && (state_lost[candidate] || tag_lost[candidate])
              && vic.alloc && vic.victim.line == line_addr[candidate]) begin
            matched = 1'b1;
            check_victim(candidate, 1'b1, part_of[candidate]);
            ref_remove(candidate, 1'b1);
            error_victims++;
          end
        end
        if (!matched) fail("error victim of a lost way expected");
      end
      take_replay(line, lk, 3, -1);
      return;
    end

    // Pool vector lost to a double-bit error
    if (hit && mapped[line] && vcorrupt[line]) begin
      pool_errors++;
      bcast[line] = 1'b1;
      ref_release(line, 1'b1);
      vcorrupt[line] = 1'b0;
    end

    // Check the stash of a write before the write changes the set
    begin
      int reason;
      expect_go = stash_expected(lk, set, reason);
      if (act.act.stash_go != expect_go) begin
        fail($sformatf("line %0d %s: stash_go %0d expected %0d (reason %0d)", line,
                       lk.opcode.name(), act.act.stash_go, expect_go, reason));
      end
      if (expect_go) stash_go_count++;
      else if (reason >= 0) stash_refused[reason]++;
    end

    // Normal transition
    owner = hit ? owner_of(line) : -1;
    holders = hit ? holders_of(line) : '0;
    is_bcast = hit && bcast[line];
    requester_bit = requester < NUM_CA ? NUM_CA'(1) << requester : '0;
    owner_bit = owner >= 0 ? NUM_CA'(1) << owner : '0;
    all = '1;
    listed = requester < NUM_CA && ((!is_bcast && holders[requester]) || owner == requester);
    unique_op = lk.opcode == REQ_RD_UNIQUE || (lk.opcode == REQ_UPGRADE && !listed);
    need_alloc = !hit && lk.opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE};
    invalidates = lk.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL, REQ_ATOMIC};

    // Choose or check the way
    uncached = 1'b0;
    if (need_alloc) begin
      logic [SF_WAYS-1:0] mask;
      logic [SF_WAYS-1:0] invalid_free;
      logic [SF_WAYS-1:0] valid_free;
      mask = cfg.way_mask[lk.part];
      free_ways(set, mask, line, invalid_free, valid_free);

      // Serve a swept miss in I when every masked way is poisoned (Poisoned way)
      uncached = mask != '0;
      for (int way = 0; way < SF_WAYS; way++) begin
        if (mask[way] && way_line[set][way] != POISONED) uncached = 1'b0;
      end

      if (uncached) begin
        if (act.act.kind == ACT_REPLAY) begin
          fail($sformatf("line %0d: miss with every masked way poisoned replayed as %s", line,
                         act.act.replay.name()));
          take_replay(line, lk, 3, -1);
          return;
        end
        if (vic.alloc) fail("victim made for a miss with every masked way poisoned");
        uncached_reads++;
      end else if (invalid_free == '0 && valid_free == '0) begin
        bit open;
        if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_ALL_BUSY) begin
          fail($sformatf("line %0d: all-busy replay expected, got %s", line, act.act.kind.name()));
        end

        // Take a free reservation in refusal order
        // A lookup that finds no way to reserve gives up its place.
        open = 1'b0;
        for (int way = 0; way < SF_WAYS; way++) begin
          if (mask[way] && way_line[set][way] != POISONED) open = 1'b1;
        end
        if (!open) begin
          refused_drop(line);
        end else if (!(resv[0].valid && resv[0].end_at < 0)
                     && (refused.size() == 0 || refused[0] == line)) begin
          refused_drop(line);
          resv[1] = resv[0];
          resv[0] = '{valid: 1'b1, trk: line, set: set, way: 0, known: 1'b0, take_at: cycle, end_at: -1};
        end else if (!refused_has(line) && !(resv[0].valid && resv[0].end_at < 0
                                             && resv[0].trk == line)) begin
          refused.push_back(line);
        end
        take_replay(line, lk, 40 + int'($urandom_range(20)), -1);
        return;
      end
      if (!uncached && invalid_free == '0 && !vic.avail[lk.part]) begin
        if (act.act.kind != ACT_REPLAY || act.act.replay != RPL_NO_VICTIM) begin
          fail($sformatf("line %0d: no-victim replay expected", line));
        end
        take_replay(line, lk, 3, -1);
        return;
      end
      if (act.act.kind == ACT_REPLAY) begin
        fail($sformatf("line %0d: unexpected replay %s", line, act.act.replay.name()));
        take_replay(line, lk, 3, -1);
        return;
      end
      if (!uncached) take_way(line, set, lk, invalid_free, valid_free);
    end else begin
      if (act.act.kind == ACT_REPLAY) begin
        fail($sformatf("line %0d: unexpected replay %s", line, act.act.replay.name()));
        take_replay(line, lk, 3, -1);
        return;
      end
      if (vic.alloc) fail("unexpected victim");
      if (hit && int'(act.act.way) != way_of[line]) fail("hit in the wrong way");
    end

    // End the reservation once its lookup proceeds
    if (resv[0].valid && resv[0].end_at < 0 && resv[0].trk == line) resv[0].end_at = cycle;
    refused_drop(line);

    // Expected action
    kind = ACT_STALE;
    grant = ST_I;
    inv = '0;
    home = '0;
    fwd = 1'b0;
    fwd_op = SNP_FWD_SHARED;
    fwd_unique = 1'b0;
    memory_data = 1'b0;
    case (lk.opcode)
      REQ_RD_SHARED: begin
        if (!hit) begin
          kind = ACT_READ_MEM;
          grant = ST_E;
          memory_data = 1'b1;
        end else if (owner >= 0 && owner != requester) begin
          kind = ACT_READ_FWD;
          grant = ST_S;
          fwd = 1'b1;
          fwd_op = SNP_FWD_SHARED;
        end else begin
          kind = ACT_READ_MEM;
          grant = ST_S;
          memory_data = 1'b1;
        end
      end
      REQ_RD_UNIQUE, REQ_UPGRADE: begin
        if (unique_op) begin
          inv = (is_bcast ? all : holders) & ~requester_bit & ~owner_bit;
          if (hit && owner >= 0 && owner != requester && lk.opcode == REQ_UPGRADE && is_bcast) begin
            kind = ACT_READ_MEM;
            grant = ST_M;
            home = owner_bit;
          end else if (hit && owner >= 0 && owner != requester) begin
            kind = ACT_READ_FWD;
            grant = ST_M;
            fwd = 1'b1;
            fwd_op = SNP_FWD_UNIQUE;
            fwd_unique = 1'b1;
          end else begin
            kind = ACT_READ_MEM;
            grant = ST_E;
            memory_data = 1'b1;
          end
        end else begin
          kind  = ACT_UPGRADE;
          grant = owner >= 0 ? ST_M : ST_E;
          inv   = (is_bcast ? all : holders) & ~requester_bit;
        end
      end
      REQ_WRITE_BACK: kind = (hit && owner == requester) ? ACT_WRITE_BACK : ACT_STALE;
      REQ_EVICT: kind = ACT_EVICT;
      REQ_RD_ONCE: begin
        if (hit && owner >= 0) begin
          kind = ACT_READ_FWD;
          fwd = 1'b1;
          fwd_op = SNP_FWD_ONCE;
        end else begin
          kind = ACT_READ_MEM;
          memory_data = 1'b1;
        end
      end
      REQ_WR_FULL: begin
        kind = ACT_WRITE;
        inv  = hit ? (is_bcast ? all : holders) : '0;
      end
      default: begin
        kind = lk.opcode == REQ_ATOMIC ? ACT_ATOMIC : ACT_WRITE;
        home = owner_bit;
        inv = hit ? ((is_bcast ? all : holders) & ~owner_bit) : '0;
        memory_data = !(hit && owner >= 0);
      end
    endcase

    if (uncached) grant = ST_I;
    if (act.act.kind != kind || act.act.grant != grant || act.act.fwd_unique != fwd_unique) begin
      fail($sformatf(
           "line %0d %s from %0d: act %s/%s expected %s/%s",
           line,
           lk.opcode.name(),
           requester,
           act.act.kind.name(),
           act.act.grant.name(),
           kind.name(),
           grant.name()
           ));
    end
    if (act.act.snooped != (fwd || inv != '0 || home != '0)) fail("act snooped flag");
    check_job(fwd || inv != '0 || home != '0, inv, home, fwd, fwd_op, owner, lk);
    if (mrd.cancel != (speculates(lk.opcode) && !memory_data)) begin
      fail($sformatf("speculative read cancel %0d for %s", mrd.cancel, lk.opcode.name()));
    end
    if (fwd) forwards++;
    if (is_bcast && inv != '0) broadcasts_seen++;

    // Apply the transition to the agents
    // A miss served in I leaves the requester and the filter as they were
    if (!uncached) begin
      case (lk.opcode)
        REQ_RD_SHARED: begin
          if (owner >= 0 && owner != requester) st[line][owner] = O;
          st[line][requester] = hit ? S : E;
        end
        REQ_RD_UNIQUE, REQ_UPGRADE: begin
          for (int ca = 0; ca < NUM_CA; ca++) st[line][ca] = I;
          st[line][requester] = (owner >= 0) ? M : E;
        end
        REQ_WRITE_BACK, REQ_EVICT: st[line][requester] = I;
        REQ_RD_ONCE: ;
        default: for (int ca = 0; ca < NUM_CA; ca++) st[line][ca] = I;
      endcase
    end

    // Apply the transition to the filter entry
    if (hit || (need_alloc && !uncached)) begin
      int sharers;
      int new_owner;
      logic [NUM_CA-1:0] new_holders;
      new_holders = holders_of(line);
      new_owner = owner_of(line);
      sharers = count_ones(new_holders) - (new_owner >= 0 ? 1 : 0);
      if (unique_op || (lk.opcode == REQ_UPGRADE && listed)) bcast[line] = 1'b0;
      if (invalidates) begin
        ref_remove(line, 1'b1);
      end else if (bcast[line]) begin
        ref_release(line, 1'b1);
      end else if (new_holders == '0) begin
        ref_remove(line, 1'b1);
      end else if (sharers <= 2) begin
        ref_release(line, 1'b1);
      end else if (!mapped[line]) begin
        bit expect_ok;
        expect_ok = pool_free > 0 && part_count[part_of[line]] < int'(cfg.pool_limit[part_of[line]]);
        if (!fmp.alloc) fail("pool allocation expected");
        if (fmp.alloc_ok != expect_ok) begin
          fail($sformatf("pool alloc_ok %0d expected %0d", fmp.alloc_ok, expect_ok));
        end
        if (fmp.alloc_ok) begin
          mapped[line] = 1'b1;
          vidx[line]   = int'(fmp.alloc_index);
          pool_free--;
          part_count[part_of[line]]++;
          pool_allocs++;
        end else begin
          bcast[line] = 1'b1;
          pool_fails++;
        end
      end
    end
    if (act.act.record_valid != in_f[line]) fail("act record flag");

    // Age the way a read or upgrade used
    if (in_f[line] && lk.opcode inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE}) begin
      age_touch(set, way_of[line]);
    end

    // Keep the tracker busy for a while
    if (act.act.record_valid) pend_rec.push_back(line);
    end_at[line] = cycle + 1 + (only_hits ? 0 : long_hold ? 2000 : int'($urandom_range(12)));

    // Let most targets take a stash that goes ahead
    if (expect_go && act.act.stash_go && $urandom_range(99) < 80) schedule_install(line, lk);
  endtask

  // Pick a legal request for an agent
  function automatic req_op_e pick_op(input int line, input int agent);
    int roll;
    roll = int'($urandom_range(99));
    if (agent >= NUM_CA) begin
      if (roll < 55) return REQ_RD_ONCE;
      if (roll < 70) return REQ_WR_FULL;
      if (roll < 85) return REQ_WR_PARTIAL;
      return REQ_ATOMIC;
    end
    case (st[line][agent])
      I: begin
        if (roll < 2) return REQ_ATOMIC;
        if (roll < 4) return REQ_WRITE_BACK;
        if (roll < 7) return REQ_UPGRADE;
        if (roll < 75) return REQ_RD_SHARED;
        return REQ_RD_UNIQUE;
      end
      S: return roll < 50 ? REQ_UPGRADE : REQ_EVICT;
      E: return REQ_EVICT;
      M: return REQ_WRITE_BACK;
      default: return roll < 50 ? REQ_UPGRADE : REQ_WRITE_BACK;
    endcase
  endfunction

  // Pick a stash target, most often in the writer's partition
  function automatic logic [CA_W-1:0] pick_target(input int part);
    int same[$];
    for (int ca = 0; ca < NUM_CA; ca++) begin
      if (int'(cfg.agent_part[ca]) == part) same.push_back(ca);
    end
    if (same.size() > 0 && $urandom_range(99) < 80) begin
      return CA_W'(same[$urandom_range(same.size() - 1)]);
    end
    return CA_W'($urandom_range(NUM_CA - 1));
  endfunction

  function automatic bit line_free(input int line);
    if (active[line] || wait_replay[line]) return 1'b0;
    for (int index = 0; index < NUM_VIC; index++) begin
      if (vic_used[index] && vic_line[index] == line) return 1'b0;
    end
    if (presenting && int'(present.trk) == line) return 1'b0;
    return 1'b1;
  endfunction

  // Drive the inputs of one cycle
  task automatic drive();
    bit replay_turn;
    // Apply records of last cycle's actions
    while (pend_rec.size() > 0) begin
      int line;
      line = pend_rec.pop_front();
      rec_valid[line] = 1'b1;
      rec_set[line] = line_set[line];
      rec_way[line] = way_of[line];
      rec_start[line] = cycle;
      rec_end[line] = FOREVER;
    end

    // End transactions
    for (int line = 0; line < LINES; line++) begin
      if (active[line] && end_at[line] == cycle) begin
        active[line] = 1'b0;
        if (rec_valid[line]) begin
          rec_valid[line] = 1'b0;
          rec_end[line]   = cycle;
        end
      end
    end

    // Finish victims
    vic.done = 1'b0;
    for (int index = 0; index < NUM_VIC; index++) begin
      if (vic_used[index] && vic_done_at[index] <= cycle && !vic.done) begin
        vic_used[index] = 1'b0;
        vic.done = 1'b1;
        vic.done_vic = VIC_W'(index);
      end
    end

    // Offer victim entries
    if (avail_hold > 0) begin
      avail_hold--;
    end else if (!only_hits && !avail_steady && $urandom_range(99) < 2) begin
      avail_hold = 10 + int'($urandom_range(40));
    end
    begin
      int free_entry;
      free_entry = -1;
      for (int index = NUM_VIC - 1; index >= 0; index--) begin
        if (!vic_used[index]) free_entry = index;
      end
      vic.next_vic = VIC_W'(free_entry < 0 ? 0 : free_entry);
      for (int part = 0; part < NUM_PARTS; part++) begin
        vic.avail[part] = free_entry >= 0 && !(avail_hold > 0 && part != 0);
      end
    end

    // Present a lookup
    if (!presenting && traffic_on) begin
      replay_turn = $urandom_range(99) < 70;
      for (int line = 0; line < LINES && !presenting && replay_turn; line++) begin
        if (wait_replay[line] && replay_at[line] <= cycle) begin
          bit vic_pending;
          vic_pending = 1'b0;
          if (replay_vic_of[line] >= 0) vic_pending = vic_used[replay_vic_of[line]];
          if (!vic_pending) begin
            wait_replay[line] = 1'b0;
            presenting = 1'b1;
            present = replay_look[line];
          end
        end
      end
      if (!presenting && directed.size() > 0) begin
        if (line_free(int'(directed[0].trk))) begin
          present = directed.pop_front();
          presenting = 1'b1;
        end
      end
      if (!presenting && forced.size() > 0) begin
        int line;
        line = forced[0];
        if (line_free(line)) begin
          void'(forced.pop_front());
          if (!in_f[line]) begin
            int agent;
            agent = 0;
            while (agent < 7 && st[line][agent] != I) agent++;
            present = '0;
            present.trk = TRK_W'(line);
            present.line = line_addr[line];
            present.agent = AGENT_W'(agent);
            present.part = cfg.agent_part[agent];
            present.opcode = REQ_RD_SHARED;
            presenting = 1'b1;
          end
        end
      end
      if (!presenting && !only_hits && new_traffic && $urandom_range(99) < 80) begin
        int line;
        int agent;
        line  = int'($urandom_range(LINES - 1));
        agent = int'($urandom_range(NUM_AGENTS - 1));
        if (line_free(line)) begin
          present = '0;
          present.trk = TRK_W'(line);
          present.line = line_addr[line];
          present.agent = AGENT_W'(agent);
          present.txn = TXN_W'($urandom_range(255));
          present.part = cfg.agent_part[agent];
          present.opcode = pick_op(line, agent);
          if (agent >= NUM_CA && $urandom_range(99) < 60) begin
            present.stash = 1'b1;
            present.stash_target = pick_target(int'(present.part));
          end
          presenting = 1'b1;
        end
      end
    end
    if (!presenting && only_hits) begin
      int line;
      int agent;
      line  = order[position%order.size()];
      agent = NUM_CA + position % NUM_IO;
      if (line_free(line)) begin
        present = '0;
        present.trk = TRK_W'(line);
        present.line = line_addr[line];
        present.agent = AGENT_W'(agent);
        present.part = cfg.agent_part[agent];
        present.opcode = REQ_RD_ONCE;
        presenting = 1'b1;
        position++;
      end
    end
    look.valid = presenting;
    look.look  = present;
  endtask

  // Sample the outputs of one cycle
  task automatic observe();
    if (sf_events[shn_sf_pkg::SF_EVENT_ERROR_VICTIM]) event_error_victims++;
    if (sf_events[shn_sf_pkg::SF_EVENT_CORRECTED]) event_corrected++;
    if (sf_events[shn_sf_pkg::SF_EVENT_TAG_REBUILT]) event_tag_rebuilt++;
    if (sf_events[shn_sf_pkg::SF_EVENT_POOL_ERROR]) event_pool_errors++;

    // Record the row errors of the watched set, codes 1 to 4
    if (watch_set >= 0 && int'(sf_context.set) == watch_set) begin
      for (int event_bit = 0; event_bit <= shn_sf_pkg::SF_EVENT_TAG_POISONED; event_bit++) begin
        if (sf_events[event_bit]) begin
          watch_log.push_back('{event_bit + 1, int'(sf_context.way), sf_context.line});
        end
      end
    end

    // Hold a reservation only while the reference holds one
    if (busy.resv_valid && !(resv[0].valid && cycle > resv[0].take_at
                             && (resv[0].end_at < 0 || cycle <= resv[0].end_at + 1))) begin
      fail("the filter holds a set reservation that the reference gave to no lookup");
    end
    // Accept the presented lookup
    if (look.valid && look.ready) begin
      flight_t entry;
      int line;
      line = int'(look.look.trk);
      entry.look = look.look;
      entry.accepted = cycle;
      entry.ahead = 1'b0;
      entry.ahead_sweep = 1'b0;
      entry.ahead_vic = 0;
      flight.push_back(entry);
      if (only_hits) begin
        measured++;
        if (first_measured < 0) first_measured = cycle;
        last_measured = cycle;
      end
      active[line] = 1'b1;
      last_accept[line] = cycle;
      end_at[line] = FOREVER;
      presenting = 1'b0;
    end

    // Check the speculative read of HP2
    begin
      bit expect_issue;
      expect_issue = 1'b0;
      foreach (flight[index]) begin
        if (flight[index].accepted == cycle - 2 && speculates(flight[index].look.opcode)
            && !flight[index].look.install) begin
          expect_issue = 1'b1;
          if (mrd.issue_trk != flight[index].look.trk || mrd.issue_line != flight[index].look.line) begin
            fail("speculative read fields");
          end
        end
      end
      if (mrd.issue != expect_issue) fail("speculative read issue");
    end

    // Check the action of HP4
    if (flight.size() > 0 && flight[0].accepted == cycle - 4) begin
      flight_t entry;
      entry = flight.pop_front();
      if (!act.valid) begin
        fail("action missing four cycles after acceptance");
      end else begin
        process_act(entry);
      end
    end else begin
      if (act.valid) fail("action without a lookup");
      if (clearing && vic.alloc) begin
        clear_error_victim();
      end else if (snpjob.valid || vic.alloc || mrd.cancel || fmp.alloc || fmp.release_valid) begin
        fail("HP4 output without a lookup");
      end
    end
  endtask

  // Check an error victim that the poisoned-way clear makes of an idle lost way
  task automatic clear_error_victim();
    int line;
    line = line_index(vic.victim.line);
    if (snpjob.valid || mrd.cancel || fmp.alloc) fail("clear victim with another HP4 output");
    if (line == NO_LINE || !in_f[line] || !(state_lost[line] || tag_lost[line])) begin
      fail($sformatf("clear made a victim of line %h without a lost word", vic.victim.line));
      return;
    end
    check_victim(line, 1'b1, part_of[line]);
    ref_remove(line, 1'b1);
    error_victims++;
  endtask

  // Force bit errors into a filter row
  task automatic flip_row_bits(input int set, input int first, input int second);
    int bank;
    int row;
    bank = set % SF_BANKS;
    row  = set / SF_BANKS;
    case (bank)
      0: begin
        dut.g_bank[0].u_bank.u_ram.g_flops.memory[row][first] ^= 1'b1;
        if (second >= 0) dut.g_bank[0].u_bank.u_ram.g_flops.memory[row][second] ^= 1'b1;
      end
      1: begin
        dut.g_bank[1].u_bank.u_ram.g_flops.memory[row][first] ^= 1'b1;
        if (second >= 0) dut.g_bank[1].u_bank.u_ram.g_flops.memory[row][second] ^= 1'b1;
      end
      2: begin
        dut.g_bank[2].u_bank.u_ram.g_flops.memory[row][first] ^= 1'b1;
        if (second >= 0) dut.g_bank[2].u_bank.u_ram.g_flops.memory[row][second] ^= 1'b1;
      end
      default: begin
        dut.g_bank[3].u_bank.u_ram.g_flops.memory[row][first] ^= 1'b1;
        if (second >= 0) dut.g_bank[3].u_bank.u_ram.g_flops.memory[row][second] ^= 1'b1;
      end
    endcase
  endtask

  // Read the stored code of a filter row
  task automatic read_row_code(input int set, output logic [ROW_CODE_W-1:0] code);
    int row;
    row = set / SF_BANKS;
    case (set % SF_BANKS)
      0: code = dut.g_bank[0].u_bank.u_ram.g_flops.memory[row];
      1: code = dut.g_bank[1].u_bank.u_ram.g_flops.memory[row];
      2: code = dut.g_bank[2].u_bank.u_ram.g_flops.memory[row];
      default: code = dut.g_bank[3].u_bank.u_ram.g_flops.memory[row];
    endcase
  endtask

  // Return the reference to its reset state
  task automatic reset_reference();
    resv[0].valid = 1'b0;
    resv[1].valid = 1'b0;
    refused.delete();
    for (int line = 0; line < LINES; line++) begin
      for (int ca = 0; ca < NUM_CA; ca++) st[line][ca] = I;
      in_f[line] = 1'b0;
      mapped[line] = 1'b0;
      bcast[line] = 1'b0;
      vcorrupt[line] = 1'b0;
      state_lost[line] = 1'b0;
      tag_lost[line] = 1'b0;
      active[line] = 1'b0;
      wait_replay[line] = 1'b0;
      rec_valid[line] = 1'b0;
      last_accept[line] = -100;
      rec_start[line] = FOREVER;
      rec_end[line] = -100;
      end_at[line] = FOREVER;
    end
    for (int set = 0; set < SETS; set++) begin
      xor_lost[set] = 1'b0;
      for (int way = 0; way < SF_WAYS; way++) way_line[set][way] = NO_LINE;
      for (int node = 0; node < PLRU_W; node++) age[set][node] = 1'b0;
    end
    for (int index = 0; index < NUM_VIC; index++) vic_used[index] = 1'b0;
    for (int part = 0; part < NUM_PARTS; part++) part_count[part] = 0;
    pool_free = VECTORS;
    flight.delete();
    pend_rec.delete();
    presenting = 1'b0;
    avail_hold = 0;
    traffic_on = 1'b1;
  endtask

  // Wait until no lookup or row write is pending
  task automatic quiesce();
    traffic_on = 1'b0;
    repeat (12) @(negedge clk);
  endtask

  // Pick an idle line held in the filter
  function automatic int idle_line(input bit need_vector);
    for (int tries = 0; tries < 400; tries++) begin
      int line;
      bit usable;
      line = int'($urandom_range(LINES - 1));
      usable = in_f[line] && line_free(line) && !state_lost[line] && !tag_lost[line];
      usable = usable && !line_busy(line, cycle + 8) &&
          (!need_vector || (mapped[line] && !bcast[line]));
      if (usable) return line;
    end
    return NO_LINE;
  endfunction

  // Inject one error of a random kind
  task automatic inject_error(input int kind);
    int line;
    int base;
    int first;
    quiesce();
    line = idle_line(kind == 4 || kind == 2);
    if (line == NO_LINE && kind == 2) line = idle_line(1'b0);
    if (line == NO_LINE) begin
      traffic_on = 1'b1;
      return;
    end

    // Keep one lost state word per row, so its pool vector can be rebuilt and released
    if (kind == 2) begin
      for (int other = 0; other < LINES; other++) begin
        if (other != line && in_f[other] && state_lost[other] && line_set[other] == line_set[line]) begin
          traffic_on = 1'b1;
          return;
        end
      end
    end
    base  = way_of[line] * WAY_CODE_W;
    first = int'($urandom_range(STATE_CODE_W - 2));
    case (kind)
      0: begin
        flip_row_bits(line_set[line], base + first, -1);
        injected_single++;
      end
      1: begin
        flip_row_bits(line_set[line], base + STATE_CODE_W + int'($urandom_range(TAG_CODE_W - 1)),
                      -1);
        injected_single++;
      end
      2: begin
        flip_row_bits(line_set[line], base + first, base + first + 1);
        state_lost[line] = 1'b1;
      end
      3: begin
        first = int'($urandom_range(TAG_CODE_W - 2));
        flip_row_bits(line_set[line], base + STATE_CODE_W + first, base + STATE_CODE_W + first + 1);
        tag_lost[line] = 1'b1;
      end
      4: begin
        if (mapped[line]) begin
          u_fmp.u_vectors.g_flops.memory[vidx[line]] ^= 22'h000003;
          vcorrupt[line] = 1'b1;
        end
      end
      default: begin
        // Two lost tag words in one row poison both ways
        int other;
        int other_base;
        other = NO_LINE;
        for (int way = 0; way < SF_WAYS; way++) begin
          int candidate;
          candidate = way_line[line_set[line]][way];
          if (candidate >= 0 && candidate != line && line_free(candidate)) other = candidate;
        end
        if (other != NO_LINE) begin
          other_base = way_of[other] * WAY_CODE_W;
          flip_row_bits(line_set[line], base + STATE_CODE_W + 3, base + STATE_CODE_W + 9);
          flip_row_bits(line_set[line], other_base + STATE_CODE_W + 4,
                        other_base + STATE_CODE_W + 11);
          for (int way = 0; way < SF_WAYS; way++) begin
            if (way_line[line_set[line]][way] == line || way_line[line_set[line]][way] == other) begin
              way_line[line_set[line]][way] = POISONED;
            end
          end
          in_f[line]  = 1'b0;
          in_f[other] = 1'b0;
          $display("cycle %0d: poisoned lines %0d and %0d in set %0d", cycle, line, other,
                   line_set[line]);
        end
      end
    endcase
    traffic_on = 1'b1;
  endtask

  // Wait until no lookup, tracker or victim is left
  task automatic drain();
    bit busy_left;
    new_traffic = 1'b0;
    traffic_on  = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 3000; wait_cycles++) begin
      @(negedge clk);
      busy_left = presenting || directed.size() > 0 || flight.size() > 0;
      for (int line = 0; line < LINES; line++) begin
        busy_left |= active[line] || wait_replay[line] || rec_valid[line];
      end
      for (int index = 0; index < NUM_VIC; index++) busy_left |= vic_used[index];
      if (!busy_left) begin
        repeat (4) @(negedge clk);
        return;
      end
    end
    fail("the pipeline did not drain");
  endtask

  // Build a directed lookup
  function automatic look_t directed_look(input int line, input int agent, input req_op_e opcode,
                                          input bit install, input int target);
    look_t lk;
    lk = '0;
    lk.trk = TRK_W'(line);
    lk.line = line_addr[line];
    lk.agent = AGENT_W'(agent);
    lk.txn = TXN_W'($urandom_range(255));
    lk.part = cfg.agent_part[agent];
    lk.opcode = opcode;
    lk.install = install;
    if (install) lk.part = cfg.agent_part[target];
    if (opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL} && target >= 0) begin
      lk.stash = 1'b1;
      lk.stash_target = CA_W'(target);
    end
    return lk;
  endfunction

  function automatic bit replaying(input int line);
    if (wait_replay[line] || (presenting && int'(present.trk) == line)) return 1'b1;
    foreach (flight[index]) begin
      if (int'(flight[index].look.trk) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Present one lookup and wait for its first action
  task automatic lookup_once(input int line, input int agent, input req_op_e opcode,
                             input bit install, input int target, input bit settle = 1'b1);
    int acts_before;
    directed.push_back(directed_look(line, agent, opcode, install, target));
    acts_before = acts;
    for (int wait_cycles = 0; wait_cycles < 400 && acts == acts_before; wait_cycles++) begin
      @(negedge clk);
    end
    if (acts == acts_before) fail($sformatf("directed lookup of line %0d got no action", line));
    repeat (2) @(negedge clk);

    // Wait for the replays of a lookup that is not expected to wait on busy ways
    // A replay can replay again, for example a sweep followed by an error eviction in its set, so
    // the wait lasts until no replay of the line is waiting, presented or in flight.
    if (settle) begin
      for (int wait_cycles = 0; wait_cycles < 400 && replaying(line); wait_cycles++) begin
        @(negedge clk);
      end
      repeat (6) @(negedge clk);
      if (wait_replay[line] || flight.size() > 0) fail($sformatf("line %0d still replays", line));
    end
  endtask

  // Send a lookup and a stashing write of another line three cycles behind it
  // The write then enters HP1 while the first lookup is in HP4. Any closer, it would
  // still be in HP1 or HP2 when the first lookup's HP3 looks for an idle way, which makes
  // the write's way busy.
  task automatic lookup_then_write(input int first, input int agent, input req_op_e opcode,
                                   input int line, input int target);
    int accept_before;
    accept_before = last_accept[first];
    directed.push_back(directed_look(first, agent, opcode, 1'b0, -1));
    for (int wait_cycles = 0; wait_cycles < 400; wait_cycles++) begin
      @(negedge clk);
      #2;
      if (last_accept[first] != accept_before && cycle >= last_accept[first] + 2) break;
    end
    directed.push_back(directed_look(line, NUM_CA, REQ_WR_FULL, 1'b0, target));
  endtask

  // Pick a line of a set that the filter does not hold
  // A full write invalidates a held line when every line of the set is in the filter.
  task automatic absent_line(input int set, input int except, input int except_too,
                             output int chosen);
    chosen = NO_LINE;
    for (int line = 0; line < LINES && chosen == NO_LINE; line++) begin
      if (line_set[line] == set && !in_f[line] && line != except && line != except_too
          && line_free(line)) begin
        chosen = line;
      end
    end
    for (int line = 0; line < LINES && chosen == NO_LINE; line++) begin
      if (line_set[line] == set && line != except && line != except_too && line_free(line)
          && !state_lost[line]
          && !tag_lost[line]) begin
        lookup_once(line, NUM_CA, REQ_WR_FULL, 1'b0, -1);
        drain();
        if (!in_f[line]) chosen = line;
      end
    end
    if (chosen == NO_LINE) fail($sformatf("no absent line in set %0d", set));
  endtask

  // Wait until a line has no lookup or tracker
  task automatic wait_line(input int line);
    for (int wait_cycles = 0; wait_cycles < 400; wait_cycles++) begin
      @(negedge clk);
      if (line_free(line) && flight.size() == 0 && directed.size() == 0) return;
    end
    fail($sformatf("line %0d stayed busy", line));
  endtask

  // Pick a set without errors or poisoned ways
  function automatic int clean_set(input int skip);
    for (int index = 0; index < USED_SETS; index++) begin
      int set;
      bit clean;
      set = index * 3 % SETS;
      clean = set != skip;
      for (int way = 0; way < SF_WAYS; way++) begin
        int other;
        other = way_line[set][way];
        if (other == POISONED || (other >= 0 && (state_lost[other] || tag_lost[other]))) clean = 0;
      end
      if (clean) return set;
    end
    return -1;
  endfunction

  // Clear the poisoned ways before the corners drain
  // A miss never takes a poisoned way (Filter replacement), and only the poisoned-way clear
  // returns one to invalid (Maintenance). Partition 2 masks the single way 12, so once way 12 of
  // a set is poisoned its misses there are served in I until the clear. As the Errors section
  // asks of software, the lost lines still held are swept from the agents first.
  task automatic clear_poison();
    int poisoned;
    int swept;
    int errors_before;
    bit done;
    new_traffic = 1'b0;
    poisoned = 0;
    swept = 0;
    foreach (way_line[set, way]) poisoned += int'(way_line[set][way] == POISONED);

    // Sweep held lines of poisoned sets with a read of their own
    for (int line = 0; line < LINES; line++) begin
      bit poisoned_set;
      poisoned_set = 1'b0;
      for (int way = 0; way < SF_WAYS; way++) begin
        poisoned_set |= way_line[line_set[line]][way] == POISONED;
      end
      if (poisoned_set && !in_f[line] && holders_of(line) != '0 && line_free(line)) begin
        directed.push_back(directed_look(line, NUM_CA, REQ_RD_ONCE, 1'b0, -1));
        swept++;
      end
    end
    for (int wait_cycles = 0; wait_cycles < 2000 && directed.size() > 0; wait_cycles++) begin
      @(negedge clk);
    end
    repeat (40) @(negedge clk);
    for (int line = 0; line < LINES; line++) begin
      if (!in_f[line] && holders_of(line) != '0) begin
        for (int way = 0; way < SF_WAYS; way++) begin
          if (way_line[line_set[line]][way] == POISONED) begin
            fail($sformatf("lost line %0d still held before the poisoned-way clear", line));
            break;
          end
        end
      end
    end

    // Run the clear between lookups
    quiesce();
    $display("cycle %0d: poisoned-way clear of %0d ways after sweeping %0d lines", cycle, poisoned,
             swept);
    errors_before = error_victims;
    clearing = 1'b1;
    maint.poison_clear_start = 1'b1;
    @(negedge clk);
    maint.poison_clear_start = 1'b0;
    done = 1'b0;
    for (int wait_cycles = 0; wait_cycles < 400 && !done; wait_cycles++) begin
      @(negedge clk);
      done = sf_status.poison_clear_done;
    end
    if (!done) fail("poisoned-way clear did not finish");
    repeat (12) @(negedge clk);
    clearing = 1'b0;
    $display("cycle %0d: clear done, %0d error victims of idle lost ways", cycle,
             error_victims - errors_before);
    if (sf_status.poison_count != '0) begin
      fail($sformatf("%0d poisoned ways left after the clear", sf_status.poison_count));
    end
    foreach (way_line[set, way]) begin
      if (way_line[set][way] == POISONED) way_line[set][way] = NO_LINE;
    end
    traffic_on = 1'b1;
  endtask

  // Serve misses of partition 2 in a set whose single masked way 12 is poisoned
  // Each miss sweeps its own line and must then be served from memory in I, with no entry, no
  // victim and no reservation, well before the poisoned-way clear runs.
  task automatic poisoned_mask_misses(output int set);
    int held;
    int other;
    int reader;
    int started;
    int served_before;
    req_op_e misses[3] = '{REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE};
    set = clean_set(-1);
    absent_line(set, NO_LINE, NO_LINE, held);
    absent_line(set, held, NO_LINE, other);
    $display("cycle %0d: set %0d, poisoning way 12 (line %0d) and line %0d", cycle, set, held,
             other);
    lookup_once(held, 12, REQ_RD_SHARED, 1'b0, -1);
    lookup_once(other, 1, REQ_RD_SHARED, 1'b0, -1);
    wait_line(held);
    wait_line(other);
    if (!in_f[held] || way_of[held] != 12) fail("line of partition 2 not in way 12");

    // Pick the first miss now, because a write that makes a line absent would write the row
    absent_line(set, held, other, reader);
    repeat (12) @(negedge clk);

    // Lose both tag words, which poisons both ways
    flip_row_bits(set, way_of[held] * WAY_CODE_W + STATE_CODE_W + 3,
                  way_of[held] * WAY_CODE_W + STATE_CODE_W + 9);
    flip_row_bits(set, way_of[other] * WAY_CODE_W + STATE_CODE_W + 4,
                  way_of[other] * WAY_CODE_W + STATE_CODE_W + 11);
    way_line[set][way_of[held]] = POISONED;
    way_line[set][way_of[other]] = POISONED;
    in_f[held] = 1'b0;
    in_f[other] = 1'b0;

    // Send a read, a read unique and an upgrade of partition 2
    // The first miss finds the poisoning and logs it once as code 4, and its replay after the
    // sweep logs nothing. A miss served in I logs nothing (Poisoned way mask), so the later
    // misses log no row error.
    watch_set = set;
    watch_log.delete();
    foreach (misses[index]) begin
      if (index > 0) absent_line(set, held, other, reader);
      served_before = uncached_reads;
      started = cycle;
      if (index > 0) watch_log.delete();
      lookup_once(reader, 13, misses[index], 1'b0, -1);
      if (index == 0) begin
        if (watch_log.size() != 1 || watch_log[0].code != 4) begin
          fail($sformatf("poisoning of the masked way logged %0d times, want once as code 4",
                         watch_log.size()));
        end
      end else if (watch_log.size() != 0) begin
        fail($sformatf("%s of line %0d served in I logged %0d row errors, first as code %0d",
                       misses[index].name(), reader, watch_log.size(), watch_log[0].code));
      end
      $display("cycle %0d: %0d row errors logged for set %0d", cycle, watch_log.size(), set);
      $display("cycle %0d: %s of line %0d ended as %s %s after %0d cycles", cycle,
               misses[index].name(), reader, last_kind[reader].name(), last_grant[reader].name(),
               cycle - started);
      if (uncached_reads != served_before + 1) begin
        fail($sformatf("%s of line %0d was not served in I", misses[index].name(), reader));
      end
      if (last_kind[reader] != ACT_READ_MEM || last_grant[reader] != ST_I || last_record[reader]
          || last_victim[reader] || in_f[reader]) begin
        fail($sformatf("%s of line %0d ended as %s %s, record %0d, victim %0d", misses[index].name(),
                       reader, last_kind[reader].name(), last_grant[reader].name(),
                       last_record[reader], last_victim[reader]));
      end
      if (cycle - started > 200) fail($sformatf("%s of line %0d took %0d cycles",
                                                misses[index].name(), reader, cycle - started));
      if (resv[0].valid && resv[0].end_at < 0 && resv[0].trk == reader) begin
        fail($sformatf("%s of line %0d took the set reservation", misses[index].name(), reader));
      end
      wait_line(reader);
    end
    watch_set = -1;

    // Let a miss of partition 0 in the same set still take a way
    absent_line(set, held, other, reader);
    lookup_once(reader, 1, REQ_RD_SHARED, 1'b0, -1);
    if (!in_f[reader] || !cfg.way_mask[0][way_of[reader]]) fail("partition 0 miss beside the poisoned way took no way");
    wait_line(reader);
  endtask

  // Let partition 2 take its way again once the clear has run
  task automatic poisoned_mask_cleared(input int set);
    int reader;
    absent_line(set, NO_LINE, NO_LINE, reader);
    lookup_once(reader, 12, REQ_RD_SHARED, 1'b0, -1);
    if (!in_f[reader] || way_of[reader] != 12) fail("partition 2 miss after the clear did not take way 12");
    if (last_grant[reader] != ST_E) fail("partition 2 miss after the clear was not granted E");
    wait_line(reader);
  endtask

  // Drive the install corners directly
  // Partition 2 has the single way 12, so one held line makes its mask busy.
  task automatic stash_corners();
    int set;
    int held;
    int install_line;
    int reserving;
    int count_before;
    int behind_before;
    int events_before;
    int poisoned_set;
    $display("cycle %0d: stash corner cases", cycle);
    avail_steady = 1'b1;
    avail_hold = 0;
    cfg.stash_enable = '1;
    drain();
    poisoned_mask_misses(poisoned_set);
    clear_poison();
    drain();
    poisoned_mask_cleared(poisoned_set);

    // Cancel an install while every masked way is busy
    set = clean_set(-1);
    absent_line(set, NO_LINE, NO_LINE, held);
    absent_line(set, held, NO_LINE, install_line);
    absent_line(set, held, install_line, reserving);
    $display("cycle %0d: set %0d, held line %0d, install line %0d, reserving line %0d", cycle, set,
             held, install_line, reserving);
    long_hold = 1'b1;
    lookup_once(held, 12, REQ_RD_SHARED, 1'b0, 0);
    long_hold = 1'b0;
    if (!in_f[held] || way_of[held] != 12) fail("held line not in way 12");
    count_before = cancel_busy;
    lookup_once(install_line, 13, REQ_RD_UNIQUE, 1'b1, 13);
    if (cancel_busy != count_before + 1) fail("install on a busy mask was not cancelled");
    wait_line(install_line);

    // Cancel an install whose only idle way is reserved for another lookup
    lookup_once(reserving, 12, REQ_RD_SHARED, 1'b0, 0, 1'b0);
    if (!resv[0].valid || resv[0].trk != reserving) fail("no reservation taken for the busy set");
    end_at[held] = cycle + 1;
    repeat (4) @(negedge clk);
    count_before = cancel_reserved;
    lookup_once(install_line, 13, REQ_RD_UNIQUE, 1'b1, 13);
    if (cancel_reserved != count_before + 1) fail("install took a reserved way");
    drain();
    if (!in_f[reserving]) fail("reserving lookup did not take its way");

    // Cancel an install beside a busy way with a lost state word
    set = clean_set(set);
    absent_line(set, NO_LINE, NO_LINE, held);
    absent_line(set, held, NO_LINE, install_line);
    $display("cycle %0d: set %0d, held line %0d, install line %0d", cycle, set, held,
             install_line);
    long_hold = 1'b1;
    lookup_once(held, 1, REQ_RD_SHARED, 1'b0, 0);
    long_hold = 1'b0;
    repeat (12) @(negedge clk);
    flip_row_bits(set, way_of[held] * WAY_CODE_W + 3, way_of[held] * WAY_CODE_W + 4);
    state_lost[held] = 1'b1;
    count_before = stash_refused[2];
    lookup_once(install_line, NUM_CA, REQ_WR_FULL, 1'b0, 2);
    if (stash_refused[2] != count_before + 1) fail("stash went ahead beside a lost word");
    wait_line(install_line);
    count_before = cancel_error;
    lookup_once(install_line, 2, REQ_RD_UNIQUE, 1'b1, 2);
    if (cancel_error != count_before + 1) fail("install beside a lost word was not cancelled");
    wait_line(install_line);

    // Cancel again once the lost way is idle, without an error eviction
    end_at[held] = cycle + 1;
    repeat (4) @(negedge clk);
    count_before = cancel_error;
    lookup_once(install_line, 2, REQ_RD_UNIQUE, 1'b1, 2);
    if (cancel_error != count_before + 1) fail("install beside an idle lost word was not cancelled");
    drain();

    // Refuse the stash of a write replayed behind its own line's error victim
    set = clean_set(-1);
    absent_line(set, NO_LINE, NO_LINE, held);
    lookup_once(held, 1, REQ_RD_SHARED, 1'b0, 0);
    wait_line(held);
    repeat (12) @(negedge clk);
    flip_row_bits(set, way_of[held] * WAY_CODE_W + 3, way_of[held] * WAY_CODE_W + 4);
    state_lost[held] = 1'b1;
    count_before = stash_refused[3];
    lookup_once(held, NUM_CA, REQ_WR_FULL, 1'b0, 2);
    if (stash_refused[3] != count_before + 1) fail("stash of a write behind its error victim went ahead");
    drain();

    // Let the stash of a write replayed behind an ordinary victim of its line go ahead
    // The miss of another line in partition 2 evicts the held line from way 12 while the write
    // follows it down the pipeline.
    set = clean_set(-1);
    absent_line(set, NO_LINE, NO_LINE, held);
    absent_line(set, held, NO_LINE, install_line);
    $display("cycle %0d: set %0d, write of line %0d behind its ordinary victim", cycle, set, held);
    lookup_once(held, 12, REQ_RD_SHARED, 1'b0, 0);
    if (!in_f[held] || way_of[held] != 12) fail("held line not in way 12");
    wait_line(held);
    repeat (12) @(negedge clk);
    count_before = stash_go_count;
    behind_before = stash_behind_ordinary;
    lookup_then_write(install_line, 12, REQ_RD_SHARED, held, 2);
    drain();
    if (stash_behind_ordinary != behind_before + 1) begin
      fail("write was not replayed behind the ordinary victim of its line");
    end
    if (stash_go_count != count_before + 1) begin
      fail("stash of a write behind an ordinary victim of its line was dropped");
    end

    // Refuse the stash of a write replayed behind an error victim that another lookup made
    set = clean_set(-1);
    absent_line(set, NO_LINE, NO_LINE, held);
    absent_line(set, held, NO_LINE, install_line);
    $display("cycle %0d: set %0d, write of line %0d behind its error victim", cycle, set, held);
    lookup_once(held, 1, REQ_RD_SHARED, 1'b0, 0);
    wait_line(held);
    repeat (12) @(negedge clk);
    flip_row_bits(set, way_of[held] * WAY_CODE_W + 3, way_of[held] * WAY_CODE_W + 4);
    state_lost[held] = 1'b1;
    count_before = stash_refused[3];
    behind_before = stash_behind_error;
    lookup_then_write(install_line, NUM_CA, REQ_RD_ONCE, held, 2);
    drain();
    if (stash_behind_error != behind_before + 1) begin
      fail("write was not replayed behind the error victim of its line");
    end
    if (stash_refused[3] != count_before + 1) begin
      fail("stash of a write behind an error victim of its line went ahead");
    end

    // Let a write and an install right behind an error eviction of their set go ahead
    // Each enters HP3 while the eviction in HP4 frees the lost way, so it must judge the row that
    // the eviction writes, not the lost word that its own read found.
    for (int pass = 0; pass < 2; pass++) begin
      bit install;
      int evicting;
      int follower;
      int errors_before;
      int accept_before;
      string follower_kind;
      install = pass == 1;
      set = clean_set(-1);
      absent_line(set, NO_LINE, NO_LINE, held);
      absent_line(set, held, NO_LINE, evicting);
      absent_line(set, held, evicting, follower);
      follower_kind = install ? "install" : "stashing write";
      $display("cycle %0d: set %0d, %s of line %0d behind the error eviction of line %0d", cycle,
               set, follower_kind, follower, held);
      lookup_once(held, 1, REQ_RD_SHARED, 1'b0, 0);
      wait_line(held);
      repeat (12) @(negedge clk);
      flip_row_bits(set, way_of[held] * WAY_CODE_W + 3, way_of[held] * WAY_CODE_W + 4);
      state_lost[held] = 1'b1;
      errors_before = error_victims;
      count_before = install ? installs : stash_go_count;
      accept_before = last_accept[follower];
      directed.push_back(directed_look(evicting, NUM_CA, REQ_RD_ONCE, 1'b0, -1));
      if (install) directed.push_back(directed_look(follower, 2, REQ_RD_UNIQUE, 1'b1, 2));
      else directed.push_back(directed_look(follower, NUM_CA, REQ_WR_FULL, 1'b0, 2));
      for (int wait_cycles = 0; wait_cycles < 400 && last_accept[follower] == accept_before;
           wait_cycles++) begin
        @(negedge clk);
      end
      if (last_accept[follower] != last_accept[evicting] + 1) begin
        fail("lookup behind the error eviction was not accepted in the next cycle");
      end
      drain();
      if (error_victims != errors_before + 1) fail("lost way was not evicted");
      if (install && installs != count_before + 1) begin
        fail("install behind the error eviction of its set was cancelled");
      end
      if (!install && stash_go_count != count_before + 1) begin
        fail("stash of a write behind the error eviction of its set was refused");
      end
    end

    // Refuse a write and cancel an install right behind an error eviction that leaves a lost way
    // The eviction frees one lost way while a second, busy way keeps its lost word, so the row
    // that HP4 writes still holds an error.
    for (int pass = 0; pass < 2; pass++) begin
      bit to_install;
      int busy_line;
      int evict_line;
      int next_line;
      int victims_before;
      int accepted_before;
      int lines[$];
      string next_kind;
      to_install = pass == 1;
      set = clean_set(-1);
      lines.delete();
      for (int line = 0; line < LINES && lines.size() < 4; line++) begin
        if (line_set[line] == set && line_free(line) && !state_lost[line] && !tag_lost[line]) begin
          if (in_f[line]) begin
            lookup_once(line, NUM_CA, REQ_WR_FULL, 1'b0, -1);
            drain();
          end
          if (!in_f[line]) lines.push_back(line);
        end
      end
      if (lines.size() < 4) begin
        fail($sformatf("no four absent lines in set %0d", set));
        break;
      end
      held = lines[0];
      evict_line = lines[1];
      next_line = lines[2];
      busy_line = lines[3];
      lookup_once(held, 1, REQ_RD_SHARED, 1'b0, 0);
      wait_line(held);
      long_hold = 1'b1;
      lookup_once(busy_line, 3, REQ_RD_SHARED, 1'b0, 0);
      long_hold = 1'b0;
      if (!in_f[busy_line] || !in_f[held] || in_f[evict_line] || in_f[next_line]) begin
        fail("lines of the eviction beside a busy lost way not in place");
      end
      next_kind = to_install ? "install" : "stashing write";
      $display("cycle %0d: set %0d, %s of line %0d behind the eviction of line %0d, line %0d busy",
               cycle, set, next_kind, next_line, held, busy_line);
      repeat (12) @(negedge clk);
      flip_row_bits(set, way_of[held] * WAY_CODE_W + 3, way_of[held] * WAY_CODE_W + 4);
      state_lost[held] = 1'b1;
      flip_row_bits(set, way_of[busy_line] * WAY_CODE_W + 3, way_of[busy_line] * WAY_CODE_W + 4);
      state_lost[busy_line] = 1'b1;
      victims_before = error_victims;
      count_before = to_install ? cancel_error : stash_refused[2];
      accepted_before = last_accept[next_line];
      directed.push_back(directed_look(evict_line, NUM_CA, REQ_RD_ONCE, 1'b0, -1));
      if (to_install) directed.push_back(directed_look(next_line, 2, REQ_RD_UNIQUE, 1'b1, 2));
      else directed.push_back(directed_look(next_line, NUM_CA, REQ_WR_FULL, 1'b0, 2));
      for (int wait_cycles = 0; wait_cycles < 400 && last_accept[next_line] == accepted_before;
           wait_cycles++) begin
        @(negedge clk);
      end
      if (last_accept[next_line] != last_accept[evict_line] + 1) begin
        fail("lookup behind the eviction beside a busy lost way was not accepted next");
      end
      wait_line(next_line);
      if (error_victims != victims_before + 1) fail("idle lost way was not evicted");
      if (to_install && cancel_error != count_before + 1) begin
        fail("install behind an error eviction that left a lost way was not cancelled");
      end
      if (!to_install && stash_refused[2] != count_before + 1) begin
        fail("stash of a write behind an error eviction that left a lost way went ahead");
      end
      end_at[busy_line] = cycle + 1;
      drain();
    end

    // Drop the stash and cancel the install beside a lost tag XOR word
    // The write and the cancel each write the row, which recomputes the XOR word.
    set = clean_set(-1);
    absent_line(set, NO_LINE, NO_LINE, install_line);
    $display("cycle %0d: set %0d, tag XOR word lost, install line %0d", cycle, set, install_line);
    drain();
    repeat (12) @(negedge clk);
    flip_row_bits(set, XOR_LSB + 3, XOR_LSB + 9);
    xor_lost[set] = 1'b1;
    count_before = stash_refused[2];
    events_before = event_tag_rebuilt;
    lookup_once(install_line, NUM_CA, REQ_WR_FULL, 1'b0, 2);
    xor_lost[set] = 1'b0;
    if (stash_refused[2] != count_before + 1) fail("stash went ahead beside a lost tag XOR word");
    if (event_tag_rebuilt != events_before + 1) fail("lost tag XOR word of the write not reported");
    wait_line(install_line);
    repeat (12) @(negedge clk);
    flip_row_bits(set, XOR_LSB + 4, XOR_LSB + 11);
    xor_lost[set] = 1'b1;
    count_before = cancel_error;
    events_before = event_tag_rebuilt;
    lookup_once(install_line, 2, REQ_RD_UNIQUE, 1'b1, 2);
    xor_lost[set] = 1'b0;
    if (cancel_error != count_before + 1) fail("install beside a lost tag XOR word was not cancelled");
    if (event_tag_rebuilt != events_before + 1) fail("lost tag XOR word of the install not reported");
    wait_line(install_line);
    repeat (12) @(negedge clk);

    // Read the row again, which now holds a clean XOR word
    events_before = event_tag_rebuilt;
    lookup_once(install_line, NUM_CA, REQ_RD_ONCE, 1'b0, -1);
    if (event_tag_rebuilt != events_before) fail("tag XOR word still lost after the row was written");
    drain();

    // Cancel an install in a poisoned set
    set = -1;
    for (int index = 0; index < USED_SETS && set < 0; index++) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        if (way_line[index*3%SETS][way] == POISONED) set = index * 3 % SETS;
      end
    end
    if (set < 0) begin
      $display("cycle %0d: no poisoned set yet, poisoning one", cycle);
      inject_error(5);
      drain();
      for (int index = 0; index < USED_SETS && set < 0; index++) begin
        for (int way = 0; way < SF_WAYS; way++) begin
          if (way_line[index*3%SETS][way] == POISONED) set = index * 3 % SETS;
        end
      end
    end
    if (set < 0) begin
      fail("no poisoned set for the install corner");
    end else begin
      absent_line(set, NO_LINE, NO_LINE, install_line);
      count_before = stash_refused[2];
      lookup_once(install_line, NUM_CA, REQ_WR_PARTIAL, 1'b0, 3);
      drain();
      if (stash_refused[2] != count_before + 1) fail("stash of a write in a poisoned set went ahead");
      count_before = cancel_poison;
      lookup_once(install_line, 3, REQ_RD_UNIQUE, 1'b1, 3);
      if (cancel_poison != count_before + 1) fail("install in a poisoned set was not cancelled");
    end
    drain();
    avail_steady = 1'b0;
    new_traffic  = 1'b1;
  endtask

  // Run the scrub over every set once, one row a cycle
  // Clearing ENABLE after the last visit stops the walker before it takes another row.
  task automatic scrub_pass();
    int visits;
    visits = 0;
    maint.scrub_interval = 16'd0;
    maint.scrub_enable = 1'b1;
    for (int wait_cycles = 0; wait_cycles < 4000 && visits < SETS; wait_cycles++) begin
      @(negedge clk);
      if (dut.u_walk.advance && dut.u_walk.outstanding_kind == shn_sf_pkg::MAINT_SCRUB) visits++;
    end
    maint.scrub_enable = 1'b0;
    if (visits < SETS) fail($sformatf("scrub pass ended after %0d of %0d sets", visits, SETS));
    repeat (12) @(negedge clk);
  endtask

  // Scrub a row whose tag XOR word alone is lost, then a row whose state XOR word alone is lost
  // The first pass writes the row back, so the error is logged once, the second pass finds a clean
  // row, and a tag word lost later in the row is still rebuilt from the XOR word.
  task automatic scrub_xor_words();
    int set;
    int line;
    int victims_before;
    logic [ROW_CODE_W-1:0] clean_code;
    logic [ROW_CODE_W-1:0] code;
    avail_steady = 1'b1;
    avail_hold = 0;
    drain();

    // Write the row of a held line, which leaves every word of it clean
    set = clean_set(0);
    line = NO_LINE;
    for (int other = 0; other < LINES; other++) begin
      if (set >= 0 && line_set[other] == set && line_free(other) && !state_lost[other]
          && !tag_lost[other] && (line == NO_LINE || in_f[other])) begin
        line = other;
      end
    end
    if (line == NO_LINE) begin
      fail("no set and line for the scrub of a lost XOR word");
      return;
    end
    if (in_f[line]) lookup_once(line, NUM_CA, REQ_RD_ONCE, 1'b0, -1);
    else lookup_once(line, 0, REQ_RD_SHARED, 1'b0, -1);
    drain();
    if (!in_f[line]) begin
      fail($sformatf("line %0d not held for the scrub of a lost XOR word", line));
      return;
    end
    read_row_code(set, clean_code);
    $display("cycle %0d: set %0d, tag XOR word lost, line %0d in way %0d, two scrub passes", cycle,
             set, line, way_of[line]);

    // Lose the tag XOR word and scrub twice
    flip_row_bits(set, XOR_LSB + 5, XOR_LSB + 17);
    xor_lost[set] = 1'b1;
    watch_set = set;
    watch_log.delete();
    clearing = 1'b1;
    scrub_pass();
    read_row_code(set, code);
    if (code != clean_code) fail("scrub pass left the row with a lost tag XOR word");
    scrub_pass();
    xor_lost[set] = 1'b0;
    $display("cycle %0d: %0d row errors logged for set %0d", cycle, watch_log.size(), set);
    if (watch_log.size() != 1) begin
      fail($sformatf("%0d row errors logged for one lost tag XOR word", watch_log.size()));
    end
    foreach (watch_log[index]) begin
      if (watch_log[index].code != 3 || watch_log[index].way != 0 || watch_log[index].line != '0) begin
        fail($sformatf("lost tag XOR word logged as code %0d, way %0d, line %h",
                       watch_log[index].code, watch_log[index].way, watch_log[index].line));
      end
    end

    // Lose the tag word of the line, which the next pass rebuilds and evicts
    flip_row_bits(set, way_of[line] * WAY_CODE_W + STATE_CODE_W + 3,
                  way_of[line] * WAY_CODE_W + STATE_CODE_W + 9);
    tag_lost[line] = 1'b1;
    watch_log.delete();
    victims_before = error_victims;
    scrub_pass();
    if (error_victims != victims_before + 1 || in_f[line]) begin
      fail("lost tag word beside a rewritten XOR word was not rebuilt");
    end
    if (watch_log.size() != 1 || watch_log[0].code != 3 || watch_log[0].way != way_of[line]
        || watch_log[0].line != line_addr[line]) begin
      fail($sformatf("lost tag word of line %0d logged %0d times, first as code %0d", line,
                     watch_log.size(), watch_log.size() > 0 ? watch_log[0].code : 0));
    end
    drain();

    // Lose the state XOR word, which one pass writes back without a log entry
    read_row_code(set, clean_code);
    flip_row_bits(set, XOR_LSB + TAG_CODE_W + 2, XOR_LSB + TAG_CODE_W + 7);
    watch_log.delete();
    scrub_pass();
    read_row_code(set, code);
    if (code != clean_code) fail("scrub pass left the row with a lost state XOR word");
    if (watch_log.size() != 0) fail("lost state XOR word logged");
    clearing = 1'b0;
    watch_set = -1;
    drain();
    avail_steady = 1'b0;
    new_traffic  = 1'b1;
  endtask

  // Give a freed reservation to the oldest refused lookup, not the first to reach HP4
  // Partition 2 has the single way 12. The reserving lookup takes it and holds it, which frees
  // the reservation while the older refused lookup waits for its replay. A younger miss of the
  // set then reaches HP4 first and must queue behind it.
  task automatic reservation_order();
    int set;
    int held;
    int reserving;
    int older;
    int younger;
    $display("cycle %0d: reservation order", cycle);
    new_traffic = 1'b0;
    avail_steady = 1'b1;
    avail_hold = 0;
    drain();
    set = clean_set(-1);
    absent_line(set, NO_LINE, NO_LINE, held);
    absent_line(set, held, NO_LINE, reserving);
    absent_line(set, held, reserving, older);
    younger = NO_LINE;
    for (int line = 0; line < LINES && younger == NO_LINE; line++) begin
      if (line_set[line] == set && line != held && line != reserving && line != older
          && line_free(line) && !state_lost[line] && !tag_lost[line]) begin
        if (in_f[line]) begin
          lookup_once(line, NUM_CA, REQ_WR_FULL, 1'b0, -1);
          drain();
        end
        if (!in_f[line]) younger = line;
      end
    end
    if (younger == NO_LINE) fail($sformatf("no fourth absent line in set %0d", set));
    $display("cycle %0d: set %0d, held line %0d, reserving %0d, older %0d, younger %0d", cycle,
             set, held, reserving, older, younger);

    // Hold way 12, reserve it and refuse the older lookup behind the reservation
    long_hold = 1'b1;
    lookup_once(held, 12, REQ_RD_SHARED, 1'b0, 0);
    long_hold = 1'b0;
    if (!in_f[held] || way_of[held] != 12) fail("held line not in way 12");
    lookup_once(reserving, 12, REQ_RD_SHARED, 1'b0, 0, 1'b0);
    if (!resv[0].valid || resv[0].trk != reserving) fail("no reservation taken for the busy set");
    lookup_once(older, 13, REQ_RD_SHARED, 1'b0, 0, 1'b0);
    if (!refused_has(older)) fail("older lookup was not queued behind the reservation");

    // Keep the older lookup waiting while the reserving lookup takes way 12 and holds it
    for (int wait_cycles = 0; wait_cycles < 400 && !wait_replay[older]; wait_cycles++) begin
      @(negedge clk);
    end
    replay_at[older] = FOREVER;
    long_hold = 1'b1;
    end_at[held] = cycle + 1;
    for (int wait_cycles = 0; wait_cycles < 400 && !in_f[reserving]; wait_cycles++) begin
      @(negedge clk);
    end
    long_hold = 1'b0;
    if (!in_f[reserving] || way_of[reserving] != 12) fail("reserving lookup did not take way 12");
    repeat (4) @(negedge clk);
    if (busy.resv_valid) fail("reservation still held after its lookup proceeded");

    // Send the younger miss first; it finds way 12 busy and must not reserve
    lookup_once(younger, 12, REQ_RD_SHARED, 1'b0, 0, 1'b0);
    repeat (4) @(negedge clk);
    if (busy.resv_valid) fail("a younger lookup took the reservation ahead of an older one");
    if (!refused_has(younger) || refused[0] != older) fail("younger lookup not queued behind the older");
    if (resv[0].valid && resv[0].end_at < 0) fail("reference gave the reservation to a lookup");

    // Let the older lookup replay; it takes the reservation
    replay_at[older] = cycle;
    for (int wait_cycles = 0; wait_cycles < 400 && wait_replay[older]; wait_cycles++) begin
      @(negedge clk);
    end
    repeat (8) @(negedge clk);
    if (!resv[0].valid || resv[0].trk != older || resv[0].end_at >= 0) begin
      fail("older refused lookup did not take the freed reservation");
    end
    if (!busy.resv_valid || busy.resv_line != line_addr[reserving]) begin
      fail("filter does not hold the reservation on the reserving lookup's way");
    end

    // Give way 12 to the older lookup, which holds it, so that the younger one reserves next
    long_hold = 1'b1;
    end_at[reserving] = cycle + 1;
    for (int wait_cycles = 0; wait_cycles < 400 && !in_f[older] && !in_f[younger];
         wait_cycles++) begin
      @(negedge clk);
    end
    long_hold = 1'b0;
    if (!in_f[older] || way_of[older] != 12) fail("older lookup did not take way 12");
    for (int wait_cycles = 0; wait_cycles < 400 && !(resv[0].valid && resv[0].trk == younger);
         wait_cycles++) begin
      @(negedge clk);
    end
    if (!resv[0].valid || resv[0].trk != younger) fail("younger lookup did not reserve next");

    // Release way 12 to the younger lookup
    end_at[older] = cycle + 1;
    drain();
    if (!in_f[younger]) fail("younger lookup did not take way 12");
    avail_steady = 1'b0;
    new_traffic  = 1'b1;
  endtask

  // Send a miss of partition 2 that is refused, and hold back its replays
  task automatic refuse_held(input int line);
    directed.push_back(directed_look(line, 13, REQ_RD_SHARED, 1'b0, 0));
    for (int wait_cycles = 0; wait_cycles < 400 && !wait_replay[line]; wait_cycles++) begin
      @(negedge clk);
    end
    if (!wait_replay[line]) fail($sformatf("line %0d was not refused", line));
    replay_at[line] = FOREVER;
  endtask

  // Replay a waiting lookup once and hold back its next replay
  task automatic replay_held(input int line);
    replay_at[line] = cycle;
    for (int wait_cycles = 0; wait_cycles < 400 && wait_replay[line]; wait_cycles++) begin
      @(negedge clk);
    end
    for (int wait_cycles = 0; wait_cycles < 400 && replaying(line) && !wait_replay[line];
         wait_cycles++) begin
      @(negedge clk);
    end
    if (wait_replay[line]) replay_at[line] = FOREVER;
    repeat (4) @(negedge clk);
  endtask

  // Check the refusal order of the reference against the expected lines
  task automatic check_refused(input int first, input int second, input int third,
                               input string when);
    int expected[$];
    if (first != NO_LINE) expected.push_back(first);
    if (second != NO_LINE) expected.push_back(second);
    if (third != NO_LINE) expected.push_back(third);
    if (refused != expected) begin
      fail($sformatf("refusal order %p %s, expected %p", refused, when, expected));
    end
  endtask

  // Keep refused lookups in refusal order through held and freed reservations
  // Partition 2 has the single way 12. The first of three refused lookups is refused again while
  // the reservation is held and keeps its place. Once the reservation is free, the later two
  // replay first and are refused. A fourth is refused while the first holds the reservation, and
  // each freed reservation goes to the head of the order in turn (Set reservation).
  task automatic reservation_queue();
    int set;
    int chosen[$];
    int held;
    int reserving;
    int first;
    int second;
    int third;
    $display("cycle %0d: reservation queue", cycle);
    new_traffic = 1'b0;
    avail_steady = 1'b1;
    avail_hold = 0;
    drain();
    set = clean_set(-1);
    for (int line = 0; line < LINES && chosen.size() < 5; line++) begin
      if (line_set[line] == set && line_free(line) && !state_lost[line] && !tag_lost[line]) begin
        if (in_f[line]) begin
          lookup_once(line, NUM_CA, REQ_WR_FULL, 1'b0, -1);
          drain();
        end
        if (!in_f[line]) chosen.push_back(line);
      end
    end
    if (chosen.size() < 5) begin
      fail($sformatf("only %0d absent lines in set %0d", chosen.size(), set));
      return;
    end
    held = chosen[0];
    reserving = chosen[1];
    first = chosen[2];
    second = chosen[3];
    third = chosen[4];
    $display("cycle %0d: set %0d, held line %0d, reserving %0d, refused %0d, %0d, %0d", cycle, set,
             held, reserving, first, second, third);

    // Hold way 12, reserve it and refuse three lookups behind the reservation
    long_hold = 1'b1;
    lookup_once(held, 12, REQ_RD_SHARED, 1'b0, 0);
    long_hold = 1'b0;
    if (!in_f[held] || way_of[held] != 12) fail("held line not in way 12");
    lookup_once(reserving, 12, REQ_RD_SHARED, 1'b0, 0, 1'b0);
    if (!resv[0].valid || resv[0].trk != reserving) fail("no reservation taken for the busy set");
    refuse_held(first);
    refuse_held(second);
    refuse_held(third);
    check_refused(first, second, third, "after three refusals");

    // Refuse the first again while the reservation is held; it keeps its place
    replay_held(first);
    if (!wait_replay[first]) fail("first refused lookup proceeded while way 12 was held");
    check_refused(first, second, third, "after the first was refused again");

    // Let the reserving lookup take way 12 and hold it, which frees the reservation
    long_hold = 1'b1;
    end_at[held] = cycle + 1;
    for (int wait_cycles = 0; wait_cycles < 400 && !in_f[reserving]; wait_cycles++) begin
      @(negedge clk);
    end
    long_hold = 1'b0;
    if (!in_f[reserving] || way_of[reserving] != 12) fail("reserving lookup did not take way 12");
    repeat (4) @(negedge clk);
    if (busy.resv_valid) fail("reservation still held after its lookup proceeded");

    // Replay the third, then the second; neither may take the free reservation
    replay_held(third);
    if (!wait_replay[third] || busy.resv_valid) fail("third refused lookup took the reservation");
    replay_held(second);
    if (!wait_replay[second] || busy.resv_valid) fail("second refused lookup took the reservation");
    check_refused(first, second, third, "after the later two were refused again");

    // Give the free reservation to the first, then way 12 once the reserving lookup ends
    replay_held(first);
    if (!resv[0].valid || resv[0].trk != first || resv[0].end_at >= 0) begin
      fail("first refused lookup did not take the free reservation");
    end
    if (!busy.resv_valid || busy.resv_line != line_addr[reserving]) begin
      fail("filter does not hold the reservation for the first refused lookup");
    end
    check_refused(second, third, NO_LINE, "after the first reserved");

    // Refuse the held line's new miss behind the later two while the first holds the reservation
    refuse_held(held);
    check_refused(second, third, held, "after a fourth refusal");
    long_hold = 1'b1;
    end_at[reserving] = cycle + 1;
    replay_at[first] = cycle;
    for (int wait_cycles = 0; wait_cycles < 400 && !in_f[first]; wait_cycles++) begin
      @(negedge clk);
    end
    long_hold = 1'b0;
    if (!in_f[first] || way_of[first] != 12) fail("first refused lookup did not take way 12");
    repeat (4) @(negedge clk);
    if (busy.resv_valid) fail("reservation still held after the first refused lookup proceeded");

    // Replay the third first again; the second still reserves ahead of it
    replay_held(third);
    if (!wait_replay[third] || busy.resv_valid) fail("third refused lookup took the reservation");
    replay_held(second);
    if (!resv[0].valid || resv[0].trk != second || resv[0].end_at >= 0 || !busy.resv_valid
        || busy.resv_line != line_addr[first]) begin
      fail("second refused lookup did not take the free reservation");
    end
    check_refused(third, held, NO_LINE, "after the second reserved");
    long_hold = 1'b1;
    end_at[first] = cycle + 1;
    replay_at[second] = cycle;
    for (int wait_cycles = 0; wait_cycles < 400 && !in_f[second]; wait_cycles++) begin
      @(negedge clk);
    end
    long_hold = 1'b0;
    if (!in_f[second] || way_of[second] != 12) fail("second refused lookup did not take way 12");

    // Let the third reserve and take way 12, then the fourth
    replay_at[third] = cycle;
    for (int wait_cycles = 0; wait_cycles < 400 && !(resv[0].valid && resv[0].trk == third);
         wait_cycles++) begin
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
    if (!resv[0].valid || resv[0].trk != third) fail("third refused lookup did not reserve");
    if (!busy.resv_valid || busy.resv_line != line_addr[second]) begin
      fail("filter does not hold the reservation for the third refused lookup");
    end
    check_refused(held, NO_LINE, NO_LINE, "after the third reserved");
    long_hold = 1'b1;
    end_at[second] = cycle + 1;
    for (int wait_cycles = 0; wait_cycles < 400 && !in_f[third]; wait_cycles++) begin
      @(negedge clk);
    end
    long_hold = 1'b0;
    if (!in_f[third] || way_of[third] != 12) fail("third refused lookup did not take way 12");
    replay_at[held] = cycle;
    for (int wait_cycles = 0; wait_cycles < 400 && !(resv[0].valid && resv[0].trk == held);
         wait_cycles++) begin
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
    if (!resv[0].valid || resv[0].trk != held) fail("fourth refused lookup did not reserve last");
    if (!busy.resv_valid || busy.resv_line != line_addr[third]) begin
      fail("filter does not hold the reservation for the fourth refused lookup");
    end
    end_at[third] = cycle + 1;
    drain();
    if (!in_f[held] || way_of[held] != 12) fail("fourth refused lookup did not take way 12");
    if (busy.resv_valid) fail("reservation held after the queue emptied");
    check_refused(NO_LINE, NO_LINE, NO_LINE, "after the queue emptied");
    $display("cycle %0d: four refused lookups reserved in refusal order", cycle);
    avail_steady = 1'b0;
    new_traffic  = 1'b1;
  endtask

  // Measure hit lookups over a bank sequence
  // The one-bank sequence alternates between the two sets of bank 0 that the line pool uses, so
  // consecutive lookups read different rows of the same bank.
  task automatic measure_hits(input bit spread, output real rate);
    int chosen[SF_BANKS][$];
    int bank_sets[$];
    int by_set[2][$];

    // Finish pending replays and installs first, because an install can evict a chosen line
    drain();
    quiesce();
    repeat (80) @(negedge clk);

    // Bring idle lines of every bank into the filter, three in each set of bank 0
    for (int line = 0; line < LINES; line++) begin
      int bank;
      int same_set;
      bank = line_set[line] % SF_BANKS;
      same_set = 0;
      foreach (chosen[bank][index]) if (line_set[chosen[bank][index]] == line_set[line]) same_set++;
      if (chosen[bank].size() < (bank == 0 ? 6 : 2) && (bank != 0 || same_set < 3) && line_free(line)) begin
        chosen[bank].push_back(line);
        forced.push_back(line);
      end
    end
    new_traffic = 1'b0;
    traffic_on  = 1'b1;
    repeat (300) @(negedge clk);
    quiesce();
    repeat (40) @(negedge clk);
    order.delete();
    for (int bank = 0; bank < SF_BANKS; bank++) begin
      foreach (chosen[bank][index]) begin
        if (!in_f[chosen[bank][index]]) fail($sformatf("measurement line %0d not in the filter", chosen[bank][index]));
      end
    end
    if (spread) begin
      for (int round = 0; round < 100; round++) begin
        for (int bank = 0; bank < SF_BANKS; bank++) begin
          order.push_back(chosen[bank][round%2]);
        end
      end
    end else begin
      foreach (chosen[0][index]) begin
        if (!(line_set[chosen[0][index]] inside {bank_sets})) bank_sets.push_back(line_set[chosen[0][index]]);
      end
      if (bank_sets.size() != 2) fail($sformatf("bank 0 lines in %0d sets, expected 2", bank_sets.size()));
      foreach (chosen[0][index]) begin
        by_set[line_set[chosen[0][index]] == bank_sets[0] ? 0 : 1].push_back(chosen[0][index]);
      end
      if (by_set[0].size() < 3 || by_set[1].size() < 3) fail("too few bank 0 lines in a set");
      // Repeat a whole number of passes, so that no line comes back early at the wrap
      for (int round = 0; round < 120; round++) begin
        order.push_back(by_set[round%2][(round/2)%by_set[round%2].size()]);
      end
    end
    measured = 0;
    first_measured = -1;
    last_measured = 0;
    position = 0;
    only_hits = 1'b1;
    repeat (400) @(negedge clk);
    only_hits = 1'b0;
    rate = real'(measured) / real'(last_measured - first_measured + 1);
    quiesce();
    traffic_on  = 1'b1;
    new_traffic = 1'b1;
  endtask

  // Run the testbench side of every cycle
  always @(negedge clk) begin
    if (running) begin
      cycle++;
      drive();
      #1;
      observe();
    end
  end

  // Main sequence
  initial begin
    real spread_rate;
    real conflict_rate;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_line=%d", trace_line)) trace_line = -1;
    if (!$value$plusargs("cycles=%d", cycles_random)) cycles_random = 24000;
    void'($urandom(seed));
    $display("tb_sf: seed %0d, %0d random cycles, %0d sets, %0d pool vectors", seed, cycles_random,
             SETS, VECTORS);

    // Build a line pool that collides in a few sets
    for (int line = 0; line < LINES; line++) begin
      logic [LINE_W-1:0] tag;
      int set;
      int low;
      set = (line % USED_SETS) * 3 % SETS;
      tag = LINE_W'({$urandom(), $urandom()});
      tag = tag >> SET_BITS;
      low = (set ^ int'(tag[SET_BITS-1:0])) & (SETS - 1);
      line_addr[line] = (tag << SET_BITS) | LINE_W'(low);
      line_set[line] = set_of_line(line_addr[line]);
      if (line_set[line] != set) $display("line pool hash mismatch");
    end

    // Partitions and masks
    cfg = cfg_default();
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      cfg.agent_part[agent] = agent < 8 ? 2'd0 : agent < 12 ? 2'd1 : agent < 14 ? 2'd2 :
                              agent < 16 ? 2'd3 : PART_W'(agent - NUM_CA);
    end
    cfg.way_mask[0]   = 16'h00ff;
    cfg.way_mask[1]   = 16'h0ff0;
    cfg.way_mask[2]   = 16'h1000;
    cfg.way_mask[3]   = 16'he000;
    cfg.pool_limit[0] = 11'd6;
    cfg.pool_limit[1] = 11'd2;
    cfg.pool_limit[2] = 11'd1;
    cfg.pool_limit[3] = 11'd8;
    cfg.stash_enable  = 4'b0111;

    // Reference at reset
    for (int line = 0; line < LINES; line++) begin
      for (int ca = 0; ca < NUM_CA; ca++) st[line][ca] = I;
      in_f[line] = 1'b0;
      last_accept[line] = -100;
      rec_start[line] = FOREVER;
      rec_end[line] = -100;
      end_at[line] = FOREVER;
    end
    foreach (way_line[set, way]) way_line[set][way] = NO_LINE;
    foreach (age[set, node]) age[set][node] = 1'b0;
    plru_victims = 0;
    pool_free = VECTORS;
    look.valid = 1'b0;
    look.look = '0;
    vic.avail = '1;
    vic.next_vic = '0;
    vic.done = 1'b0;
    vic.done_vic = '0;

    maint = '0;

    // Reset and wait for the init walkers
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;
    while (!look.ready) begin
      @(negedge clk);
      cycle++;
      if (cycle > 100) begin
        fail("ready never rose after reset");
        break;
      end
    end
    $display("cycle %0d: init walkers done", cycle);
    running = 1'b1;

    // Random traffic with forced errors
    traffic_on = 1'b1;
    new_traffic = 1'b1;
    for (int block = 0; block < int'(cycles_random) / 500; block++) begin
      repeat (500) @(negedge clk);
      // Take the error kinds in turn, so that every seed injects each of them
      if (block % 3 == 2 || block == 20 || block == 45) begin
        inject_error((block == 20 || block == 45) ? 5 : (block / 3) % 5);
      end

      // Change the stash enables between lookups
      if (block % 4 == 1) begin
        quiesce();
        for (int part = 0; part < NUM_PARTS; part++) cfg.stash_enable[part] = $urandom_range(3) != 0;
        traffic_on = 1'b1;
      end
      if (block % 10 == 9) begin
        $display(
            "cycle %0d: %0d acts, %0d replays, %0d victims (%0d error, %0d sweep), %0d forwards, %0d pool vectors taken, %0d broadcast fallbacks, %0d errors",
            cycle, acts, replays, victims, error_victims, sweeps, forwards, pool_allocs,
            pool_fails, errors);
      end
    end

    stash_corners();
    scrub_xor_words();
    reservation_order();
    reservation_queue();

    // Stash checks and install outcomes
    $display("stash checks: %0d go, refused %0d disabled, %0d other partition, %0d filter error, %0d behind an error or sweep victim",
             stash_go_count, stash_refused[0], stash_refused[1], stash_refused[2], stash_refused[3]);
    $display("stashing writes replayed behind another lookup's victim: %0d ordinary, %0d error",
             stash_behind_ordinary, stash_behind_error);
    $display("installs: %0d installed (%0d with a victim), %0d no-victim replays, cancelled %0d busy, %0d reserved, %0d row error, %0d poisoned set",
             installs, install_victims, install_no_victim, cancel_busy, cancel_reserved,
             cancel_error, cancel_poison);
    if (stash_go_count == 0 || installs == 0 || install_victims == 0) fail("no stash installed");
    foreach (stash_refused[reason]) begin
      if (stash_refused[reason] == 0) fail($sformatf("no stash refused for reason %0d", reason));
    end
    if (cancel_busy == 0 || cancel_reserved == 0 || cancel_error == 0 || cancel_poison == 0) begin
      fail("an install cancel case was not reached");
    end
    $display("misses served in I with every masked way poisoned: %0d", uncached_reads);

    // Error events
    $display("error events: %0d error victims, %0d corrected rows after %0d single-bit errors",
             event_error_victims, event_corrected, injected_single);
    if (event_error_victims != error_victims) fail("error victim events do not match");
    $display("pool errors: %0d handled, %0d events", pool_errors, event_pool_errors);
    if (event_pool_errors != pool_errors) fail("pool error events do not match");
    if (injected_single > 0 && event_corrected == 0) fail("no corrected-error event");
    $display("lost state words of full-map entries: %0d vectors released", lost_state_releases);
    if (lost_state_releases == 0) fail("no full-map entry lost its state word");

    // Reset in mid-traffic, then present a lookup in the first cycle after reset
    repeat (300) @(negedge clk);
    running = 1'b0;
    rst_n   = 1'b0;
    repeat (3) @(negedge clk);
    reset_reference();
    $display("cycle %0d: reset in mid-traffic", cycle);
    present = '0;
    present.line = line_addr[0];
    present.part = cfg.agent_part[0];
    present.opcode = REQ_RD_SHARED;
    presenting = 1'b1;
    look.valid = 1'b1;
    look.look = present;
    rst_n = 1'b1;
    cycle = 0;
    running = 1'b1;
    @(posedge clk);
    #2;
    if (look.ready) fail("ready high in the first cycle after reset");
    repeat (3000) @(negedge clk);
    $display("cycle %0d: %0d acts after the reset, %0d errors", cycle, acts, errors);

    // Hit throughput
    for (int spread = 1; spread >= 0; spread--) begin
      real rate;
      measure_hits(spread == 1, rate);
      if (spread == 1) spread_rate = rate;
      else conflict_rate = rate;
    end
    $display("filter-hit lookups spread over banks: %0.2f per cycle", spread_rate);
    $display("filter-hit lookups in one bank: %0.2f per cycle", conflict_rate);
    if (spread_rate < 0.99) fail("spread hit rate below one per cycle");
    if (conflict_rate < 0.99) fail("one-bank hit rate below one per cycle");


    $display(
        "totals: %0d acts, %0d replays, %0d victims, %0d error victims, %0d sweeps, %0d forwards, %0d broadcast invalidations, %0d pool vectors, %0d fallbacks",
        acts, replays, victims, error_victims, sweeps, forwards, broadcasts_seen, pool_allocs,
        pool_fails);

    // Require enough evictions for the age check to mean something
    $display("pseudo-LRU order checked on %0d victims", plru_victims);
    if (plru_victims < 50) fail("fewer than 50 victims checked against the pseudo-LRU order");
    if (errors == 0 && acts > 1000) begin
      $display("PASS");
    end else begin
      $display("FAIL (%0d errors)", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #50000000;
    $display("FAIL: watchdog");
    $finish;
  end

endmodule
