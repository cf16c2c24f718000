// Victim buffer

module shn_snp_victim
  import shn_pkg::*;
#(
    parameter  int unsigned VICTIMS  = NUM_VIC,
    localparam int unsigned VICTIM_W = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Allocation and release
    shn_vic_if.snp vic,

    // Snoop collection
    input  logic [VICTIMS-1:0]             complete,
    input  logic [VICTIMS-1:0]             data,
    input  logic [VICTIMS-1:0]             dirty,
    output logic [VICTIMS-1:0]             retire,
    output logic [VICTIMS-1:0][LINE_W-1:0] victim_line,

    // Memory write of dirty data
    // The memory master reports a failed or unexpected write response, so
    // the victim buffer only waits for it.
    shn_mwr_if.req mwr
);

  localparam int unsigned COUNT_W = $clog2(VICTIMS + 1);

  // Refuse fewer entries than partitions
  // An entry is offered only while more are free than other partitions hold none, so below one
  // entry per partition no partition at rest is ever offered one.
  if (VICTIMS < NUM_PARTS) begin : g_too_few_victims
    $error("shn_snp_victim: VICTIMS is below the number of partitions, one kept entry each");
  end

  // Victim entry states
  typedef enum logic [2:0] {
    VIC_FREE = 3'd0,
    VIC_SNOOP = 3'd1,
    VIC_WRITE = 3'd2,
    VIC_WAIT_B = 3'd3,
    VIC_FINISH = 3'd4,
    VIC_RELEASE = 3'd5
  } victim_state_e;

  victim_state_e [  VICTIMS-1:0]              state;
  logic          [  VICTIMS-1:0][ PART_W-1:0] part;
  logic          [  VICTIMS-1:0]              free;
  logic          [  COUNT_W-1:0]              free_count;
  logic          [NUM_PARTS-1:0][COUNT_W-1:0] held;
  logic          [ VICTIM_W-1:0]              alloc_index;

  assign alloc_index = vic.victim.vic[VICTIM_W-1:0];

  // Availability

  logic [NUM_PARTS-1:0] empty_part;
  logic [NUM_PARTS-1:0][2:0] owed_others;

  always_comb begin
    for (int unsigned index = 0; index < VICTIMS; index++) begin
      free[index] = state[index] == VIC_FREE;
    end
  end

  // Keep one entry for every other partition that holds none
  always_comb begin
    for (int unsigned owner = 0; owner < NUM_PARTS; owner++) begin
      empty_part[owner] = held[owner] == '0;
    end
    for (int unsigned owner = 0; owner < NUM_PARTS; owner++) begin
      owed_others[owner] = '0;
      for (int unsigned other = 0; other < NUM_PARTS; other++) begin
        if (other != owner) begin
          owed_others[owner] = owed_others[owner] + 3'(empty_part[other]);
        end
      end
      vic.avail[owner] = free_count > COUNT_W'(owed_others[owner]);
    end
  end

  // Offer the lowest free entry
  always_comb begin
    vic.next_vic = '0;
    for (int index = VICTIMS - 1; index >= 0; index--) begin
      if (free[index]) begin
        vic.next_vic = VIC_W'(index);
      end
    end
  end

  // Memory write

  logic [ VICTIMS-1:0] write_request;
  logic [ VICTIMS-1:0] write_grant;
  logic                write_valid;
  logic                write_load;
  logic [VICTIM_W-1:0] write_index;
  logic                response_victim;
  logic                response_entry;
  logic                response_hit;
  logic [VICTIM_W-1:0] response_index;

  always_comb begin
    for (int unsigned index = 0; index < VICTIMS; index++) begin
      write_request[index] = state[index] == VIC_WRITE;
    end
  end

  shn_rr_arb #(
      .N(VICTIMS)
  ) u_write_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(write_request),
      .advance(write_load),
      .grant(write_grant),
      .grant_valid(write_valid)
  );

  always_comb begin
    write_index = '0;
    for (int unsigned index = 0; index < VICTIMS; index++) begin
      if (write_grant[index]) begin
        write_index = VICTIM_W'(index);
      end
    end
  end

  assign write_load = write_valid && (!mwr.valid || mwr.ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mwr.valid <= 1'b0;
    end else if (!mwr.valid || mwr.ready) begin
      mwr.valid <= write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_load) begin
      mwr.htid <= HTID_W'(NUM_TRK) + HTID_W'(write_index);
      mwr.line <= victim_line[write_index];
    end
  end

  // Match the write response to its entry
  assign response_index = VICTIM_W'(mwr.done_htid - HTID_W'(NUM_TRK));
  assign response_victim = htid_is_victim(mwr.done_htid);
  assign response_entry = response_victim && (mwr.done_htid < HTID_W'(NUM_TRK + VICTIMS));
  assign response_hit = mwr.done && response_entry && (state[response_index] == VIC_WAIT_B);

  // Release

  logic [ VICTIMS-1:0] finish_request;
  logic [ VICTIMS-1:0] finish_grant;
  logic                finish_valid;
  logic [VICTIM_W-1:0] finish_index;

  always_comb begin
    for (int unsigned index = 0; index < VICTIMS; index++) begin
      finish_request[index] = state[index] == VIC_FINISH;
    end
  end

  shn_rr_arb #(
      .N(VICTIMS)
  ) u_finish_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(finish_request),
      .advance(1'b1),
      .grant(finish_grant),
      .grant_valid(finish_valid)
  );

  always_comb begin
    finish_index = '0;
    for (int unsigned index = 0; index < VICTIMS; index++) begin
      if (finish_grant[index]) begin
        finish_index = VICTIM_W'(index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vic.done     <= 1'b0;
      vic.done_vic <= '0;
    end else begin
      vic.done     <= finish_valid;
      vic.done_vic <= VIC_W'(finish_index);
    end
  end

  // Entry state

  always_comb begin
    for (int unsigned index = 0; index < VICTIMS; index++) begin
      retire[index] = (state[index] == VIC_SNOOP) && complete[index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: VIC_FREE};
    end else begin
      for (int unsigned index = 0; index < VICTIMS; index++) begin
        unique case (state[index])
          VIC_FREE: begin
            if (vic.alloc && (alloc_index == VICTIM_W'(index))) begin
              state[index] <= VIC_SNOOP;
            end
          end
          VIC_SNOOP: begin
            if (complete[index]) begin
              state[index] <= (data[index] && dirty[index]) ? VIC_WRITE : VIC_FINISH;
            end
          end
          VIC_WRITE: begin
            if (write_load && (write_index == VICTIM_W'(index))) begin
              state[index] <= VIC_WAIT_B;
            end
          end
          VIC_WAIT_B: begin
            if (response_hit && (response_index == VICTIM_W'(index))) begin
              state[index] <= VIC_FINISH;
            end
          end
          VIC_FINISH: begin
            if (finish_valid && (finish_index == VICTIM_W'(index))) begin
              state[index] <= VIC_RELEASE;
            end
          end
          VIC_RELEASE: begin
            state[index] <= VIC_FREE;
          end
          default: begin
            state[index] <= VIC_FREE;
          end
        endcase
      end
    end
  end

  // Record the line and partition at allocation
  always_ff @(posedge clk) begin
    if (vic.alloc) begin
      victim_line[alloc_index] <= vic.victim.line;
      part[alloc_index]        <= vic.victim.part;
    end
  end

  // Count free entries and holdings per partition
  // An entry is offered again only after its done pulse, so no unit sees its
  // release and its next allocation in one cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= COUNT_W'(VICTIMS);
      held       <= '0;
    end else begin
      free_count <= free_count - COUNT_W'(vic.alloc) + COUNT_W'(vic.done);
      for (int unsigned owner = 0; owner < NUM_PARTS; owner++) begin
        held[owner] <= held[owner]
            + COUNT_W'(vic.alloc && (vic.victim.part == PART_W'(owner)))
            - COUNT_W'(vic.done && (part[vic.done_vic[VICTIM_W-1:0]] == PART_W'(owner)));
      end
    end
  end

endmodule
