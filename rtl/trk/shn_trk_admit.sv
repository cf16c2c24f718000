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

    // Fresh request that may be retried, or dropped while its pending retry count is full
    input  logic               fresh_valid,
    input  logic [AGENT_W-1:0] fresh_agent,
    input  logic               fresh_qos,
    input  logic               fresh_full,
    output logic               fresh_admit,

    // Request resent on a reservation
    input  logic resv_valid,
    output logic resv_admit,

    // Credit grant offered by the retry engine
    input  logic               grant_valid,
    input  logic [AGENT_W-1:0] grant_agent,
    output logic               grant_accept,

    // Tracker end, a cycle after the tracker ended, with the partition recorded at admission
    input logic               release_valid,
    input logic [AGENT_W-1:0] release_agent,
    input logic [ PART_W-1:0] release_part,

    // Reservations per agent and per partition, free count, counts valid
    output logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved,
    output logic [ NUM_PARTS-1:0][COUNT_W-1:0] part_held,
    output logic [   COUNT_W-1:0]              free_count,
    output logic                               primed
);

  // Signed widths of the sums and of the small per-cycle changes
  localparam int unsigned SUM_W = COUNT_W + 3;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned EXCESS_W = 2;
  localparam int unsigned TREE = 32;
  localparam int unsigned IDLE_W = $clog2(NUM_AGENTS + 1);
  localparam int unsigned OUTCOMES = 4;
  localparam int unsigned UNSENT_W = TXN_W + 1;

  // Clamps that keep every per-cycle change exact
  localparam int DEFICIT_CLAMP = 8;
  localparam int HELD_CLAMP = 8;
  localparam int SLACK_CLAMP = 12;
  localparam int FREE_CLAMP = 6;
  localparam int EXCESS_CLAMP = 2;

  // Decision flags of the next cycle
  typedef struct packed {
    logic                               slack_one;
    logic                               slack_two;
    logic                               free_one;
    logic                               free_two;
    logic [NUM_PARTS-1:0]               short_one;
    logic [NUM_PARTS-1:0]               short_two;
    logic [NUM_PARTS-1:0]               even;
    logic [NUM_PARTS-1:0]               gap_one;
    logic [NUM_PARTS-1:0]               pool_ready;
    logic [NUM_PARTS-1:0]               pool_two;
    logic [NUM_PARTS-1:0][EXCESS_W-1:0] excess;
  } flags_t;

  // Trackers of each agent by recorded partition, its reservations and its total
  logic   [NUM_AGENTS-1:0][ NUM_PARTS-1:0][ COUNT_W-1:0] held;
  logic   [NUM_AGENTS-1:0][ NUM_PARTS-1:0][ COUNT_W-1:0] held_next;
  logic   [NUM_AGENTS-1:0][ NUM_PARTS-1:0]               held_none;
  logic   [NUM_AGENTS-1:0][ NUM_PARTS-1:0]               held_one;
  logic   [NUM_AGENTS-1:0]                               resv_none;
  logic   [NUM_AGENTS-1:0]                               resv_one;
  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]               reserved_next;
  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]               taken;
  logic   [NUM_AGENTS-1:0][   COUNT_W-1:0]               taken_next;
  logic   [NUM_AGENTS-1:0]                               agent_none;
  logic   [NUM_AGENTS-1:0]                               agent_one;
  logic   [NUM_AGENTS-1:0]                               none_next;
  logic   [NUM_AGENTS-1:0][ NUM_PARTS-1:0]               first_in;
  logic   [NUM_AGENTS-1:0][ NUM_PARTS-1:0]               single_in;
  logic   [ NUM_PARTS-1:0][   COUNT_W-1:0]               part_held_next;
  logic   [   COUNT_W-1:0]                               free_next;
  logic   [   COUNT_W-1:0]                               unused;
  logic   [   COUNT_W-1:0]                               unused_next;

  // Retried requests not yet resent, per agent and class
  logic   [NUM_AGENTS-1:0][   NUM_QOS-1:0][UNSENT_W-1:0] unsent;
  logic   [NUM_AGENTS-1:0][   NUM_QOS-1:0][UNSENT_W-1:0] unsent_next;
  logic   [NUM_AGENTS-1:0][   NUM_QOS-1:0]               own_waiting;

  // Registered decision flags
  flags_t                                                now;

  // Pipelined sums: minimum less trackers beyond each agent's first, and what is owed
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]               gap_base;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]               beyond_step;
  logic   [     SUM_W-1:0]                               owed_sum;
  logic   [    STEP_W-1:0]                               owed_sum_step;

  // Shortfall without and with the held trackers, and slack of this cycle
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]               gap;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]               gap_clamped;
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]               deficit;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]               deficit_clamped;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]               held_clamped;
  logic   [     SUM_W-1:0]                               slack;
  logic   [    STEP_W-1:0]                               slack_clamped;
  logic   [    STEP_W-1:0]                               free_clamped;
  logic   [     SUM_W-1:0]                               owed_now;
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]               owed_part;
  logic   [ NUM_PARTS-1:0][     SUM_W-1:0]               base_next;
  logic   [     SUM_W-1:0]                               owed_total;
  logic   [    IDLE_W-1:0]                               idle_count;

  // Configuration seen last cycle, and the cycles since it changed
  logic   [NUM_AGENTS-1:0][    PART_W-1:0]               part_seen;
  logic   [ NUM_PARTS-1:0][       TRK_W:0]               min_seen;
  logic                                                  cfg_changed;
  logic   [           1:0]                               warmup;
  logic                                                  settled;

  // Agents waiting for grants
  logic   [ NUM_PARTS-1:0][NUM_AGENTS-1:0]               member;
  logic   [NUM_AGENTS-1:0][   NUM_QOS-1:0]               others_wait;
  logic   [NUM_AGENTS-1:0][   NUM_QOS-1:0]               others_waited;
  logic                                                  blocked;

  // Trackers returned this cycle
  logic   [ NUM_PARTS-1:0][           1:0]               give_back;
  logic   [    STEP_W-1:0]                               given_back;

  // Events of this cycle
  logic   [    PART_W-1:0]                               grant_part;
  logic   [    PART_W-1:0]                               fresh_part;
  logic                                                  grant_first;
  logic                                                  grant_relief;
  logic                                                  grant_rule;
  logic                                                  grant_pool;
  logic                                                  grant_cost;
  logic                                                  grant_drop;
  logic                                                  grant_short;
  logic                                                  grant_first_pool;
  logic                                                  fresh_pool;
  logic                                                  fresh_take;
  logic                                                  fresh_retry;
  logic                                                  convert;

  // Per-partition and total changes, for each outcome and for the one taken
  logic   [  OUTCOMES-1:0][ NUM_PARTS-1:0][  STEP_W-1:0] agents_steps;
  logic   [  OUTCOMES-1:0]                               converts;
  logic   [  OUTCOMES-1:0][    STEP_W-1:0]               owed_steps;
  logic   [  OUTCOMES-1:0][    STEP_W-1:0]               free_steps;
  logic   [  OUTCOMES-1:0][    STEP_W-1:0]               unused_steps;
  flags_t [  OUTCOMES-1:0]                               flags;
  flags_t                                                flags_next;
  logic   [           1:0]                               outcome_taken;
  logic   [ NUM_PARTS-1:0][    STEP_W-1:0]               agents_step;
  logic   [    STEP_W-1:0]                               owed_step;
  logic   [    STEP_W-1:0]                               free_step;
  logic   [    STEP_W-1:0]                               unused_step;

  // Outcome of a fresh request judged after a grant, taken or not
  typedef struct packed {
    logic none;
    logic first;
    logic relief;
    logic rule;
    logic ready;
    logic pool;
  } fresh_view_t;

  fresh_view_t [1:0] fresh_views;
  logic              fresh_ready;
  logic              fresh_rule;

  // Owed part of a clamped value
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

  // Held trackers beyond a minimum, up to the clamp
  function automatic logic [EXCESS_W-1:0] excess_of(input logic [STEP_W-1:0] held_count,
                                                    input logic [STEP_W-1:0] short_count);
    logic [STEP_W-1:0] above;
    logic [STEP_W-1:0] spare;
    above = -short_count;
    spare = $signed(held_count) < $signed(above) ? held_count : above;
    if ($signed(spare) <= 0) begin
      return '0;
    end else if ($signed(spare) >= $signed(STEP_W'(EXCESS_CLAMP))) begin
      return EXCESS_W'(EXCESS_CLAMP);
    end
    return EXCESS_W'(spare);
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

  assign grant_part = agent_part[grant_agent];
  assign fresh_part = agent_part[fresh_agent];

  // Pause admission while the sums follow a new minimum or partition map
  // The flags of the next cycles were formed under the old values, and a tracker taken on
  // them could leave the counts short, so nothing is taken until the sums have settled.
  assign cfg_changed = (agent_part != part_seen) || (trk_min != min_seen);
  assign primed = settled && !cfg_changed;

  // Find each agent's first and only tracker in every partition
  // A reservation counts under the agent's current partition, its trackers under the one
  // they were admitted in.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        member[part][agent] = agent_part[agent] == PART_W'(part);
        first_in[agent][part] = held_none[agent][part] && (!member[part][agent] || resv_none[agent]);
        single_in[agent][part] = member[part][agent]
                                 ? (held_one[agent][part] && resv_none[agent])
                                   || (held_none[agent][part] && resv_one[agent])
                                 : held_one[agent][part];
      end
    end
  end

  // Find other agents of the same partition waiting in each class
  // The waiting agents are registered once more here, which keeps the retry engine's queues
  // off the admission path.
  always_comb begin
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

  // Retry behind another agent's wait or behind the agent's own retried requests
  // The own count runs until the resend, not the grant, so that a request sent while the
  // grant crosses the fabric cannot overtake an older retried one.
  assign blocked = others_waited[fresh_agent][fresh_qos] || own_waiting[fresh_agent][fresh_qos];

  // Return up to two trackers held beyond a minimum, the lowest partition first
  // They are counted at the start of the cycle. The admission flags already count them as
  // free, so a return only moves them between the two counts.
  always_comb begin
    logic [1:0] left;
    left = 2'd2;
    given_back = '0;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      give_back[part] = now.excess[part] < left ? now.excess[part] : left;
      left = left - give_back[part];
      given_back = given_back + STEP_W'(give_back[part]);
    end
  end

  // Form this cycle's shortfalls and slack
  // The sums of the previous cycle plus that cycle's changes give the exact values now. The
  // slack counts the held trackers as unused and the shortfall without them, which equals
  // the free trackers plus those held beyond a minimum, less what is owed.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      gap[part] = gap_base[part] - {{(SUM_W - STEP_W) {beyond_step[part][STEP_W-1]}},
                                    beyond_step[part]};
      deficit[part] = gap[part] - SUM_W'(part_held[part]);
      gap_clamped[part] = clamp(gap[part], DEFICIT_CLAMP);
      deficit_clamped[part] = clamp(deficit[part], DEFICIT_CLAMP);
      held_clamped[part] = clamp(SUM_W'(part_held[part]), HELD_CLAMP);
    end
    owed_now = owed_sum + {{(SUM_W - STEP_W) {owed_sum_step[STEP_W-1]}}, owed_sum_step};
    slack = SUM_W'(unused) - owed_now;
    slack_clamped = clamp(slack, SLACK_CLAMP);
    free_clamped = clamp(SUM_W'(free_count), FREE_CLAMP);
  end

  // Accept a grant on a tracker held for its partition, or under the admission rule
  // A reservation that settles an idle agent's reserve or counts towards a short minimum
  // takes any free tracker. An agent's first tracker in a partition takes a held one only
  // when the rule refuses it, because a held tracker used as a first no longer counts
  // towards the minimum.
  assign grant_first = first_in[grant_agent][grant_part];
  assign grant_relief = agent_none[grant_agent] || (now.short_one[grant_part] && !grant_first);
  assign grant_rule = now.slack_one || (grant_relief && now.free_one);
  assign grant_accept = grant_valid && primed && (now.pool_ready[grant_part] || grant_rule);
  assign grant_pool = now.pool_ready[grant_part] && !(grant_first && grant_rule);

  // Work out what the grant leaves for the fresh request
  // The slack falls by one unless the grant settles something owed, and the free count
  // falls unless the grant's own partition had the tracker counted as free already.
  assign grant_cost = !agent_none[grant_agent] && (grant_first || !now.gap_one[grant_part]);
  assign grant_drop = !grant_pool
                      && (grant_first || now.short_one[grant_part] || !now.gap_one[grant_part]);
  assign grant_short = !grant_pool && !grant_first && now.short_one[grant_part];
  assign grant_first_pool = grant_pool && grant_first;

  // Judge the fresh request after no grant and after a grant
  for (genvar granted = 0; granted < 2; granted++) begin : g_fresh_view
    localparam logic TAKE_GRANT = granted[0];

    logic same_agent;
    logic same_part;
    logic short;
    logic slack_ok;
    logic free_ok;

    assign same_agent = TAKE_GRANT && (grant_agent == fresh_agent);
    assign same_part = TAKE_GRANT && (grant_part == fresh_part);
    assign fresh_views[granted].none = agent_none[fresh_agent] && !same_agent;
    assign fresh_views[granted].first = first_in[fresh_agent][fresh_part] && !same_agent;
    always_comb begin
      short = now.short_one[fresh_part];
      if (same_part && grant_short) begin
        short = now.short_two[fresh_part];
      end else if (same_part && grant_first_pool) begin
        short = now.even[fresh_part];
      end
    end
    assign fresh_views[granted].relief = fresh_views[granted].none
                                         || (short && !fresh_views[granted].first);
    assign slack_ok = (TAKE_GRANT && grant_cost) ? now.slack_two : now.slack_one;
    assign free_ok = (TAKE_GRANT && grant_drop) ? now.free_two : now.free_one;
    assign fresh_views[granted].rule = slack_ok || (fresh_views[granted].relief && free_ok);
    assign fresh_views[granted].ready = now.pool_ready[fresh_part]
                                        && (now.pool_two[fresh_part] || !(same_part && grant_pool));
    assign fresh_views[granted].pool = fresh_views[granted].ready
                                       && !(fresh_views[granted].first && fresh_views[granted].rule);
  end

  // Admit a fresh request against what the grant left
  assign fresh_ready = fresh_views[grant_accept].ready;
  assign fresh_rule  = fresh_views[grant_accept].rule;
  assign fresh_pool  = fresh_views[grant_accept].pool;
  assign fresh_admit = fresh_valid && primed && !blocked && (fresh_ready || fresh_rule);
  assign fresh_retry = fresh_valid && !fresh_admit && !fresh_full;

  // Admit on a reservation
  assign resv_admit  = resv_valid && (reserved[fresh_agent] != '0);

  // Update per-agent counts
  // A request admitted on its reservation moves a tracker from reserved to held, so only a
  // fresh admission without one adds to what the agent has taken.
  assign fresh_take  = fresh_admit && !resv_admit;

  always_comb begin
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      logic take_fresh;
      logic take_grant;
      logic give_up;
      logic this_agent;
      take_fresh = fresh_take && (fresh_agent == AGENT_W'(agent));
      take_grant = grant_accept && (grant_agent == AGENT_W'(agent));
      give_up = release_valid && (release_agent == AGENT_W'(agent));
      this_agent = fresh_agent == AGENT_W'(agent);
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        held_next[agent][part] = held[agent][part]
            + COUNT_W'((fresh_admit || resv_admit) && this_agent && (fresh_part == PART_W'(part)))
            - COUNT_W'(give_up && (release_part == PART_W'(part)));
      end
      reserved_next[agent] = reserved[agent] + COUNT_W'(take_grant)
                             - COUNT_W'(resv_admit && this_agent);
      taken_next[agent] = taken[agent] + COUNT_W'(take_fresh) + COUNT_W'(take_grant)
                          - COUNT_W'(give_up);
      none_next[agent] = give_up ? (agent_one[agent] && !take_fresh && !take_grant)
                                   || (agent_none[agent] && (take_fresh != take_grant))
                                 : agent_none[agent] && !take_fresh && !take_grant;
      for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
        logic this_class;
        this_class = this_agent && (fresh_qos == 1'(qos));
        unsent_next[agent][qos] = unsent[agent][qos]
            + UNSENT_W'(fresh_retry && this_class)
            - UNSENT_W'(resv_admit && this_class && (unsent[agent][qos] != '0));
      end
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
    logic                             release_last;
    logic                             fresh_pooled;
    logic [   STEP_W-1:0]             idle_step;
    logic [NUM_PARTS-1:0][STEP_W-1:0] take_step;
    logic [NUM_PARTS-1:0][STEP_W-1:0] deficit_pre;
    logic [NUM_PARTS-1:0][STEP_W-1:0] deficit_after;
    logic [NUM_PARTS-1:0][STEP_W-1:0] gap_after;
    logic [NUM_PARTS-1:0][STEP_W-1:0] held_pre;
    logic [NUM_PARTS-1:0][STEP_W-1:0] held_after;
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
    assign fresh_pooled = TAKE_FRESH && fresh_views[TAKE_GRANT].pool;

    // The released tracker was its agent's only one in its partition
    assign release_last = release_valid && single_in[release_agent][release_part]
        && !(same_fresh_release && (fresh_part == release_part))
        && !(same_grant_release && (grant_part == release_part));

    // Count the changes to the trackers beyond each agent's first in each partition
    always_comb begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        agents_steps[outcome][part] =
            STEP_W'(TAKE_FRESH && !fresh_views[TAKE_GRANT].first && (fresh_part == PART_W'(part)))
            + STEP_W'(TAKE_GRANT && !grant_first && (grant_part == PART_W'(part)))
            - STEP_W'(release_valid && !release_last && (release_part == PART_W'(part)));
      end
    end

    // Hold an ended tracker for its partition
    // The tracker stays with a partition that would fall below its minimum after every other
    // change of the cycle, so the partition keeps its minimum while its next requests are
    // still on their way. A held tracker cannot be beyond the minimum, so the excess does
    // not depend on the decision.
    always_comb begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        take_step[part] = STEP_W'(TAKE_GRANT && grant_pool && (grant_part == PART_W'(part)))
                          + STEP_W'(fresh_pooled && (fresh_part == PART_W'(part)));
        deficit_pre[part] = deficit_clamped[part] - agents_steps[outcome][part] + take_step[part]
                            + STEP_W'(give_back[part]);
        held_pre[part] = held_clamped[part] - take_step[part] - STEP_W'(give_back[part]);
        gap_after[part] = gap_clamped[part] - agents_steps[outcome][part];
      end
    end
    assign converts[outcome] = release_valid && ($signed(deficit_pre[release_part]) > 0);

    // Total what the outcome changes in what is owed, the slack and the free count
    always_comb begin
      owed_total_step = idle_step;
      free_after = free_clamped;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        logic convert_here;
        convert_here = converts[outcome] && (release_part == PART_W'(part));
        deficit_after[part] = deficit_pre[part] - STEP_W'(convert_here);
        held_after[part] = held_pre[part] + STEP_W'(convert_here);
        owed_total_step = owed_total_step + positive(gap_after[part]) - positive(gap_clamped[part]);
        flags[outcome].excess[part] = excess_of(held_pre[part], deficit_pre[part]);
        free_after = free_after + STEP_W'(flags[outcome].excess[part]);
      end
      owed_steps[outcome] = owed_total_step;
      unused_steps[outcome] = STEP_W'(release_valid) - STEP_W'(TAKE_FRESH) - STEP_W'(TAKE_GRANT);
      free_steps[outcome] = STEP_W'(release_valid && !converts[outcome]) + given_back
                            - STEP_W'(TAKE_FRESH && !fresh_pooled)
                            - STEP_W'(TAKE_GRANT && !grant_pool);
      slack_after = slack_clamped + unused_steps[outcome] - owed_total_step;
      free_after = free_after + free_steps[outcome];
      flags[outcome].slack_one = $signed(slack_after) >= 1;
      flags[outcome].slack_two = $signed(slack_after) >= 2;
      flags[outcome].free_one = $signed(free_after) >= 1;
      flags[outcome].free_two = $signed(free_after) >= 2;
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        flags[outcome].short_one[part] = $signed(deficit_after[part]) >= 1;
        flags[outcome].short_two[part] = $signed(deficit_after[part]) >= 2;
        flags[outcome].even[part] = $signed(deficit_after[part]) >= 0;
        flags[outcome].gap_one[part] = $signed(gap_after[part]) >= 1;
        flags[outcome].pool_ready[part] = ($signed(held_after[part]) >= 1) &&
            ($signed(deficit_after[part]) >= 0);
        flags[outcome].pool_two[part] = $signed(held_after[part]) >= 2;
      end
    end
  end

  // Pick the outcome of the decisions
  assign outcome_taken = {grant_accept, fresh_take};
  assign agents_step = agents_steps[outcome_taken];
  assign convert = converts[outcome_taken];
  assign owed_step = owed_steps[outcome_taken];
  assign free_step = free_steps[outcome_taken];
  assign unused_step = unused_steps[outcome_taken];
  assign flags_next = flags[outcome_taken];

  assign free_next = free_count + {{(COUNT_W - STEP_W) {free_step[STEP_W-1]}}, free_step};
  assign unused_next = unused + {{(COUNT_W - STEP_W) {unused_step[STEP_W-1]}}, unused_step};

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      part_held_next[part] = part_held[part]
          + COUNT_W'(convert && (release_part == PART_W'(part)))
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
        extra[agent] = SUM_W'(held[agent][part])
                       + (member[part][agent] ? SUM_W'(reserved[agent]) : '0)
                       - SUM_W'(!first_in[agent][part]);
      end
      owed_part[part] = $signed(gap[part]) > 0 ? gap[part] : '0;
      base_next[part] = SUM_W'(trk_min[part]) - tree_sum(extra);
    end
  end

  // Total what is owed now, with the shortfalls counted without the held trackers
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
      held_none     <= '1;
      held_one      <= '0;
      reserved      <= '0;
      resv_none     <= '1;
      resv_one      <= '0;
      taken         <= '0;
      agent_none    <= '1;
      agent_one     <= '0;
      unsent        <= '0;
      own_waiting   <= '0;
      part_held     <= '0;
      free_count    <= COUNT_W'(TRACKERS);
      unused        <= COUNT_W'(TRACKERS);
      gap_base      <= '0;
      beyond_step   <= '0;
      owed_sum      <= '0;
      owed_sum_step <= '0;
      now           <= '0;
      others_waited <= '0;
      part_seen     <= '0;
      min_seen      <= '0;
      warmup        <= '0;
      settled       <= 1'b0;
    end else begin
      held          <= held_next;
      reserved      <= reserved_next;
      taken         <= taken_next;
      agent_none    <= none_next;
      unsent        <= unsent_next;
      part_held     <= part_held_next;
      free_count    <= free_next;
      unused        <= unused_next;
      gap_base      <= base_next;
      beyond_step   <= agents_step;
      owed_sum      <= owed_total;
      owed_sum_step <= owed_step;
      now           <= flags_next;
      others_waited <= others_wait;
      part_seen     <= agent_part;
      min_seen      <= trk_min;

      // Record which agents now hold none or exactly one tracker, in all and per partition
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        agent_one[agent] <= taken_next[agent] == COUNT_W'(1);
        resv_none[agent] <= reserved_next[agent] == '0;
        resv_one[agent]  <= reserved_next[agent] == COUNT_W'(1);
        for (int unsigned part = 0; part < NUM_PARTS; part++) begin
          held_none[agent][part] <= held_next[agent][part] == '0;
          held_one[agent][part]  <= held_next[agent][part] == COUNT_W'(1);
        end
        for (int unsigned qos = 0; qos < NUM_QOS; qos++) begin
          own_waiting[agent][qos] <= unsent_next[agent][qos] != '0;
        end
      end

      // Wait until the pipelined sums are formed
      // The sums of the reset state take two cycles, and the first flags from them one more.
      // A changed minimum or partition map restarts the wait one step in, because the state
      // needs no reset.
      if (cfg_changed) begin
        warmup <= 2'd1;
      end else if (warmup != 2'd3) begin
        warmup <= warmup + 2'd1;
      end
      settled <= (warmup == 2'd3) && !cfg_changed;
    end
  end

endmodule
