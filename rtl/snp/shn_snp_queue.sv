// Per-partition multicast snoop queues

module shn_snp_queue
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS  = NUM_TRK,
    parameter  int unsigned VICTIMS   = NUM_VIC,
    localparam int unsigned ENTRIES   = TRACKERS + VICTIMS,
    localparam int unsigned ENTRY_W   = $clog2(ENTRIES),
    localparam int unsigned TRACKER_W = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned VICTIM_W  = (VICTIMS > 1) ? $clog2(VICTIMS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Tracker job
    input logic                 track_push,
    input logic [TRACKER_W-1:0] track_index,
    input logic [   PART_W-1:0] track_part,
    input logic [   LINE_W-1:0] track_line,
    input logic [   NUM_CA-1:0] track_inv,
    input logic [   NUM_CA-1:0] track_home,

    // Victim job
    input logic                            victim_push,
    input logic [VICTIM_W-1:0]             victim_index,
    input logic [  PART_W-1:0]             victim_part,
    input logic [  NUM_CA-1:0]             victim_inv,
    input logic [  NUM_CA-1:0]             victim_home,
    input logic [ VICTIMS-1:0][LINE_W-1:0] victim_line,

    // Next multicast flit
    output logic      mc_valid,
    output snp_flit_t mc_flit,
    input  logic      mc_take
);

  localparam int unsigned COUNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned TARGETS_W = LINE_W + 2 * NUM_CA;

  // Queued job targets
  typedef struct packed {
    logic [LINE_W-1:0] line;
    logic [NUM_CA-1:0] inv;
    logic [NUM_CA-1:0] home;
  } targets_t;

  // Map a queue entry to its home transaction ID
  function automatic logic [HTID_W-1:0] htid_of(input logic [ENTRY_W-1:0] entry);
    if (entry < ENTRY_W'(TRACKERS)) begin
      return HTID_W'(entry);
    end
    return HTID_W'(NUM_TRK) + HTID_W'(entry - ENTRY_W'(TRACKERS));
  endfunction

  // Target storage

  logic     [  ENTRY_W-1:0]             track_entry;
  logic     [  ENTRY_W-1:0]             victim_entry;
  logic     [  VICTIMS-1:0][NUM_CA-1:0] victim_inv_q;
  logic     [  VICTIMS-1:0][NUM_CA-1:0] victim_home_q;
  targets_t                             track_targets;
  logic     [TARGETS_W-1:0]             read_data;
  logic                                 read_enable;
  logic     [  ENTRY_W-1:0]             load_entry;

  assign track_entry = ENTRY_W'(track_index);
  assign victim_entry = ENTRY_W'(TRACKERS) + ENTRY_W'(victim_index);

  assign track_targets.line = track_line;
  assign track_targets.inv = track_inv;
  assign track_targets.home = track_home;

  // Keep tracker targets in RAM
  shn_ram_1r1w #(
      .WIDTH(TARGETS_W),
      .DEPTH(TRACKERS)
  ) u_targets_ram (
      .clk(clk),
      .rd_en(read_enable),
      .rd_addr(TRACKER_W'(load_entry)),
      .rd_data(read_data),
      .wr_en(track_push),
      .wr_addr(track_index),
      .wr_data(track_targets)
  );

  // Keep victim targets in flops
  always_ff @(posedge clk) begin
    if (victim_push) begin
      victim_inv_q[victim_index]  <= victim_inv;
      victim_home_q[victim_index] <= victim_home;
    end
  end

  // Linked lists, one per partition

  logic [  ENTRIES-1:0][ENTRY_W-1:0] next_entry;
  logic [NUM_PARTS-1:0][ENTRY_W-1:0] list_head;
  logic [NUM_PARTS-1:0][ENTRY_W-1:0] list_tail;
  logic [NUM_PARTS-1:0][COUNT_W-1:0] list_count;
  logic [NUM_PARTS-1:0]              list_pop;
  logic [NUM_PARTS-1:0]              push_track_here;
  logic [NUM_PARTS-1:0]              push_victim_here;
  logic [NUM_PARTS-1:0]              empty_after_pop;
  logic [  ENTRY_W-1:0]              load_next;
  logic                              link_track;
  logic [  ENTRY_W-1:0]              link_track_at;
  logic                              link_victim;
  logic [  ENTRY_W-1:0]              link_victim_at;

  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      push_track_here[part] = track_push && (track_part == PART_W'(part));
      push_victim_here[part] = victim_push && (victim_part == PART_W'(part));
      empty_after_pop[part]  = (list_count[part] == '0)
          || ((list_count[part] == COUNT_W'(1)) && list_pop[part]);
    end
  end

  // Link new entries behind the tails
  // A tracker job and a victim can join one list in the same cycle, tracker first.
  always_comb begin
    link_track     = track_push && !empty_after_pop[track_part];
    link_track_at  = list_tail[track_part];
    link_victim    = 1'b0;
    link_victim_at = list_tail[victim_part];
    if (victim_push) begin
      if (track_push && (track_part == victim_part)) begin
        link_victim    = 1'b1;
        link_victim_at = track_entry;
      end else begin
        link_victim = !empty_after_pop[victim_part];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (link_track && (link_track_at == ENTRY_W'(entry))) begin
        next_entry[entry] <= track_entry;
      end else if (link_victim && (link_victim_at == ENTRY_W'(entry))) begin
        next_entry[entry] <= victim_entry;
      end
    end
  end

  // Update head, tail and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_head  <= '0;
      list_tail  <= '0;
      list_count <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        list_count[part] <= list_count[part] + COUNT_W'(push_track_here[part])
            + COUNT_W'(push_victim_here[part]) - COUNT_W'(list_pop[part]);
        if (push_victim_here[part]) begin
          list_tail[part] <= victim_entry;
        end else if (push_track_here[part]) begin
          list_tail[part] <= track_entry;
        end
        if (empty_after_pop[part]) begin
          if (push_track_here[part]) begin
            list_head[part] <= track_entry;
          end else if (push_victim_here[part]) begin
            list_head[part] <= victim_entry;
          end
        end else if (list_pop[part]) begin
          list_head[part] <= load_next;
        end
      end
    end
  end

  // Head job of each partition

  logic     [NUM_PARTS-1:0]             job_valid;
  logic     [NUM_PARTS-1:0][HTID_W-1:0] job_htid;
  logic     [NUM_PARTS-1:0][LINE_W-1:0] job_line;
  logic     [NUM_PARTS-1:0][NUM_CA-1:0] job_inv;
  logic     [NUM_PARTS-1:0][NUM_CA-1:0] job_home;
  logic     [NUM_PARTS-1:0][NUM_CA-1:0] job_first;
  logic     [NUM_PARTS-1:0]             job_last;
  logic     [NUM_PARTS-1:0]             send_grant;
  logic                                 send_valid;
  logic     [NUM_PARTS-1:0]             head_free;
  logic     [NUM_PARTS-1:0]             load_request;
  logic     [NUM_PARTS-1:0]             load_grant;
  logic                                 load_valid;
  logic     [   PART_W-1:0]             load_part;
  logic                                 loading;
  logic     [   PART_W-1:0]             loading_part;
  logic     [  ENTRY_W-1:0]             loading_entry;
  targets_t                             loaded;
  logic     [ VICTIM_W-1:0]             loading_victim;

  // Pick each job's next target with a priority encoder
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      job_first[part] = (job_inv[part] | job_home[part]) & (~(job_inv[part] | job_home[part]) + 1'b1);
      job_last[part] = ((job_inv[part] | job_home[part]) & ~job_first[part]) == '0;
    end
  end

  // Serve the partitions round-robin, one flit at a time
  shn_rr_arb #(
      .N(NUM_PARTS)
  ) u_send_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(job_valid),
      .advance(mc_take),
      .grant(send_grant),
      .grant_valid(send_valid)
  );

  // Build the chosen flit
  always_comb begin
    mc_flit = '0;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (send_grant[part]) begin
        mc_flit.opcode = ((job_home[part] & job_first[part]) != '0) ? SNP_INV_HOME : SNP_INV;
        mc_flit.htid   = job_htid[part];
        mc_flit.line   = job_line[part];
        for (int unsigned ca = 0; ca < NUM_CA; ca++) begin
          if (job_first[part][ca]) begin
            mc_flit.dst = AGENT_W'(ca);
          end
        end
      end
    end
  end

  assign mc_valid = send_valid;

  // Refill a head that is empty or sends its last flit now
  always_comb begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      head_free[part] = (!job_valid[part] && !(loading && (loading_part == PART_W'(part))))
          || (mc_take && send_grant[part] && job_last[part]);
      load_request[part] = head_free[part] && (list_count[part] != '0);
    end
  end

  shn_rr_arb #(
      .N(NUM_PARTS)
  ) u_load_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(load_request),
      .advance(1'b1),
      .grant(load_grant),
      .grant_valid(load_valid)
  );

  always_comb begin
    load_part = '0;
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (load_grant[part]) begin
        load_part = PART_W'(part);
      end
    end
  end

  // Read the link of the one head that is loaded, which every list shares
  assign list_pop    = load_valid ? load_grant : '0;
  assign load_entry  = list_head[load_part];
  assign load_next   = next_entry[load_entry];
  assign read_enable = load_valid && (load_entry < ENTRY_W'(TRACKERS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
    end else begin
      loading <= load_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load_valid) begin
      loading_part  <= load_part;
      loading_entry <= load_entry;
    end
  end

  // Take tracker targets from RAM and victim targets from flops
  assign loading_victim = VICTIM_W'(loading_entry - ENTRY_W'(TRACKERS));

  always_comb begin
    if (loading_entry < ENTRY_W'(TRACKERS)) begin
      loaded = targets_t'(read_data);
    end else begin
      loaded.line = victim_line[loading_victim];
      loaded.inv  = victim_inv_q[loading_victim];
      loaded.home = victim_home_q[loading_victim];
    end
  end

  // Load, send and retire the head jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= '0;
    end else begin
      for (int unsigned part = 0; part < NUM_PARTS; part++) begin
        if (loading && (loading_part == PART_W'(part))) begin
          job_valid[part] <= 1'b1;
        end else if (mc_take && send_grant[part] && job_last[part]) begin
          job_valid[part] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned part = 0; part < NUM_PARTS; part++) begin
      if (loading && (loading_part == PART_W'(part))) begin
        job_htid[part] <= htid_of(loading_entry);
        job_line[part] <= loaded.line;
        job_inv[part]  <= loaded.inv;
        job_home[part] <= loaded.home;
      end else if (mc_take && send_grant[part]) begin
        job_inv[part]  <= job_inv[part] & ~job_first[part];
        job_home[part] <= job_home[part] & ~job_first[part];
      end
    end
  end

endmodule
