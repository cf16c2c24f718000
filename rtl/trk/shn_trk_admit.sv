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

    // Counts valid
    output logic primed
);

  logic [   COUNT_W-1:0]              free_count;
  logic [    OWED_W-1:0]              owed;
  logic [NUM_AGENTS-1:0][COUNT_W-1:0] held;
  logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved;
  logic [   COUNT_W-1:0]              free_next;
  logic [    OWED_W-1:0]              owed_next;

  logic [NUM_AGENTS-1:0][COUNT_W-1:0] held_next;
  logic [NUM_AGENTS-1:0][COUNT_W-1:0] reserved_next;
  logic [ NUM_PARTS-1:0]              short_part;
  logic [ NUM_PARTS-1:0]              short_next;
  logic [NUM_AGENTS-1:0]              agent_none;

  logic [    PART_W-1:0]              fresh_part;
  logic                               grant_relief;
  logic                               fresh_relief;
  logic [    OWED_W-1:0]              free_wide;
  logic [    OWED_W-1:0]              free_after_grant;
  logic [    OWED_W-1:0]              owed_after_grant;

  // Flag agents holding nothing
  always_comb begin
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      agent_none[agent] = (held[agent] == '0) && (reserved[agent] == '0);
    end
  end

  assign fresh_part = agent_part[fresh_agent];
  assign free_wide = OWED_W'(free_count);

  // Accept a grant while everything owed to others stays covered
  // A reservation settles an idle agent's reserve but never counts towards a minimum.
  assign grant_relief = agent_none[grant_agent];
  // The owed figure is first valid one cycle after reset
  assign grant_accept = grant_valid && primed
                        && ((free_wide + OWED_W'(grant_relief)) >= (owed + OWED_W'(1)));

  // Admit a fresh request against what the grant left
  // An agent's first tracker settles its reserve and later ones count towards the minimum.
  assign free_after_grant = free_wide - OWED_W'(grant_accept);
  assign owed_after_grant = owed - OWED_W'(grant_accept && grant_relief);
  assign fresh_relief = (agent_none[fresh_agent] && !(grant_accept && (grant_agent == fresh_agent)))
                        || ((held[fresh_agent] != '0) && short_part[fresh_part]);
  assign fresh_admit = fresh_valid && primed
                       && ((free_after_grant + OWED_W'(fresh_relief)) >= (owed_after_grant + OWED_W'(1)));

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
  always_comb begin
    logic [NUM_PARTS-1:0][OWED_W-1:0] held_extra;
    logic [   OWED_W-1:0]             minimum;
    owed_next  = '0;
    held_extra = '0;
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      if (held_next[agent] != '0) begin
        held_extra[agent_part[agent]] = held_extra[agent_part[agent]]
                                        + OWED_W'(held_next[agent]) - OWED_W'(1);
      end else if (reserved_next[agent] == '0) begin
        owed_next = owed_next + OWED_W'(1);
      end
    end
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      minimum          = OWED_W'(trk_min[part]);
      short_next[part] = minimum > held_extra[part];
      if (short_next[part]) begin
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
      short_part <= '0;
      owed       <= '0;
      primed     <= 1'b0;
    end else begin
      primed     <= 1'b1;
      held       <= held_next;
      reserved   <= reserved_next;
      free_count <= free_next;
      short_part <= short_next;
      owed       <= owed_next;
    end
  end

endmodule
