// Tracker admission accounting

module shn_trk_admit
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned COUNT_W  = $clog2(TRACKERS + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [NUM_AGENTS-1:0][ PART_W-1:0] agent_part,
    input logic [ NUM_PARTS-1:0][    TRK_W:0] trk_min,
    input logic [NUM_AGENTS-1:0][NUM_QOS-1:0] waiting,

    // Fresh request that may be retried
    input  logic               fresh_valid,
    input  logic [AGENT_W-1:0] fresh_agent,
    input  logic               fresh_qos,
    output logic               fresh_admit,

    // Request resent on a reservation
    input  logic resv_valid,
    output logic resv_admit,

    // Credit grant offered by the retry engine
    input  logic               grant_valid,
    input  logic [AGENT_W-1:0] grant_agent,
    output logic               grant_accept,

    // Tracker end
    input logic               release_valid,
    input logic [AGENT_W-1:0] release_agent,

    // Reservations per agent and per partition, free count, counts valid
    output logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved,
    output logic [ NUM_PARTS-1:0][COUNT_W-1:0] part_held,
    output logic [   COUNT_W-1:0]              free_count,
    output logic                               primed
);

  // Signed widths of the sums and of the small per-cycle changes
  localparam int unsigned SUM_W = COUNT_W + 3;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned TREE = 32;
  localparam int unsigned IDLE_W = $clog2(NUM_AGENTS + 1);
  localparam int unsigned OUTCOMES = 4;

  // Clamps that keep every per-cycle change exact
  localparam int DEFICIT_CLAMP = 6;
  localparam int SLACK_CLAMP = 12;
  localparam int FREE_CLAMP = 4;

  // Decision flags of the next cycle
  typedef struct packed {
    logic                 slack_one;
    logic                 slack_two;
    logic                 slack_zero;
    logic                 free_one;
    logic                 free_two;
    logic [NUM_PARTS-1:0] short_one;
    logic [NUM_PARTS-1:0] short_two;
    logic [NUM_PARTS-1:0] even;
  } flags_t;

  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]             held;
  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]             held_next;
  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]             reserved_next;
  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]             taken;
  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]             taken_next;
  logic   [NUM_AGENTS-1:0]                             agent_none;
  logic   [NUM_AGENTS-1:0]                             agent_one;
  logic   [NUM_AGENTS-1:0]                             none_next;
  logic   [ NUM_PARTS-1:0][   COUNT_W-1:0]             part_held_next;
  logic   [   COUNT_W-1:0]                             free_next;
  logic   [           1:0]                             warmup;

  // Registered decision flags
  logic                                                slack_one;
  logic                                                slack_two;
  logic                                                slack_zero;
  logic                                                free_one;
  logic                                                free_two;
  logic   [ NUM_PARTS-1:0]                             short_one;
  logic   [ NUM_PARTS-1:0]                             short_two;
  logic   [ NUM_PARTS-1:0]                             even;

  // Pipelined sums: minimum less trackers beyond each agent's first, and what is owed
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]             deficit_base;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]             beyond_step;
  logic   [     SUM_W-1:0]                             owed_sum;
  logic   [    STEP_W-1:0]                             owed_sum_step;

  // Deficit and slack of this cycle
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]             deficit;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]             deficit_clamped;
  logic   [     SUM_W-1:0]                             slack;
  logic   [    STEP_W-1:0]                             slack_clamped;
  logic   [    STEP_W-1:0]                             free_clamped;
  logic   [     SUM_W-1:0]                             owed_now;
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]             owed_part;
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]             base_next;
  logic   [     SUM_W-1:0]                             owed_total;
  logic   [    IDLE_W-1:0]                             idle_count;

  // Agents waiting for grants
  logic   [ NUM_PARTS-1:0][NUM_AGENTS-1:0]             member;
  logic   [NUM_AGENTS-1:0][   NUM_QOS-1:0]             others_wait;
  logic   [NUM_AGENTS-1:0][   NUM_QOS-1:0]             others_waited;
  logic   [ NUM_PARTS-1:0]                             hold_excess;
  logic                                                blocked;

  // Events of this cycle
  logic   [    PART_W-1:0]                             grant_part;
  logic   [    PART_W-1:0]                             fresh_part;
  logic   [    PART_W-1:0]                             release_part;
  logic                                                grant_pool;
  logic                                                fresh_pool;
  logic   [ NUM_PARTS-1:0]                             pool_two;
  logic                                                grant_relief;
  logic                                                grant_free;
  logic                                                grant_cost;
  logic                                                grant_short;
  logic                                                grant_settles;
  logic                                                slack_ok;
  logic                                                fresh_none;
  logic                                                fresh_short;
  logic                                                fresh_relief;
  logic                                                fresh_take;
  logic                                                convert;
  logic   [ NUM_PARTS-1:0]                             give_back;

  // Per-partition and total changes, for each outcome and for the one taken
  logic   [  OUTCOMES-1:0][ NUM_PARTS-1:0][STEP_W-1:0] agents_steps;
  logic   [  OUTCOMES-1:0][ NUM_PARTS-1:0]             give_backs;
  logic   [  OUTCOMES-1:0]                             converts;
  logic   [  OUTCOMES-1:0][ NUM_PARTS-1:0][STEP_W-1:0] deficits_after;
  logic   [  OUTCOMES-1:0][    STEP_W-1:0]             owed_steps;
  logic   [  OUTCOMES-1:0][    STEP_W-1:0]             free_steps;
  flags_t [  OUTCOMES-1:0]                             flags;
  flags_t                                              flags_next;
  logic   [           1:0]                             outcome_taken;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]             agents_step;
  logic   [    STEP_W-1:0]                             owed_step;
  logic   [    STEP_W-1:0]                             free_step;

  // Owed part of a clamped deficit
  function automatic logic [STEP_W-1:0] positive(input logic [STEP_W-1:0] value);
    return $signed(value) > 0 ? value : '0;
  endfunction

  // Clamp a wide signed value into a small one
  function automatic logic [STEP_W-1:0] clamp(input logic [SUM_W-1:0] value, input int limit);
    if ($signed(value) > $signed(SUM_W'(limit))) begin
      return STEP_W'(limit);
    end else if ($signed(value) < -$signed(SUM_W'(limit))) begin
      return STEP_W'(-limit);
    end
    return STEP_W'(value);
  endfunction

  // Add up to 32 counts in a balanced tree
  function automatic logic [SUM_W-1:0] tree_sum(input logic [TREE-1:0][SUM_W-1:0] values);
    logic [TREE-1:0][SUM_W-1:0] level;
    level = values;
    for (int unsigned width = TREE / 2; width >= 1; width = width / 2) begin
      for (int unsigned index = 0; index < width; index++) begin
        level[index] = level[2*index] + level[2*index+1];
      end
    end
    return level[0];
  endfunction

  assign grant_part   = agent_part[grant_agent];
  assign fresh_part   = agent_part[fresh_agent];
  assign release_part = agent_part[release_agent];

  // Find other agents of the same partition waiting in each class
  // The waiting agents are registered once more here, which keeps the retry engine's queues
  // off the admission path.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        member[part][agent] = agent_part[agent] == PART_W'(part);
      end
    end
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        others_wait[agent][qos] = 1'b0;
        for (int unsigned other = 0; other < NUM_AGENTS; other++) begin
          if ((other != agent) && (agent_part[other] == agent_part[agent]) && waiting[other][qos]) begin
            others_wait[agent][qos] = 1'b1;
          end
        end
      end
    end
  end
  assign blocked = others_waited[fresh_agent][fresh_qos];

  // Find trackers held for partitions that are above their minimum
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      hold_excess[part] = (part_held[part] != '0) && !even[part];
      pool_two[part]    = part_held[part] > COUNT_W'(1);
    end
  end

  // Form this cycle's deficits and slack
  // The sums of the previous cycle plus that cycle's changes give the exact values now.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      deficit[part] = deficit_base[part] - {{(SUM_W - STEP_W) {beyond_step[part][STEP_W-1]}},
                                            beyond_step[part]} - SUM_W'(part_held[part]);
      deficit_clamped[part] = clamp(deficit[part], DEFICIT_CLAMP);
    end
    owed_now = owed_sum + {{(SUM_W - STEP_W) {owed_sum_step[STEP_W-1]}}, owed_sum_step};
    slack = SUM_W'(free_count) - owed_now;
    slack_clamped = clamp(slack, SLACK_CLAMP);
    free_clamped = clamp(SUM_W'(free_count), FREE_CLAMP);
  end

  // Accept a grant on a tracker held for its partition, or while everything owed stays covered
  // A reservation that settles an idle agent's reserve or counts towards a short minimum
  // takes any free tracker. While a raised minimum leaves more owed than is free, such
  // requests are served from freed trackers first, and the others wait.
  assign grant_pool = part_held[grant_part] != '0;
  assign grant_relief = agent_none[grant_agent] || short_one[grant_part];
  assign grant_accept = grant_valid && primed
                        && (grant_pool || slack_one || (grant_relief && free_one));
  assign grant_free = grant_accept && !grant_pool;
  assign grant_cost = grant_free && !grant_relief;
  assign grant_short = grant_free && !agent_none[grant_agent] && short_one[grant_part];

  // Admit a fresh request against what the grant left
  // A grant on a held tracker that settles an idle agent's reserve raises its partition's
  // shortfall by one, and if that partition was above its minimum it frees one of slack.
  assign grant_settles = grant_accept && grant_pool && agent_none[grant_agent];
  assign slack_ok = grant_cost ? slack_two
                               : slack_one || (grant_settles && !even[grant_part] && slack_zero);
  assign fresh_none = agent_none[fresh_agent] && !(grant_accept && (grant_agent == fresh_agent));
  always_comb begin
    fresh_short = short_one[fresh_part];
    if (grant_part == fresh_part) begin
      if (grant_short) begin
        fresh_short = short_two[fresh_part];
      end else if (grant_settles) begin
        fresh_short = even[fresh_part];
      end
    end
  end
  assign fresh_relief = fresh_none || fresh_short;

  // Take a tracker held for the partition first, unless the grant took the last one
  assign fresh_pool = (part_held[fresh_part] != '0)
                      && (pool_two[fresh_part]
                          || !(grant_accept && grant_pool && (grant_part == fresh_part)));
  assign fresh_admit = fresh_valid && primed && !blocked
                       && (fresh_pool || slack_ok
                           || (fresh_relief && (grant_free ? free_two : free_one)));

  // Admit on a reservation
  assign resv_admit = resv_valid && (reserved[fresh_agent] != '0);

  // Update per-agent counts
  // A request admitted on its reservation moves a tracker from reserved to held, so only a
  // fresh admission without one adds to what the agent has taken.
  assign fresh_take = fresh_admit && !resv_admit;

  always_comb begin
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      logic take_fresh;
      logic take_grant;
      logic give_up;
      take_fresh = fresh_take && (fresh_agent == AGENT_W'(agent));
      take_grant = grant_accept && (grant_agent == AGENT_W'(agent));
      give_up = release_valid && (release_agent == AGENT_W'(agent));
      held_next[agent] = held[agent]
                         + COUNT_W'((fresh_admit || resv_admit) && (fresh_agent == AGENT_W'(agent)))
                         - COUNT_W'(give_up);
      reserved_next[agent] = reserved[agent]
                             + COUNT_W'(take_grant)
                             - COUNT_W'(resv_admit && (fresh_agent == AGENT_W'(agent)));
      taken_next[agent] = taken[agent] + COUNT_W'(take_fresh) + COUNT_W'(take_grant)
                          - COUNT_W'(give_up);
      none_next[agent] = give_up ? (agent_one[agent] && !take_fresh && !take_grant)
                                   || (agent_none[agent] && (take_fresh != take_grant))
                                 : agent_none[agent] && !take_fresh && !take_grant;
    end
  end

  // Work out every outcome of the fresh request and the grant ahead of the decisions
  // Each outcome needs only the agents and flags, so the late decisions pick one at the end.
  for (genvar outcome = 0; outcome < OUTCOMES; outcome++) begin : g_outcome
    localparam logic TAKE_FRESH = outcome[0];
    localparam logic TAKE_GRANT = outcome[1];

    logic                             same_fresh_grant;
    logic                             same_fresh_release;
    logic                             same_grant_release;
    logic                             lose_fresh_none;
    logic                             lose_grant_none;
    logic                             gain_release_none;
    logic                             pool_taken;
    logic                             fresh_pooled;
    logic [   STEP_W-1:0]             idle_step;
    logic [NUM_PARTS-1:0][STEP_W-1:0] pool_step;
    logic [NUM_PARTS-1:0][STEP_W-1:0] deficit_pre;
    logic [NUM_PARTS-1:0][STEP_W-1:0] owed_change;
    logic [   STEP_W-1:0]             owed_total_step;
    logic [   STEP_W-1:0]             slack_after;
    logic [   STEP_W-1:0]             free_after;

    // Count the changes to the idle agents
    assign same_fresh_grant = TAKE_FRESH && TAKE_GRANT && (fresh_agent == grant_agent);
    assign same_fresh_release = TAKE_FRESH && release_valid && (fresh_agent == release_agent);
    assign same_grant_release = TAKE_GRANT && release_valid && (grant_agent == release_agent);
    assign lose_fresh_none = TAKE_FRESH && agent_none[fresh_agent];
    assign lose_grant_none = TAKE_GRANT && agent_none[grant_agent] && !same_fresh_grant;
    assign gain_release_none  = release_valid && agent_one[release_agent]
                                && !same_fresh_release && !same_grant_release;
    assign idle_step = STEP_W'(gain_release_none) - STEP_W'(lose_fresh_none)
                       - STEP_W'(lose_grant_none);
    assign pool_taken = TAKE_GRANT && grant_pool;
    assign fresh_pooled = TAKE_FRESH && (part_held[fresh_part] != '0)
                          && (pool_two[fresh_part] || !(pool_taken && (grant_part == fresh_part)));

    // Count the changes to the trackers beyond each agent's first
    // Per partition this is taken less released plus the change in idle agents.
    always_comb begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        agents_steps[outcome][part] = STEP_W'(TAKE_FRESH && (fresh_part == PART_W'(part)))
                                      + STEP_W'(TAKE_GRANT && (grant_part == PART_W'(part)))
                                      - STEP_W'(release_valid && (release_part == PART_W'(part)))
                                      + STEP_W'(gain_release_none && (release_part == PART_W'(part)))
                                      - STEP_W'(lose_fresh_none && (fresh_part == PART_W'(part)))
                                      - STEP_W'(lose_grant_none && (grant_part == PART_W'(part)));
      end
    end

    // Return one tracker a partition no longer needs, at most one a cycle
    always_comb begin
      give_backs[outcome] = '0;
      for (int part = NUM_PARTS - 1; part >= 0; part--) begin
        if (hold_excess[part] && !pool_taken && !fresh_pooled) begin
          give_backs[outcome] = '0;
          give_backs[outcome][part] = 1'b1;
        end
      end
    end

    // Hold an ended tracker for its partition
    // The tracker stays with a partition that would fall below its minimum, so the partition
    // keeps its minimum while its next requests are still on their way.
    always_comb begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        pool_step[part] = -STEP_W'(pool_taken && (grant_part == PART_W'(part)))
                          - STEP_W'(fresh_pooled && (fresh_part == PART_W'(part)))
                          - STEP_W'(give_backs[outcome][part]);
        deficit_pre[part] = deficit_clamped[part] - agents_steps[outcome][part] - pool_step[part];
      end
    end
    assign converts[outcome] = release_valid && ($signed(deficit_pre[release_part]) > 0);

    // Total what the outcome changes in what is owed and in the slack
    always_comb begin
      owed_total_step = idle_step;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        deficits_after[outcome][part] = deficit_pre[part]
            - STEP_W'(converts[outcome] && (release_part == PART_W'(part)));
        owed_change[part] = positive(deficits_after[outcome][part]) -
            positive(deficit_clamped[part]);
        owed_total_step = owed_total_step + owed_change[part];
      end
      owed_steps[outcome] = owed_total_step;
      free_steps[outcome] = STEP_W'(release_valid && !converts[outcome])
                            + STEP_W'(|give_backs[outcome]) - STEP_W'(TAKE_FRESH)
                            - STEP_W'(TAKE_GRANT && !grant_pool);
      free_steps[outcome] = free_steps[outcome] + STEP_W'(fresh_pooled);
      slack_after = slack_clamped + free_steps[outcome] - owed_total_step;
      free_after = free_clamped + free_steps[outcome];
      flags[outcome].slack_one = $signed(slack_after) >= 1;
      flags[outcome].slack_two = $signed(slack_after) >= 2;
      flags[outcome].slack_zero = $signed(slack_after) >= 0;
      flags[outcome].free_one = $signed(free_after) >= 1;
      flags[outcome].free_two = $signed(free_after) >= 2;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        flags[outcome].short_one[part] = $signed(deficits_after[outcome][part]) >= 1;
        flags[outcome].short_two[part] = $signed(deficits_after[outcome][part]) >= 2;
        flags[outcome].even[part] = $signed(deficits_after[outcome][part]) >= 0;
      end
    end
  end

  // Pick the outcome of the decisions
  assign outcome_taken = {grant_accept, fresh_take};
  assign agents_step = agents_steps[outcome_taken];
  assign give_back = give_backs[outcome_taken];
  assign convert = converts[outcome_taken];
  assign owed_step = owed_steps[outcome_taken];
  assign free_step = free_steps[outcome_taken];
  assign flags_next = flags[outcome_taken];

  assign free_next = free_count + {{(COUNT_W - STEP_W) {free_step[STEP_W-1]}}, free_step};

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      part_held_next[part] = part_held[part] + COUNT_W'(convert && (release_part == PART_W'(part)))
                             - COUNT_W'(grant_accept && grant_pool && (grant_part == PART_W'(part)))
                             - COUNT_W'(fresh_take && fresh_pool && (fresh_part == PART_W'(part)))
                             - COUNT_W'(give_back[part]);
    end
  end

  // Sum the trackers beyond each agent's first per partition
  // This sum and the owed sum below are a cycle old; the registered changes of that cycle
  // are added back above. The minimum is taken here too, so a new minimum applies a cycle
  // later.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic [TREE-1:0][SUM_W-1:0] extra;
      extra = '0;
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        if (member[part][agent] && !agent_none[agent]) begin
          extra[agent] = SUM_W'(taken[agent]) - SUM_W'(1);
        end
      end
      owed_part[part] = $signed(deficit[part]) > 0 ? deficit[part] : '0;
      base_next[part] = SUM_W'(trk_min[part]) - tree_sum(extra);
    end
  end

  // Total what is owed now
  always_comb begin
    idle_count = '0;
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      idle_count = idle_count + IDLE_W'(agent_none[agent]);
    end
    owed_total = (owed_part[0] + owed_part[1]) + (owed_part[2] + owed_part[3]) + SUM_W'(idle_count);
  end

  // Hold the counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held          <= '0;
      reserved      <= '0;
      taken         <= '0;
      agent_none    <= '1;
      agent_one     <= '0;
      part_held     <= '0;
      free_count    <= COUNT_W'(TRACKERS);
      deficit_base  <= '0;
      beyond_step   <= '0;
      owed_sum      <= '0;
      owed_sum_step <= '0;
      short_one     <= '0;
      short_two     <= '0;
      even          <= '0;
      others_waited <= '0;
      slack_one     <= 1'b0;
      slack_two     <= 1'b0;
      slack_zero    <= 1'b0;
      free_one      <= 1'b0;
      free_two      <= 1'b0;
      warmup        <= '0;
      primed        <= 1'b0;
    end else begin
      held          <= held_next;
      reserved      <= reserved_next;
      taken         <= taken_next;
      agent_none    <= none_next;
      part_held     <= part_held_next;
      free_count    <= free_next;
      deficit_base  <= base_next;
      owed_sum      <= owed_total;
      owed_sum_step <= owed_step;
      slack_one     <= flags_next.slack_one;
      slack_two     <= flags_next.slack_two;
      slack_zero    <= flags_next.slack_zero;
      free_one      <= flags_next.free_one;
      free_two      <= flags_next.free_two;
      short_one     <= flags_next.short_one;
      short_two     <= flags_next.short_two;
      even          <= flags_next.even;
      others_waited <= others_wait;

      // Record which agents now hold exactly one tracker
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        agent_one[agent] <= taken_next[agent] == COUNT_W'(1);
      end
      beyond_step <= agents_step;

      // Wait until the pipelined sums are formed
      // The sums of the reset state take two cycles, and the first flags from them one more.
      if (warmup != 2'd3) begin
        warmup <= warmup + 2'd1;
      end
      primed <= warmup == 2'd3;
    end
  end

endmodule
