// Forwarding snoop lane

module shn_snp_lane
  import shn_pkg::*;
#(
    parameter  int unsigned TRACKERS = NUM_TRK,
    localparam int unsigned INDEX_W  = (TRACKERS > 1) ? $clog2(TRACKERS) : 1,
    localparam int unsigned COUNT_W  = $clog2(TRACKERS + 1)
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       job_valid,
    // verilator lint_off UNUSEDSIGNAL
    // The multicast masks and the partition belong to the queues.
    input  snoop_job_t job,
    // verilator lint_on UNUSEDSIGNAL
    output logic       lane_valid,
    output snp_flit_t  lane_flit,
    input  logic       lane_take
);

  snp_flit_t                  job_flit;
  logic                       head_valid;
  snp_flit_t                  head_flit;
  logic                       read_inflight;
  logic      [SNP_FLIT_W-1:0] read_data;
  logic                       backlog_valid;
  logic      [   INDEX_W-1:0] backlog_index;
  logic                       consume;
  logic                       open;
  logic                       read_issue;
  logic                       bypass;
  logic                       enqueue;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, one entry per tracker cannot overflow.
  logic                       backlog_ready;
  logic      [   COUNT_W-1:0] backlog_count;
  // verilator lint_on UNUSEDSIGNAL

  // Build the forwarding flit
  always_comb begin
    job_flit           = '0;
    job_flit.opcode    = job.fwd_op;
    job_flit.dst       = AGENT_W'(job.fwd_target);
    job_flit.htid      = job.htid;
    job_flit.line      = job.line;
    job_flit.fwd_agent = job.req_agent;
    job_flit.fwd_txn   = job.req_txn;
  end

  // Present the head, or the backlog read arriving now
  assign lane_valid = head_valid || read_inflight;
  assign lane_flit  = head_valid ? head_flit : snp_flit_t'(read_data);

  assign consume    = lane_valid && lane_take;
  assign open       = !lane_valid || consume;
  assign read_issue = backlog_valid && open;

  // Skip the backlog when it is empty and the head is free
  assign bypass     = job_valid && !backlog_valid && open;
  assign enqueue    = job_valid && !bypass;

  // Park jobs that find the lane busy
  // Each tracker has at most one forwarding snoop, so the backlog holds one slot per tracker.
  shn_ram_1r1w #(
      .WIDTH(SNP_FLIT_W),
      .DEPTH(TRACKERS)
  ) u_backlog_ram (
      .clk(clk),
      .rd_en(read_issue),
      .rd_addr(backlog_index),
      .rd_data(read_data),
      .wr_en(enqueue),
      .wr_addr(job.htid[INDEX_W-1:0]),
      .wr_data(job_flit)
  );

  shn_fifo #(
      .WIDTH(INDEX_W),
      .DEPTH(TRACKERS)
  ) u_backlog (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(enqueue),
      .push_ready(backlog_ready),
      .push_data(job.htid[INDEX_W-1:0]),
      .pop_valid(backlog_valid),
      .pop_ready(read_issue),
      .pop_data(backlog_index),
      .count(backlog_count)
  );

  // Track the head register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid    <= 1'b0;
      read_inflight <= 1'b0;
    end else begin
      read_inflight <= read_issue;
      if (bypass) begin
        head_valid <= 1'b1;
      end else if (read_inflight && !consume) begin
        head_valid <= 1'b1;
      end else if (consume) begin
        head_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      head_flit <= job_flit;
    end else if (read_inflight && !consume) begin
      head_flit <= snp_flit_t'(read_data);
    end
  end

endmodule
