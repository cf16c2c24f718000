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

  logic [   COUNT_W-1:0]              free_count;
  logic [NUM_AGENTS-1:0][COUNT_W-1:0] held;
  logic [   COUNT_W-1:0]              free_next;
  logic [    OWED_W-1:0]              owed_next;

  logic [NUM_AGENTS-1:0][COUNT_W-1:0] held_next;
  logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved_next;
  logic [NUM_AGENTS-1:0]              agent_none;

  // Slack (free less owed) and free count as registered flags
  logic                               slack_one;
  logic                               slack_two;
  logic                               free_one;
  logic                               free_two;
  logic [ NUM_PARTS-1:0]              short_one;
  logic [ NUM_PARTS-1:0]              short_two;
  logic [ NUM_PARTS-1:0]              short_one_next;
  logic [ NUM_PARTS-1:0]              short_two_next;

  logic [    PART_W-1:0]              grant_part;
  logic [    PART_W-1:0]              fresh_part;
  logic                               grant_relief;
  logic                               grant_cost;
  logic                               grant_short;
  logic                               fresh_none;
  logic                               fresh_short;
  logic                               fresh_relief;

  // Flag agents holding and reserving nothing
  always_comb begin
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      agent_none[agent] = (held[agent] == '0) && (reserved[agent] == '0);
    end
  end

  assign grant_part = agent_part[grant_agent];
  assign fresh_part = agent_part[fresh_agent];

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
  always_comb begin
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      held_next[agent] = held[agent]
                         + COUNT_W'((fresh_admit || resv_admit) && (fresh_agent == AGENT_W'(agent)))
                         - COUNT_W'(release_valid && (release_agent == AGENT_W'(agent)));
      reserved_next[agent] = reserved[agent]
                             + COUNT_W'(grant_accept && (grant_agent == AGENT_W'(agent)))
                             - COUNT_W'(resv_admit && (fresh_agent == AGENT_W'(agent)));
    end
  end
  assign free_next = free_count - COUNT_W'(fresh_admit) - COUNT_W'(grant_accept)
                     + COUNT_W'(release_valid);

  // Compute what the next cycle owes from the next counts
  // An agent's first tracker, held or reserved, settles its reserve and every further one
  // counts towards its partition's minimum.
  always_comb begin
    logic [NUM_PARTS-1:0][OWED_W-1:0] held_extra;
    logic [   OWED_W-1:0]             minimum;
    logic [   OWED_W-1:0]             taken;
    owed_next  = '0;
    held_extra = '0;
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      taken = OWED_W'(held_next[agent]) + OWED_W'(reserved_next[agent]);
      if (taken != '0) begin
        held_extra[agent_part[agent]] = held_extra[agent_part[agent]] + taken - OWED_W'(1);
      end else begin
        owed_next = owed_next + OWED_W'(1);
      end
    end
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      minimum              = OWED_W'(trk_min[part]);
      short_one_next[part] = minimum > held_extra[part];
      short_two_next[part] = minimum > (held_extra[part] + OWED_W'(1));
      if (short_one_next[part]) begin
        owed_next = owed_next + minimum - held_extra[part];
      end
    end
  end

  // Hold the counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held       <= '0;
      reserved   <= '0;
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
