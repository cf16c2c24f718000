// Tracker admission accounting

module shn_trk_admit
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned COUNT_W  = $clog2(TRACKERS + 1),
    localparam int unsigned OWED_W   = COUNT_W + 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic [NUM_AGENTS-1:0][PART_W-1:0] agent_part,
    input logic [ NUM_PARTS-1:0][   TRK_W:0] trk_min,

    // Fresh request that may be retried
    input  logic               fresh_valid,
    input  logic [AGENT_W-1:0] fresh_agent,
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

    // Reservations per agent and counts valid
    output logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved,
    output logic                               primed
);

  localparam int unsigned DEFICIT_W = COUNT_W + 2;
  localparam int unsigned TALLY_W = $clog2(NUM_AGENTS + 3);

  logic [   COUNT_W-1:0]                 free_count;
  logic [NUM_AGENTS-1:0][   COUNT_W-1:0] held;
  logic [   COUNT_W-1:0]                 free_next;
  logic [    OWED_W-1:0]                 owed_next;

  logic [NUM_AGENTS-1:0][   COUNT_W-1:0] held_next;
  logic [NUM_AGENTS-1:0][   COUNT_W-1:0] reserved_next;

  // Trackers held or reserved per agent, and whether that is none
  logic [NUM_AGENTS-1:0][   COUNT_W-1:0] taken;
  logic [NUM_AGENTS-1:0][   COUNT_W-1:0] taken_next;
  logic [NUM_AGENTS-1:0]                 agent_none;
  logic [NUM_AGENTS-1:0]                 none_next;

  // Partition shortfall split into a part known at the start of the cycle and a late part
  logic [ NUM_PARTS-1:0][NUM_AGENTS-1:0] member;
  logic [ NUM_PARTS-1:0][ DEFICIT_W-1:0] deficit_base;
  logic [ NUM_PARTS-1:0][ DEFICIT_W-1:0] deficit_next;
  logic [ NUM_PARTS-1:0][   TALLY_W-1:0] gained;
  logic [ NUM_PARTS-1:0]                 lost;
  logic [ NUM_PARTS-1:0][    OWED_W-1:0] owed_part;
  logic [   TALLY_W-1:0]                 owed_idle;

  // Slack (free less owed) and free count as registered flags
  logic                                  slack_one;
  logic                                  slack_two;
  logic                                  free_one;
  logic                                  free_two;
  logic [ NUM_PARTS-1:0]                 short_one;
  logic [ NUM_PARTS-1:0]                 short_two;
  logic [ NUM_PARTS-1:0]                 short_one_next;
  logic [ NUM_PARTS-1:0]                 short_two_next;

  logic [    PART_W-1:0]                 grant_part;
  logic [    PART_W-1:0]                 fresh_part;
  logic [    PART_W-1:0]                 release_part;
  logic                                  grant_relief;
  logic                                  grant_cost;
  logic                                  grant_short;
  logic                                  fresh_none;
  logic                                  fresh_short;
  logic                                  fresh_relief;
  logic                                  fresh_take;

  assign grant_part = agent_part[grant_agent];
  assign fresh_part = agent_part[fresh_agent];
  assign release_part = agent_part[release_agent];

  // Accept a grant while everything owed to others stays covered
  // A reservation that settles an idle agent's reserve or counts towards a short minimum
  // takes any free tracker. While a raised minimum leaves more owed than is free, such
  // requests are served from freed trackers first, and the others wait.
  // The owed figure is first valid one cycle after reset.
  assign grant_relief = agent_none[grant_agent] || short_one[grant_part];
  assign grant_accept = grant_valid && primed && (slack_one || (grant_relief && free_one));
  assign grant_cost = grant_accept && !grant_relief;
  assign grant_short = grant_accept && !agent_none[grant_agent] && short_one[grant_part];

  // Admit a fresh request against what the grant left
  assign fresh_none = agent_none[fresh_agent] && !(grant_accept && (grant_agent == fresh_agent));
  assign fresh_short = (grant_short && (grant_part == fresh_part)) ? short_two[fresh_part]
                                                                   : short_one[fresh_part];
  assign fresh_relief = fresh_none || fresh_short;
  assign fresh_admit = fresh_valid && primed
                       && ((grant_cost ? slack_two : slack_one)
                           || (fresh_relief && (grant_accept ? free_two : free_one)));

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
      logic give_back;
      take_fresh = fresh_take && (fresh_agent == AGENT_W'(agent));
      take_grant = grant_accept && (grant_agent == AGENT_W'(agent));
      give_back = release_valid && (release_agent == AGENT_W'(agent));
      held_next[agent] = held[agent]
                         + COUNT_W'((fresh_admit || resv_admit) && (fresh_agent == AGENT_W'(agent)))
                         - COUNT_W'(give_back);
      reserved_next[agent] = reserved[agent]
                             + COUNT_W'(take_grant)
                             - COUNT_W'(resv_admit && (fresh_agent == AGENT_W'(agent)));
      taken_next[agent] = taken[agent] + COUNT_W'(take_fresh) + COUNT_W'(take_grant)
                          - COUNT_W'(give_back);

      // Decide from flags instead of the new count to keep this off the adder
      none_next[agent] = give_back ? ((taken[agent] == COUNT_W'(1)) && !take_fresh && !take_grant)
                                     || (agent_none[agent] && (take_fresh != take_grant))
                                   : agent_none[agent] && !take_fresh && !take_grant;
    end
  end
  assign free_next = free_count - COUNT_W'(fresh_admit) - COUNT_W'(grant_accept)
                     + COUNT_W'(release_valid);

  // Sum the registered counts per partition
  // An agent's first tracker, held or reserved, settles its reserve and every further one
  // counts towards its partition's minimum. The base counts one tracker for every member,
  // and the late sum puts one back for each member left idle.
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      logic [DEFICIT_W-1:0] members_taken;
      logic [  TALLY_W-1:0] members;
      members_taken = '0;
      members       = '0;
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        member[part][agent] = agent_part[agent] == PART_W'(part);
        members_taken = members_taken + (member[part][agent] ? DEFICIT_W'(taken[agent]) : '0);
        members = members + TALLY_W'(member[part][agent]);
      end
      deficit_base[part] = DEFICIT_W'(trk_min[part]) + DEFICIT_W'(members) - members_taken;
    end
  end

  // Apply this cycle's changes to each shortfall
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      gained[part] = TALLY_W'(fresh_take && (fresh_part == PART_W'(part)))
                     + TALLY_W'(grant_accept && (grant_part == PART_W'(part)));
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        gained[part] = gained[part] + TALLY_W'(none_next[agent] && member[part][agent]);
      end
      lost[part]           = release_valid && (release_part == PART_W'(part));
      deficit_next[part]   = deficit_base[part] - DEFICIT_W'(gained[part]) + DEFICIT_W'(lost[part]);
      short_one_next[part] = $signed(deficit_next[part]) > $signed(DEFICIT_W'(0));
      short_two_next[part] = $signed(deficit_next[part]) > $signed(DEFICIT_W'(1));
      owed_part[part]      = short_one_next[part] ? OWED_W'(deficit_next[part]) : '0;
    end
  end

  // Total what the next cycle owes
  always_comb begin
    owed_idle = '0;
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      owed_idle = owed_idle + TALLY_W'(none_next[agent]);
    end
  end

  always_comb begin
    owed_next = OWED_W'(owed_idle);
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      owed_next = owed_next + owed_part[part];
    end
  end

  // Hold the counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      reserved   <= '0;
      taken      <= '0;
      agent_none <= '1;
      free_count <= COUNT_W'(TRACKERS);
      short_one  <= '0;
      short_two  <= '0;
      slack_one  <= 1'b0;
      slack_two  <= 1'b0;
      free_one   <= 1'b0;
      free_two   <= 1'b0;
      primed     <= 1'b0;
    end else begin
      primed     <= 1'b1;
      held       <= held_next;
      reserved   <= reserved_next;
      taken      <= taken_next;
      agent_none <= none_next;
      free_count <= free_next;
      short_one  <= short_one_next;
      short_two  <= short_two_next;
      slack_one  <= OWED_W'(free_next) >= (owed_next + OWED_W'(1));
      slack_two  <= OWED_W'(free_next) >= (owed_next + OWED_W'(2));
      free_one   <= free_next >= COUNT_W'(1);
      free_two   <= free_next >= COUNT_W'(2);
    end
  end

endmodule
