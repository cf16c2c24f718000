// Salween-HN register block

module shn_csr
  import shn_pkg::*;
#(
    parameter int unsigned TRACKERS     = NUM_TRK,
    parameter int unsigned POOL_VECTORS = FMP_VECTORS
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    // The specification ignores the protection type.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // Interrupt
    output logic irq,

    // Configuration and maintenance commands
    output cfg_t   cfg,
    output maint_t maint,

    // Status and error events from the units
    input status_t                          status,
    input err_event_t [NUM_ERR_SOURCES-1:0] err,
    input err_hits_t  [NUM_ERR_SOURCES-1:0] err_hits,

    // Stash outcomes from the trackers
    input logic [NUM_STASH_EVENTS-1:0][1:0] stash_hits
);

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_CTRL = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG_INFO = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG_LINE_LO = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG_LINE_HI = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_COUNT = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_POISON_COUNT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_MAP0 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_MAP1 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_QOS_CTRL = 12'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_TRK_MIN = 12'h050;
  localparam logic [APB_ADDR_W-1:0] ADDR_WAY_MASK = 12'h060;
  localparam logic [APB_ADDR_W-1:0] ADDR_POOL_LIMIT = 12'h070;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_BASE_LO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_BASE_HI = 12'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_LIMIT_LO = 12'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_LIMIT_HI = 12'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_FLUSH_CTRL = 12'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCRUB_CTRL = 12'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_POISON_CLEAR = 12'h098;
  localparam logic [APB_ADDR_W-1:0] ADDR_STASH_CTRL = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] ADDR_STASH_COUNT = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] ADDR_OCC_TRK = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_OCC_SF = 12'h104;
  localparam logic [APB_ADDR_W-1:0] ADDR_OCC_POOL = 12'h108;
  localparam int unsigned WORD_STRIDE = 4;
  localparam int unsigned OCC_STRIDE = 16;

  // Sizes
  localparam int unsigned INDEX_W = 3;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned HITS_W = ERR_HITS_W + $clog2(NUM_ERR_SOURCES);
  localparam int unsigned TOTAL_W = HITS_W + $clog2(NUM_ERR_CLASSES);
  localparam int unsigned SOURCE_W = $clog2(NUM_ERR_SOURCES);
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned TRK_MIN_W = TRK_W + 1;
  localparam int unsigned TRK_MIN_SUM_W = TRK_MIN_W + $clog2(NUM_PARTS);
  localparam int unsigned TRK_MIN_SUM_MAX = TRACKERS - NUM_AGENTS;
  localparam int unsigned POOL_LIMIT_W = FMP_INDEX_W + 1;
  localparam int unsigned LINE_LO_W = 32;
  localparam int unsigned LINE_HI_W = LINE_W - LINE_LO_W;
  localparam int unsigned SCRUB_INTERVAL_W = 16;
  localparam int unsigned PART_MAP0_AGENTS = 16;
  localparam int unsigned PART_MAP1_AGENTS = NUM_AGENTS - PART_MAP0_AGENTS;

  // Interrupt bits
  localparam int unsigned IRQ_SF_SBE = 0;
  localparam int unsigned IRQ_SF_DBE = 1;
  localparam int unsigned IRQ_FMP_DBE = 2;
  localparam int unsigned IRQ_DBUF_DBE = 3;
  localparam int unsigned IRQ_AXI_ERR = 4;
  localparam int unsigned IRQ_PROTOCOL = 5;
  localparam int unsigned IRQ_FLUSH_DONE = 6;
  localparam int unsigned IRQ_POISON_CLEAR_DONE = 7;
  localparam logic [IRQ_W-1:0] IRQ_ENABLE_RESET = 8'h3A;

  // Error count classes
  localparam int unsigned CLASS_SF_SBE = 0;
  localparam int unsigned CLASS_SF_DBE = 1;
  localparam int unsigned CLASS_FMP_DBE = 2;
  localparam int unsigned CLASS_DBUF_DBE = 4;
  localparam int unsigned CLASS_AXI = 5;
  localparam int unsigned CLASS_PROTOCOL = 6;

  // Scrub reset interval
  localparam logic [SCRUB_INTERVAL_W-1:0] SCRUB_INTERVAL_RESET = 16'h0100;

  // Reset configuration, with each pool share at the pool size
  function automatic cfg_t reset_config();
    cfg_t value;
    value            = cfg_default();
    value.pool_limit = '{default: POOL_LIMIT_W'(POOL_VECTORS)};
    return value;
  endfunction

  // Register words
  typedef struct packed {
    logic [10:0]    unused_high;
    logic [VIC_W:0] vic_free;
    logic [TRK_W:0] trk_free;
    logic [3:0]     unused_low;
    logic           poison_clear_busy;
    logic           scrub_busy;
    logic           flush_busy;
    logic           init_done;
  } status_word_t;

  typedef struct packed {
    logic [29:0] unused;
    logic        clear_counts;
    logic        clear_log;
  } err_ctrl_word_t;

  typedef struct packed {
    logic                valid;
    logic                overflow;
    logic [1:0]          unused;
    logic                stash;
    logic [SOURCE_W-1:0] source;
    logic [SET_W-1:0]    set;
    logic [WAY_W-1:0]    way;
    logic [AGENT_W-1:0]  agent;
    logic [3:0]          code;
  } log_info_word_t;

  typedef struct packed {
    logic [5:0] unused_high;
    logic [9:0] aging_limit;
    logic [7:0] unused_low;
    logic [3:0] weight1;
    logic [3:0] weight0;
  } qos_word_t;

  typedef struct packed {
    logic [SCRUB_INTERVAL_W-1:0] interval;
    logic [14:0]                 unused;
    logic                        enable;
  } scrub_word_t;

  typedef struct packed {
    logic                 clear_counts;
    logic [26:0]          unused;
    logic [NUM_PARTS-1:0] enable;
  } stash_word_t;

  // Register selected by the address
  typedef enum logic [4:0] {
    REG_NONE,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERR_CTRL,
    REG_ERR_LOG_INFO,
    REG_ERR_LOG_LINE_LO,
    REG_ERR_LOG_LINE_HI,
    REG_ERR_COUNT,
    REG_POISON_COUNT,
    REG_PART_MAP0,
    REG_PART_MAP1,
    REG_QOS_CTRL,
    REG_TRK_MIN,
    REG_WAY_MASK,
    REG_POOL_LIMIT,
    REG_FLUSH_BASE_LO,
    REG_FLUSH_BASE_HI,
    REG_FLUSH_LIMIT_LO,
    REG_FLUSH_LIMIT_HI,
    REG_FLUSH_CTRL,
    REG_SCRUB_CTRL,
    REG_POISON_CLEAR,
    REG_STASH_CTRL,
    REG_STASH_COUNT,
    REG_OCC_TRK,
    REG_OCC_SF,
    REG_OCC_POOL
  } register_e;

  // Stored state
  cfg_t                                               config_q;
  logic           [          LINE_W-1:0]              flush_base_q;
  logic           [          LINE_W-1:0]              flush_limit_q;
  logic                                               flush_start_q;
  logic                                               poison_clear_start_q;
  logic                                               scrub_enable_q;
  logic           [SCRUB_INTERVAL_W-1:0]              scrub_interval_q;
  logic           [           IRQ_W-1:0]              irq_status_q;
  logic           [           IRQ_W-1:0]              irq_enable_q;
  err_event_t                                         log_event_q;
  logic           [        SOURCE_W-1:0]              log_source_q;
  logic                                               log_overflow_q;
  logic           [ NUM_ERR_CLASSES-1:0][COUNT_W-1:0] count_q;
  logic           [NUM_STASH_EVENTS-1:0][COUNT_W-1:0] stash_count_q;

  // APB response
  logic                                               ready_q;
  logic                                               slave_error_q;
  logic           [      APB_DATA_W-1:0]              read_data_q;

  // Access decode
  register_e                                          register;
  logic           [         INDEX_W-1:0]              index;
  logic           [          PART_W-1:0]              partition;
  logic                                               decide;
  logic                                               access;
  logic                                               read_only;
  logic                                               refused;
  logic                                               slave_error;
  logic                                               write_enable;
  logic           [      APB_DATA_W-1:0]              read_data;
  logic                                               maintenance_busy;
  logic           [   TRK_MIN_SUM_W-1:0]              trk_min_sum;
  // Unused bits of a written word are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  qos_word_t                                          qos_write;
  err_ctrl_word_t                                     err_ctrl_write;
  scrub_word_t                                        scrub_write;
  stash_word_t                                        stash_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // Error events
  logic           [ NUM_ERR_SOURCES-1:0]              event_valid;
  logic                                               first_valid;
  err_event_t                                         first_event;
  logic           [        SOURCE_W-1:0]              first_source;
  logic           [ NUM_ERR_CLASSES-1:0][ HITS_W-1:0] class_hits;
  logic           [         TOTAL_W-1:0]              event_total;
  logic           [           IRQ_W-1:0]              irq_set;
  logic                                               clear_log;
  logic                                               clear_counts;
  logic                                               clear_stash_counts;

  // Decode the address
  always_comb begin
    register  = REG_NONE;
    index     = '0;
    partition = '0;
    case (apb_paddr)
      ADDR_STATUS: register = REG_STATUS;
      ADDR_IRQ_STATUS: register = REG_IRQ_STATUS;
      ADDR_IRQ_ENABLE: register = REG_IRQ_ENABLE;
      ADDR_ERR_CTRL: register = REG_ERR_CTRL;
      ADDR_ERR_LOG_INFO: register = REG_ERR_LOG_INFO;
      ADDR_ERR_LOG_LINE_LO: register = REG_ERR_LOG_LINE_LO;
      ADDR_ERR_LOG_LINE_HI: register = REG_ERR_LOG_LINE_HI;
      ADDR_POISON_COUNT: register = REG_POISON_COUNT;
      ADDR_PART_MAP0: register = REG_PART_MAP0;
      ADDR_PART_MAP1: register = REG_PART_MAP1;
      ADDR_QOS_CTRL: register = REG_QOS_CTRL;
      ADDR_FLUSH_BASE_LO: register = REG_FLUSH_BASE_LO;
      ADDR_FLUSH_BASE_HI: register = REG_FLUSH_BASE_HI;
      ADDR_FLUSH_LIMIT_LO: register = REG_FLUSH_LIMIT_LO;
      ADDR_FLUSH_LIMIT_HI: register = REG_FLUSH_LIMIT_HI;
      ADDR_FLUSH_CTRL: register = REG_FLUSH_CTRL;
      ADDR_SCRUB_CTRL: register = REG_SCRUB_CTRL;
      ADDR_POISON_CLEAR: register = REG_POISON_CLEAR;
      ADDR_STASH_CTRL: register = REG_STASH_CTRL;
      default: ;
    endcase

    // Decode the error counts
    for (int unsigned n = 0; n < NUM_ERR_CLASSES; n++) begin
      if (apb_paddr == ADDR_ERR_COUNT + APB_ADDR_W'(WORD_STRIDE * n)) begin
        register = REG_ERR_COUNT;
        index    = INDEX_W'(n);
      end
    end

    // Decode the stash counts
    for (int unsigned n = 0; n < NUM_STASH_EVENTS; n++) begin
      if (apb_paddr == ADDR_STASH_COUNT + APB_ADDR_W'(WORD_STRIDE * n)) begin
        register = REG_STASH_COUNT;
        index    = INDEX_W'(n);
      end
    end

    // Decode the partition registers
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      if (apb_paddr == ADDR_TRK_MIN + APB_ADDR_W'(WORD_STRIDE * p)) begin
        register  = REG_TRK_MIN;
        partition = PART_W'(p);
      end
      if (apb_paddr == ADDR_WAY_MASK + APB_ADDR_W'(WORD_STRIDE * p)) begin
        register  = REG_WAY_MASK;
        partition = PART_W'(p);
      end
      if (apb_paddr == ADDR_POOL_LIMIT + APB_ADDR_W'(WORD_STRIDE * p)) begin
        register  = REG_POOL_LIMIT;
        partition = PART_W'(p);
      end
      if (apb_paddr == ADDR_OCC_TRK + APB_ADDR_W'(OCC_STRIDE * p)) begin
        register  = REG_OCC_TRK;
        partition = PART_W'(p);
      end
      if (apb_paddr == ADDR_OCC_SF + APB_ADDR_W'(OCC_STRIDE * p)) begin
        register  = REG_OCC_SF;
        partition = PART_W'(p);
      end
      if (apb_paddr == ADDR_OCC_POOL + APB_ADDR_W'(OCC_STRIDE * p)) begin
        register  = REG_OCC_POOL;
        partition = PART_W'(p);
      end
    end
  end

  // Select the read word
  always_comb begin
    status_word_t   status_word;
    log_info_word_t log_info_word;
    qos_word_t      qos_word;
    scrub_word_t    scrub_word;
    stash_word_t    stash_word;

    status_word                   = '0;
    status_word.init_done         = status.init_done;
    status_word.flush_busy        = status.flush_busy;
    status_word.scrub_busy        = status.scrub_busy;
    status_word.poison_clear_busy = status.poison_clear_busy;
    status_word.trk_free          = status.trk_free;
    status_word.vic_free          = status.vic_free;

    log_info_word                 = '0;
    log_info_word.valid           = log_event_q.valid;
    log_info_word.overflow        = log_overflow_q;
    log_info_word.source          = log_source_q;
    log_info_word.stash           = log_event_q.stash;
    log_info_word.set             = log_event_q.set;
    log_info_word.way             = log_event_q.way;
    log_info_word.agent           = log_event_q.agent;
    log_info_word.code            = log_event_q.code;

    qos_word                      = '0;
    qos_word.weight0              = config_q.qos_weight[0];
    qos_word.weight1              = config_q.qos_weight[1];
    qos_word.aging_limit          = config_q.aging_limit;

    scrub_word                    = '0;
    scrub_word.enable             = scrub_enable_q;
    scrub_word.interval           = scrub_interval_q;

    stash_word                    = '0;
    stash_word.enable             = config_q.stash_enable;

    read_data                     = '0;
    case (register)
      REG_STATUS: read_data = status_word;
      REG_IRQ_STATUS: read_data = APB_DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable_q);
      REG_ERR_LOG_INFO: read_data = log_info_word;
      REG_ERR_LOG_LINE_LO: read_data = log_event_q.line[LINE_LO_W-1:0];
      REG_ERR_LOG_LINE_HI: read_data = APB_DATA_W'(log_event_q.line[LINE_W-1:LINE_LO_W]);
      REG_ERR_COUNT: read_data = count_q[index];
      REG_POISON_COUNT: read_data = APB_DATA_W'(status.poison_count);
      REG_PART_MAP0: read_data = config_q.agent_part[PART_MAP0_AGENTS-1:0];
      REG_PART_MAP1: read_data = APB_DATA_W'(config_q.agent_part[NUM_AGENTS-1:PART_MAP0_AGENTS]);
      REG_QOS_CTRL: read_data = qos_word;
      REG_TRK_MIN: read_data = APB_DATA_W'(config_q.trk_min[partition]);
      REG_WAY_MASK: read_data = APB_DATA_W'(config_q.way_mask[partition]);
      REG_POOL_LIMIT: read_data = APB_DATA_W'(config_q.pool_limit[partition]);
      REG_FLUSH_BASE_LO: read_data = flush_base_q[LINE_LO_W-1:0];
      REG_FLUSH_BASE_HI: read_data = APB_DATA_W'(flush_base_q[LINE_W-1:LINE_LO_W]);
      REG_FLUSH_LIMIT_LO: read_data = flush_limit_q[LINE_LO_W-1:0];
      REG_FLUSH_LIMIT_HI: read_data = APB_DATA_W'(flush_limit_q[LINE_W-1:LINE_LO_W]);
      REG_SCRUB_CTRL: read_data = scrub_word;
      REG_STASH_CTRL: read_data = stash_word;
      REG_STASH_COUNT: read_data = stash_count_q[index];
      REG_OCC_TRK: read_data = APB_DATA_W'(status.occ_trk[partition]);
      REG_OCC_SF: read_data = APB_DATA_W'(status.occ_sf[partition]);
      REG_OCC_POOL: read_data = APB_DATA_W'(status.occ_pool[partition]);
      default: ;
    endcase
  end

  // Add the minimums with the written one in place
  always_comb begin
    trk_min_sum = TRK_MIN_SUM_W'(apb_pwdata[TRK_MIN_W-1:0]);
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      if (PART_W'(p) != partition) begin
        trk_min_sum = trk_min_sum + TRK_MIN_SUM_W'(config_q.trk_min[p]);
      end
    end
  end

  // A walker must raise its busy flag in the cycle after its start pulse, which is the
  // earliest cycle in which the next APB access can be decided.
  assign maintenance_busy = status.flush_busy || status.poison_clear_busy;

  assign qos_write = qos_word_t'(apb_pwdata);
  assign err_ctrl_write = err_ctrl_word_t'(apb_pwdata);
  assign scrub_write = scrub_word_t'(apb_pwdata);
  assign stash_write = stash_word_t'(apb_pwdata);

  // Classify the access
  always_comb begin
    read_only = 1'b0;
    refused   = 1'b0;
    case (register)
      REG_STATUS, REG_ERR_LOG_INFO, REG_ERR_LOG_LINE_LO, REG_ERR_LOG_LINE_HI, REG_ERR_COUNT,
      REG_POISON_COUNT, REG_STASH_COUNT, REG_OCC_TRK, REG_OCC_SF, REG_OCC_POOL:
      read_only = 1'b1;
      REG_QOS_CTRL: refused = (qos_write.weight0 == '0) || (qos_write.weight1 == '0);
      REG_TRK_MIN: refused = trk_min_sum > TRK_MIN_SUM_W'(TRK_MIN_SUM_MAX);
      REG_WAY_MASK: refused = apb_pwdata[SF_WAYS-1:0] == '0;
      REG_FLUSH_BASE_LO, REG_FLUSH_BASE_HI, REG_FLUSH_LIMIT_LO, REG_FLUSH_LIMIT_HI,
      REG_FLUSH_CTRL, REG_POISON_CLEAR:
      refused = maintenance_busy;
      default: ;
    endcase
  end

  // Decide the access in its first cycle and complete it in the next
  assign decide = apb_psel && apb_penable && !ready_q;
  assign slave_error = (register == REG_NONE)
                       || (apb_pwrite && (read_only || refused || (apb_pstrb != '1)));

  // Register the response, so that no output depends on the address
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q       <= 1'b0;
      slave_error_q <= 1'b0;
      read_data_q   <= '0;
    end else begin
      ready_q       <= decide;
      slave_error_q <= decide && slave_error;
      read_data_q   <= (decide && !apb_pwrite) ? read_data : '0;
    end
  end

  // The flops clear on the first reset edge, so pready is also gated in the cycle in which
  // rst_n falls.
  assign apb_pready = ready_q && rst_n;
  assign apb_pslverr = slave_error_q;
  assign apb_prdata = read_data_q;

  // Write in the completing cycle under the decision of the first
  assign access = apb_psel && apb_penable && apb_pready;
  assign write_enable = access && apb_pwrite && !slave_error_q;

  // Store the configuration
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      config_q <= reset_config();
    end else if (write_enable) begin
      case (register)
        REG_PART_MAP0: config_q.agent_part[PART_MAP0_AGENTS-1:0] <= apb_pwdata;
        REG_PART_MAP1: begin
          config_q.agent_part[NUM_AGENTS-1:PART_MAP0_AGENTS] <=
              apb_pwdata[PART_MAP1_AGENTS*PART_W-1:0];
        end
        REG_QOS_CTRL: begin
          config_q.qos_weight[0] <= qos_write.weight0;
          config_q.qos_weight[1] <= qos_write.weight1;
          config_q.aging_limit   <= qos_write.aging_limit;
        end
        REG_TRK_MIN: config_q.trk_min[partition] <= apb_pwdata[TRK_MIN_W-1:0];
        REG_WAY_MASK: config_q.way_mask[partition] <= apb_pwdata[SF_WAYS-1:0];
        REG_POOL_LIMIT: config_q.pool_limit[partition] <= apb_pwdata[POOL_LIMIT_W-1:0];
        REG_STASH_CTRL: config_q.stash_enable <= stash_write.enable;
        default: ;
      endcase
    end
  end

  // Store the maintenance settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_base_q     <= '0;
      flush_limit_q    <= '0;
      scrub_enable_q   <= 1'b0;
      scrub_interval_q <= SCRUB_INTERVAL_RESET;
    end else if (write_enable) begin
      case (register)
        REG_FLUSH_BASE_LO: flush_base_q[LINE_LO_W-1:0] <= apb_pwdata;
        REG_FLUSH_BASE_HI: flush_base_q[LINE_W-1:LINE_LO_W] <= apb_pwdata[LINE_HI_W-1:0];
        REG_FLUSH_LIMIT_LO: flush_limit_q[LINE_LO_W-1:0] <= apb_pwdata;
        REG_FLUSH_LIMIT_HI: flush_limit_q[LINE_W-1:LINE_LO_W] <= apb_pwdata[LINE_HI_W-1:0];
        REG_SCRUB_CTRL: begin
          scrub_enable_q   <= scrub_write.enable;
          scrub_interval_q <= scrub_write.interval;
        end
        default: ;
      endcase
    end
  end

  // Pulse the maintenance commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_start_q        <= 1'b0;
      poison_clear_start_q <= 1'b0;
    end else begin
      flush_start_q        <= write_enable && (register == REG_FLUSH_CTRL) && apb_pwdata[0];
      poison_clear_start_q <= write_enable && (register == REG_POISON_CLEAR) && apb_pwdata[0];
    end
  end

  // Store the interrupt enables
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q <= IRQ_ENABLE_RESET;
    end else if (write_enable && (register == REG_IRQ_ENABLE)) begin
      irq_enable_q <= apb_pwdata[IRQ_W-1:0];
    end
  end

  // Pick the lowest source with an event
  always_comb begin
    first_valid  = 1'b0;
    first_event  = '0;
    first_source = '0;
    for (int source = NUM_ERR_SOURCES - 1; source >= 0; source--) begin
      event_valid[source] = err[source].valid && (err[source].code != '0);
      if (event_valid[source]) begin
        first_valid  = 1'b1;
        first_event  = err[source];
        first_source = SOURCE_W'(source);
      end
    end
  end

  // Count every event of the cycle by class
  always_comb begin
    class_hits  = '0;
    event_total = '0;
    for (int unsigned source = 0; source < NUM_ERR_SOURCES; source++) begin
      for (int unsigned class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
        class_hits[class_index] = class_hits[class_index] + HITS_W'(err_hits[source][class_index]);
        event_total = event_total + TOTAL_W'(err_hits[source][class_index]);
      end
    end
  end

  // Collect the interrupts of the classes
  always_comb begin
    irq_set                        = '0;
    irq_set[IRQ_SF_SBE]            = class_hits[CLASS_SF_SBE] != '0;
    irq_set[IRQ_SF_DBE]            = class_hits[CLASS_SF_DBE] != '0;
    irq_set[IRQ_FMP_DBE]           = class_hits[CLASS_FMP_DBE] != '0;
    irq_set[IRQ_DBUF_DBE]          = class_hits[CLASS_DBUF_DBE] != '0;
    irq_set[IRQ_AXI_ERR]           = class_hits[CLASS_AXI] != '0;
    irq_set[IRQ_PROTOCOL]          = class_hits[CLASS_PROTOCOL] != '0;
    irq_set[IRQ_FLUSH_DONE]        = status.flush_done;
    irq_set[IRQ_POISON_CLEAR_DONE] = status.poison_clear_done;
  end

  // A clear takes effect before the events of its own cycle, so an event that meets a clear
  // is logged and counted.
  assign clear_log = write_enable && (register == REG_ERR_CTRL) && err_ctrl_write.clear_log;
  assign clear_counts = write_enable && (register == REG_ERR_CTRL) && err_ctrl_write.clear_counts;
  assign clear_stash_counts = write_enable && (register == REG_STASH_CTRL)
                              && stash_write.clear_counts;

  // Keep the first error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_event_q  <= '0;
      log_source_q <= '0;
    end else if (first_valid && (!log_event_q.valid || clear_log)) begin
      log_event_q  <= first_event;
      log_source_q <= first_source;
    end else if (clear_log) begin
      log_event_q  <= '0;
      log_source_q <= '0;
    end
  end

  // Flag an error that the log could not keep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_overflow_q <= 1'b0;
    end else if (clear_log || !log_event_q.valid) begin
      log_overflow_q <= event_total > TOTAL_W'(1);
    end else if (event_total != '0) begin
      log_overflow_q <= 1'b1;
    end
  end

  // Count errors with saturation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
        logic [COUNT_W:0] sum;
        sum = (clear_counts ? '0 : {1'b0, count_q[class_index]})
              + (COUNT_W + 1)'(class_hits[class_index]);
        count_q[class_index] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // Count stash outcomes with saturation
  // ERR_CTRL.CLEAR_COUNTS leaves these counts alone.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_count_q <= '0;
    end else begin
      for (int unsigned kind = 0; kind < NUM_STASH_EVENTS; kind++) begin
        logic [COUNT_W:0] sum;
        sum = (clear_stash_counts ? '0 : {1'b0, stash_count_q[kind]})
              + (COUNT_W + 1)'(stash_hits[kind]);
        stash_count_q[kind] <= sum[COUNT_W] ? '1 : sum[COUNT_W-1:0];
      end
    end
  end

  // Set and clear the interrupt events, a new event winning over its clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (write_enable && (register == REG_IRQ_STATUS)) begin
      irq_status_q <= (irq_status_q & ~apb_pwdata[IRQ_W-1:0]) | irq_set;
    end else begin
      irq_status_q <= irq_status_q | irq_set;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // Drive the configuration, limiting the pool share to the pool size
  always_comb begin
    cfg = config_q;
    for (int unsigned p = 0; p < NUM_PARTS; p++) begin
      if (config_q.pool_limit[p] > POOL_LIMIT_W'(POOL_VECTORS)) begin
        cfg.pool_limit[p] = POOL_LIMIT_W'(POOL_VECTORS);
      end
    end
  end

  // Drive the maintenance commands
  always_comb begin
    maint                    = '0;
    maint.flush_start        = flush_start_q;
    maint.flush_base         = flush_base_q;
    maint.flush_limit        = flush_limit_q;
    maint.scrub_enable       = scrub_enable_q;
    maint.scrub_interval     = scrub_interval_q;
    maint.poison_clear_start = poison_clear_start_q;
  end

endmodule
