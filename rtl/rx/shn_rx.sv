// Inbound channel ingress

module shn_rx
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS = NUM_TRK,
    parameter int unsigned VICTIMS = NUM_VIC,
    localparam int unsigned ERR_W = 6
) (
    input logic clk,
    input logic rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // Only the QoS weights and the aging limit apply to ingress.
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // REQ channel
    input logic                  req_valid,
    input logic [REQ_FLIT_W-1:0] req_flit,

    // CRD channel
    output logic               crd_valid,
    output logic [AGENT_W-1:0] crd_agent,

    // RSP in channel
    input  logic                     rsp_in_valid,
    input  logic [RSP_IN_FLIT_W-1:0] rsp_in_flit,
    output logic                     rsp_in_crd_rtn,

    // DAT in channel
    input  logic                     dat_in_valid,
    input  logic [DAT_IN_FLIT_W-1:0] dat_in_flit,
    output logic                     dat_in_crd_rtn,

    // Units
    shn_req_if.rx   req,
    shn_rspin_if.rx rspin,
    shn_datin_if.rx datin,

    output logic [ERR_W-1:0] err_events
);

  // Error event bits
  localparam int unsigned ERR_REQ_NO_CREDIT = 0;
  localparam int unsigned ERR_REQ_SOURCE = 1;
  localparam int unsigned ERR_REQ_OPCODE = 2;
  localparam int unsigned ERR_RSP_OPCODE = 3;
  localparam int unsigned ERR_DAT_NO_CREDIT = 4;
  localparam int unsigned ERR_DAT_HTID = 5;

  localparam int unsigned REQ_COUNT_W = $clog2(REQ_CREDITS + 1);
  localparam int unsigned DAT_COUNT_W = $clog2(DAT_IN_CREDITS + 1);
  localparam int unsigned DAT_POINTER_W = $clog2(DAT_IN_CREDITS);
  localparam int unsigned DAT_STAGE_DEPTH = 3;
  localparam int unsigned DAT_STAGE_COUNT_W = $clog2(DAT_STAGE_DEPTH + 1);

  logic [ERR_W-1:0] errors;

  // REQ ingress

  // Buffered request, whose source is the buffer it waits in
  typedef struct packed {
    req_op_e             opcode;
    logic [TXN_W-1:0]    txn;
    logic [PA_W-1:0]     addr;
    logic                qos;
    logic                allow_retry;
    logic [STREAM_W-1:0] stream;
    amo_op_e             amo;
    logic                stash;
    logic [AGENT_W-1:0]  stash_target;
  } stored_req_t;

  req_flit_t                                     incoming;
  stored_req_t                                   stored;
  logic                                          source_ok;
  logic                                          opcode_ok;
  logic                                          line_aligned;
  logic                                          amo_aligned;
  logic        [   AGENT_W-1:0]                  source;
  logic        [NUM_AGENTS-1:0][REQ_COUNT_W-1:0] buffered;
  logic        [NUM_AGENTS-1:0][REQ_COUNT_W-1:0] drop_pending;
  logic        [NUM_AGENTS-1:0][REQ_COUNT_W-1:0] credits_held;
  logic                                          has_credit;
  logic        [NUM_AGENTS-1:0]                  push;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, the credit count already guards the push.
  logic        [NUM_AGENTS-1:0]                  push_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic        [NUM_AGENTS-1:0]                  head_valid;
  stored_req_t [NUM_AGENTS-1:0]                  head;
  logic        [NUM_AGENTS-1:0]                  head_class;
  logic        [NUM_AGENTS-1:0]                  pop;
  logic                                          drop_with_credit;

  assign incoming  = req_flit_t'(req_flit);
  assign source    = incoming.src;
  assign source_ok = source < AGENT_W'(NUM_AGENTS);

  // Check the opcode against the agent type and the address alignment
  assign line_aligned = incoming.addr[LINE_OFFSET_W-1:0] == '0;
  assign amo_aligned  = incoming.addr[2:0] == '0 && !(incoming.amo == AMO_CAS && incoming.addr[3]);

  always_comb begin
    unique case (incoming.opcode)
      REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITE_BACK, REQ_EVICT: begin
        opcode_ok = source < AGENT_W'(NUM_CA) && line_aligned;
      end
      REQ_RD_ONCE, REQ_WR_FULL, REQ_WR_PARTIAL: begin
        opcode_ok = source >= AGENT_W'(NUM_CA) && line_aligned;
      end
      REQ_ATOMIC: begin
        opcode_ok = incoming.amo <= AMO_CAS && amo_aligned;
      end
      default: begin
        opcode_ok = 1'b0;
      end
    endcase
  end

  // Count credits the home holds per agent
  always_comb begin
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      credits_held[agent] = buffered[agent] + drop_pending[agent];
    end
  end

  assign has_credit = source_ok && (credits_held[source] < REQ_COUNT_W'(REQ_CREDITS));

  // Accept or drop the flit
  always_comb begin
    push = '0;
    if (req_valid && has_credit && opcode_ok) begin
      push[source] = 1'b1;
    end
  end

  assign drop_with_credit          = req_valid && has_credit && !opcode_ok;

  assign errors[ERR_REQ_NO_CREDIT] = req_valid && source_ok && !has_credit;
  assign errors[ERR_REQ_SOURCE]    = req_valid && !source_ok;
  assign errors[ERR_REQ_OPCODE]    = drop_with_credit;

  // Buffer each agent's requests, resent ones (allow_retry clear) ahead of fresh ones
  // A resent request was first sent before every fresh request of its agent that waits here,
  // because it was retried after it left the buffer, so it passes none that its agent sent
  // before it.
  assign stored.opcode             = incoming.opcode;
  assign stored.txn                = incoming.txn;
  assign stored.addr               = incoming.addr;
  assign stored.qos                = incoming.qos;
  assign stored.allow_retry        = incoming.allow_retry;
  assign stored.stream             = incoming.stream;
  assign stored.amo                = incoming.amo;
  assign stored.stash              = incoming.stash;
  assign stored.stash_target       = incoming.stash_target;

  for (genvar agent = 0; agent < NUM_AGENTS; agent++) begin : g_agent
    shn_req_buf #(
        .WIDTH($bits(stored_req_t)),
        .DEPTH(REQ_CREDITS)
    ) u_buffer (
        .clk(clk),
        .rst_n(rst_n),
        .push_valid(push[agent]),
        .push_ready(push_ready[agent]),
        .push_data(stored),
        .push_first(!incoming.allow_retry),
        .pop_valid(head_valid[agent]),
        .pop_ready(pop[agent]),
        .pop_data(head[agent]),
        .count(buffered[agent])
    );

    assign head_class[agent] = head[agent].qos;
  end

  // Arbitration

  logic        [NUM_AGENTS-1:0] grant;
  logic                         grant_valid;
  logic                         load;
  logic                         popped;
  stored_req_t                  granted_flit;
  logic        [   AGENT_W-1:0] granted_agent;
  logic                         out_valid;
  req_flit_t                    out_flit;

  shn_wrr_arb #(
      .N(NUM_AGENTS),
      .WEIGHT_W(4),
      .AGE_W(10)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(head_valid),
      .req_class(head_class),
      .weight(cfg.qos_weight),
      .aging_limit(cfg.aging_limit),
      .advance(load),
      .grant(grant),
      .grant_valid(grant_valid)
  );

  // Select the granted head
  always_comb begin
    granted_flit  = '0;
    granted_agent = '0;
    for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
      if (grant[agent]) begin
        granted_flit  = granted_flit | head[agent];
        granted_agent = granted_agent | AGENT_W'(agent);
      end
    end
  end

  assign load   = !out_valid || req.ready;
  assign popped = load && grant_valid;
  assign pop    = popped ? grant : '0;

  // Hold the request for the pipeline input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (popped) begin
      out_flit.opcode       <= granted_flit.opcode;
      out_flit.src          <= granted_agent;
      out_flit.txn          <= granted_flit.txn;
      out_flit.addr         <= granted_flit.addr;
      out_flit.qos          <= granted_flit.qos;
      out_flit.allow_retry  <= granted_flit.allow_retry;
      out_flit.stream       <= granted_flit.stream;
      out_flit.amo          <= granted_flit.amo;
      out_flit.stash        <= granted_flit.stash;
      out_flit.stash_target <= granted_flit.stash_target;
    end
  end

  assign req.valid = out_valid;
  assign req.flit  = out_flit;

  // Credit return

  logic                  return_pending;
  logic [   AGENT_W-1:0] pending_agent;
  logic [NUM_AGENTS-1:0] pending_nonzero;

  // Pick the lowest agent owed a dropped flit's credit
  always_comb begin
    pending_agent = '0;
    for (int agent = NUM_AGENTS - 1; agent >= 0; agent--) begin
      pending_nonzero[agent] = drop_pending[agent] != '0;
      if (pending_nonzero[agent]) begin
        pending_agent = AGENT_W'(agent);
      end
    end
  end

  // Returns of dropped flits yield to buffer pops
  assign return_pending = !popped && (pending_nonzero != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_pending <= '0;
    end else begin
      for (int unsigned agent = 0; agent < NUM_AGENTS; agent++) begin
        drop_pending[agent] <= drop_pending[agent]
            + REQ_COUNT_W'(drop_with_credit && (source == AGENT_W'(agent)))
            - REQ_COUNT_W'(return_pending && (pending_agent == AGENT_W'(agent)));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crd_valid <= 1'b0;
      crd_agent <= '0;
    end else begin
      crd_valid <= popped || return_pending;
      crd_agent <= popped ? granted_agent : pending_agent;
    end
  end

  // RSP in

  rsp_in_flit_t response;
  logic         response_ok;

  assign response = rsp_in_flit_t'(rsp_in_flit);
  assign response_ok = response.opcode inside {RSPI_SNP_ACK, RSPI_SNP_FWD, RSPI_SNP_DATA, RSPI_COMP_ACK,
                                               RSPI_STASH_TAKE, RSPI_STASH_DECLINE};

  assign errors[ERR_RSP_OPCODE] = rsp_in_valid && !response_ok;

  // Register the response and return its credit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rspin.valid    <= 1'b0;
      rsp_in_crd_rtn <= 1'b0;
    end else begin
      rspin.valid    <= rsp_in_valid && response_ok;
      rsp_in_crd_rtn <= rsp_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_in_valid) begin
      rspin.flit <= response;
    end
  end

  // DAT in

  logic         [      DAT_COUNT_W-1:0] beats_held;
  logic         [      DAT_COUNT_W-1:0] beats_kept;
  logic                                 beat_popped;
  logic         [      DAT_COUNT_W-1:0] ram_count;
  logic         [    DAT_POINTER_W-1:0] write_pointer;
  logic         [    DAT_POINTER_W-1:0] read_pointer;
  logic                                 beat_accept;
  logic                                 read_issue;
  logic                                 read_inflight;
  logic         [    DAT_IN_FLIT_W-1:0] read_data;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the bound checker, the read-ahead rule keeps a slot free.
  logic                                 stage_ready;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 stage_valid;
  dat_in_flit_t                         stage_head;
  logic         [DAT_STAGE_COUNT_W-1:0] stage_count;
  logic                                 head_htid_ok;
  logic                                 head_to_dbuf;
  logic                                 sink_ready;
  logic                                 beat_pop;
  logic                                 beat_discard;

  // Count the beats held from registers alone
  // The count takes a pop one cycle late, so the pop of the last cycle is subtracted here.
  assign beats_kept = beats_held - DAT_COUNT_W'(beat_popped);
  assign beat_accept = dat_in_valid && (beats_kept < DAT_COUNT_W'(DAT_IN_CREDITS));

  assign errors[ERR_DAT_NO_CREDIT] = dat_in_valid && !beat_accept;

  // Store accepted beats
  shn_ram_1r1w #(
      .WIDTH(DAT_IN_FLIT_W),
      .DEPTH(DAT_IN_CREDITS)
  ) u_beat_ram (
      .clk(clk),
      .rd_en(read_issue),
      .rd_addr(read_pointer),
      .rd_data(read_data),
      .wr_en(beat_accept),
      .wr_addr(write_pointer),
      .wr_data(dat_in_flit)
  );

  // Read ahead into the output stage
  // Three stage entries keep one beat per cycle without looking at this cycle's pop, whose
  // ready comes late from the sinks.
  assign read_issue = (ram_count != '0)
      && ((DAT_STAGE_COUNT_W + 1)'(stage_count) + (DAT_STAGE_COUNT_W + 1)'(read_inflight)
          < (DAT_STAGE_COUNT_W + 1)'(DAT_STAGE_DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      ram_count     <= '0;
      read_inflight <= 1'b0;
      beats_held    <= '0;
      beat_popped   <= 1'b0;
    end else begin
      write_pointer <= write_pointer + DAT_POINTER_W'(beat_accept);
      read_pointer  <= read_pointer + DAT_POINTER_W'(read_issue);
      ram_count     <= ram_count + DAT_COUNT_W'(beat_accept) - DAT_COUNT_W'(read_issue);
      read_inflight <= read_issue;
      beats_held    <= beats_kept + DAT_COUNT_W'(beat_accept);
      beat_popped   <= beat_pop;
    end
  end

  shn_fifo #(
      .WIDTH(DAT_IN_FLIT_W),
      .DEPTH(DAT_STAGE_DEPTH)
  ) u_beat_stage (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(read_inflight),
      .push_ready(stage_ready),
      .push_data(read_data),
      .pop_valid(stage_valid),
      .pop_ready(beat_pop),
      .pop_data(stage_head),
      .count(stage_count)
  );

  // Steer the beat to its sink
  assign head_to_dbuf = !htid_is_victim(stage_head.htid);
  assign head_htid_ok = head_to_dbuf ? (stage_head.htid < HTID_W'(TRACKERS))
                                     : (stage_head.htid < HTID_W'(NUM_TRK + VICTIMS));
  assign sink_ready = head_to_dbuf ? datin.ready_dbuf : datin.ready_wbb;
  assign beat_discard = stage_valid && !head_htid_ok;
  assign beat_pop = beat_discard || (stage_valid && sink_ready);

  assign errors[ERR_DAT_HTID] = beat_discard;

  assign datin.valid = stage_valid && head_htid_ok;
  assign datin.flit = stage_head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_in_crd_rtn <= 1'b0;
    end else begin
      dat_in_crd_rtn <= beat_pop;
    end
  end

  // Error events

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_events <= '0;
    end else begin
      err_events <= errors;
    end
  end

endmodule
