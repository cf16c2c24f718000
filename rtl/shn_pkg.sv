// Salween-HN shared definitions

package shn_pkg;

  // The package lists every size and field of the specification, and no single unit uses them all
  /* verilator lint_off UNUSEDPARAM */

  // Address and line
  localparam int unsigned PA_W = 48;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_W = PA_W - LINE_OFFSET_W;
  localparam int unsigned LINE_BYTES = 64;

  // Agents
  localparam int unsigned NUM_CA = 16;
  localparam int unsigned NUM_IO = 4;
  localparam int unsigned NUM_AGENTS = NUM_CA + NUM_IO;
  localparam int unsigned AGENT_W = 5;
  localparam int unsigned CA_W = 4;
  localparam int unsigned TXN_W = 8;
  localparam int unsigned NUM_QOS = 2;

  // Partitions
  localparam int unsigned NUM_PARTS = 4;
  localparam int unsigned PART_W = 2;

  // Snoop filter
  localparam int unsigned SF_SETS = 2048;
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned SF_BANKS = 4;
  localparam int unsigned SET_W = $clog2(SF_SETS);
  localparam int unsigned WAY_W = $clog2(SF_WAYS);
  localparam int unsigned BANK_W = $clog2(SF_BANKS);
  localparam int unsigned TAG_W = LINE_W - SET_W;
  localparam int unsigned PLRU_W = SF_WAYS - 1;

  // Full-map pool
  localparam int unsigned FMP_VECTORS = 1024;
  localparam int unsigned FMP_INDEX_W = $clog2(FMP_VECTORS);

  // Trackers, victims and home transaction IDs
  localparam int unsigned NUM_TRK = 128;
  localparam int unsigned TRK_W = $clog2(NUM_TRK);
  localparam int unsigned NUM_VIC = 16;
  localparam int unsigned VIC_W = $clog2(NUM_VIC);
  localparam int unsigned HTID_W = 8;
  localparam int unsigned NUM_HTID = NUM_TRK + NUM_VIC;

  // Data buffer and write-back buffer
  localparam int unsigned DBUF_LINES = NUM_TRK;
  localparam int unsigned WBB_LINES = NUM_VIC;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam int unsigned BEATS_PER_LINE = 2;

  // Memory master
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_READ_IDS = 64;
  localparam int unsigned AXI_WRITE_IDS = 64;
  localparam int unsigned AXI_ADDR_W = PA_W;
  localparam int unsigned AXI_DATA_W = BEAT_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;

  // Credits
  localparam int unsigned REQ_CREDITS = 4;
  localparam int unsigned RSP_IN_CREDITS = 16;
  localparam int unsigned DAT_IN_CREDITS = 16;
  localparam int unsigned SNP_CREDITS = 16;
  localparam int unsigned RSP_OUT_CREDITS = 16;
  localparam int unsigned DAT_OUT_CREDITS = 16;

  // I/O write streams
  localparam int unsigned NUM_STREAMS = 32;
  localparam int unsigned STREAM_W = $clog2(NUM_STREAMS);

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // Line states seen by agents
  typedef enum logic [1:0] {
    ST_I = 2'd0,
    ST_S = 2'd1,
    ST_E = 2'd2,
    ST_M = 2'd3
  } grant_e;

  // Request opcodes
  typedef enum logic [3:0] {
    REQ_RD_SHARED  = 4'h1,
    REQ_RD_UNIQUE  = 4'h2,
    REQ_UPGRADE    = 4'h3,
    REQ_WRITE_BACK = 4'h4,
    REQ_EVICT      = 4'h5,
    REQ_RD_ONCE    = 4'h8,
    REQ_WR_FULL    = 4'h9,
    REQ_WR_PARTIAL = 4'hA,
    REQ_ATOMIC     = 4'hC
  } req_op_e;

  // Atomic operations
  typedef enum logic [2:0] {
    AMO_ADD  = 3'd0,
    AMO_SMIN = 3'd1,
    AMO_SMAX = 3'd2,
    AMO_UMIN = 3'd3,
    AMO_UMAX = 3'd4,
    AMO_SWAP = 3'd5,
    AMO_CAS  = 3'd6
  } amo_op_e;

  // Snoop opcodes
  typedef enum logic [2:0] {
    SNP_FWD_SHARED = 3'd1,
    SNP_FWD_UNIQUE = 3'd2,
    SNP_FWD_ONCE   = 3'd3,
    SNP_INV        = 3'd4,
    SNP_INV_HOME   = 3'd5,
    SNP_STASH      = 3'd6
  } snp_op_e;

  // Inbound response opcodes
  typedef enum logic [2:0] {
    RSPI_SNP_ACK  = 3'd1,
    RSPI_SNP_FWD  = 3'd2,
    RSPI_SNP_DATA = 3'd3,
    RSPI_COMP_ACK = 3'd4,
    RSPI_STASH_TAKE = 3'd5,
    RSPI_STASH_DECLINE = 3'd6
  } rsp_in_op_e;

  // Outbound response opcodes
  typedef enum logic [2:0] {
    RSPO_COMP         = 3'd1,
    RSPO_COMP_STALE   = 3'd2,
    RSPO_DBUF_GRANT   = 3'd3,
    RSPO_ORDER_ACK    = 3'd4,
    RSPO_WRITE_COMP   = 3'd5,
    RSPO_RETRY        = 3'd6,
    RSPO_CREDIT_GRANT = 3'd7
  } rsp_out_op_e;

  // Inbound data kinds
  typedef enum logic {
    DATI_WRITE = 1'b0,
    DATI_SNOOP = 1'b1
  } dat_in_kind_e;

  // REQ flit
  typedef struct packed {
    req_op_e               opcode;
    logic [AGENT_W-1:0]    src;
    logic [TXN_W-1:0]      txn;
    logic [PA_W-1:0]       addr;
    logic                  qos;
    logic                  allow_retry;
    logic [STREAM_W-1:0]   stream;
    amo_op_e               amo;
    logic                  stash;
    logic [AGENT_W-1:0]    stash_target;
  } req_flit_t;

  // SNP flit
  typedef struct packed {
    snp_op_e               opcode;
    logic [AGENT_W-1:0]    dst;
    logic [HTID_W-1:0]     htid;
    logic [LINE_W-1:0]     line;
    logic [AGENT_W-1:0]    fwd_agent;
    logic [TXN_W-1:0]      fwd_txn;
  } snp_flit_t;

  // RSP in flit
  typedef struct packed {
    rsp_in_op_e            opcode;
    logic [AGENT_W-1:0]    src;
    logic [HTID_W-1:0]     htid;
    logic [TXN_W-1:0]      txn;
    logic                  dirty;
  } rsp_in_flit_t;

  // DAT in flit
  typedef struct packed {
    logic [AGENT_W-1:0]    src;
    logic [HTID_W-1:0]     htid;
    logic                  beat;
    dat_in_kind_e          kind;
    logic                  dirty;
    logic [BEAT_BYTES-1:0] be;
    logic [BEAT_W-1:0]     data;
  } dat_in_flit_t;

  // RSP out flit
  typedef struct packed {
    rsp_out_op_e           opcode;
    logic [AGENT_W-1:0]    dst;
    logic [TXN_W-1:0]      txn;
    logic [HTID_W-1:0]     htid;
    grant_e                state;
    logic                  qos;
    logic                  err;
  } rsp_out_flit_t;

  // DAT out flit, also the agent-to-agent forwarded data format
  typedef struct packed {
    logic [AGENT_W-1:0]    dst;
    logic [TXN_W-1:0]      txn;
    logic [HTID_W-1:0]     htid;
    logic                  beat;
    grant_e                state;
    logic                  err;
    logic [BEAT_W-1:0]     data;
  } dat_out_flit_t;

  localparam int unsigned REQ_FLIT_W = $bits(req_flit_t);
  localparam int unsigned SNP_FLIT_W = $bits(snp_flit_t);
  localparam int unsigned RSP_IN_FLIT_W = $bits(rsp_in_flit_t);
  localparam int unsigned DAT_IN_FLIT_W = $bits(dat_in_flit_t);
  localparam int unsigned RSP_OUT_FLIT_W = $bits(rsp_out_flit_t);
  localparam int unsigned DAT_OUT_FLIT_W = $bits(dat_out_flit_t);

  // Filter entry modes
  typedef enum logic [1:0] {
    MODE_PTR    = 2'd0,
    MODE_MAP    = 2'd1,
    MODE_BCAST  = 2'd2,
    MODE_POISON = 2'd3
  } sf_mode_e;

  // Sharer pointer
  typedef struct packed {
    logic            valid;
    logic [CA_W-1:0] ca;
  } sf_ptr_t;

  // Tag word data
  typedef struct packed {
    logic              valid;
    logic [PART_W-1:0] part;
    logic [TAG_W-1:0]  tag;
  } sf_tag_t;

  // State word data
  typedef struct packed {
    sf_mode_e          mode;
    logic [9:0]        payload;
    sf_ptr_t           owner;
    logic [PART_W-1:0] part;
  } sf_state_t;

  localparam int unsigned SF_TAG_DATA_W = $bits(sf_tag_t);
  localparam int unsigned SF_STATE_DATA_W = $bits(sf_state_t);
  localparam int unsigned SF_TAG_CODE_W = SF_TAG_DATA_W + 7;
  localparam int unsigned SF_STATE_CODE_W = SF_STATE_DATA_W + 6;
  localparam int unsigned SF_WAY_CODE_W = SF_TAG_CODE_W + SF_STATE_CODE_W;
  localparam int unsigned SF_ROW_W = SF_WAYS * SF_WAY_CODE_W + PLRU_W + SF_TAG_CODE_W + SF_STATE_CODE_W;

  // Pool vector codeword
  localparam int unsigned FMP_DATA_W = NUM_CA;
  localparam int unsigned FMP_CODE_W = FMP_DATA_W + 6;

  // Data buffer word codeword
  localparam int unsigned DBUF_WORD_W = 64;
  localparam int unsigned DBUF_CODE_W = DBUF_WORD_W + 8;

  // Lookup issued to the home pipeline
  typedef struct packed {
    logic [TRK_W-1:0]   trk;
    req_op_e            opcode;
    logic [LINE_W-1:0]  line;
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn;
    logic [PART_W-1:0]  part;
    logic               swept;
    logic               stash_blocked;
    logic               buffered;
    logic               stash;
    logic [CA_W-1:0]    stash_target;
    logic               install;
  } look_t;

  // Replay causes
  typedef enum logic [1:0] {
    RPL_NO_VICTIM    = 2'd0,
    RPL_ALL_BUSY     = 2'd1,
    RPL_VICTIM_AHEAD = 2'd2
  } replay_e;

  // Tracker action kinds
  typedef enum logic [3:0] {
    ACT_REPLAY     = 4'd0,
    ACT_READ_MEM   = 4'd1,
    ACT_READ_FWD   = 4'd2,
    ACT_UPGRADE    = 4'd3,
    ACT_WRITE_BACK = 4'd4,
    ACT_STALE      = 4'd5,
    ACT_EVICT      = 4'd6,
    ACT_WRITE      = 4'd7,
    ACT_ATOMIC     = 4'd8,
    ACT_INSTALL    = 4'd9,
    ACT_CANCEL     = 4'd10
  } act_kind_e;

  // Action record from HP4 to the tracker
  typedef struct packed {
    logic [TRK_W-1:0] trk;
    act_kind_e        kind;
    replay_e          replay;
    logic [VIC_W-1:0] replay_vic;
    logic             replay_sweep;
    grant_e           grant;
    logic             snooped;
    logic             fwd_unique;
    logic             stash_go;
    logic             record_valid;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } act_t;

  // Snoop job from HP4
  typedef struct packed {
    logic [HTID_W-1:0]  htid;
    logic [LINE_W-1:0]  line;
    logic [PART_W-1:0]  part;
    logic [NUM_CA-1:0]  inv_mask;
    logic [NUM_CA-1:0]  home_mask;
    logic               fwd_valid;
    snp_op_e            fwd_op;
    logic [CA_W-1:0]    fwd_target;
    logic [AGENT_W-1:0] req_agent;
    logic [TXN_W-1:0]   req_txn;
  } snoop_job_t;

  // Victim created at HP4
  typedef struct packed {
    logic [VIC_W-1:0]  vic;
    logic [LINE_W-1:0] line;
    logic [PART_W-1:0] part;
    logic [NUM_CA-1:0] holders;
    sf_ptr_t           owner;
    logic              broadcast;
    logic              behind_lookup;
  } victim_t;

  // Configuration from the registers
  typedef struct packed {
    logic [NUM_AGENTS-1:0][PART_W-1:0] agent_part;
    logic [NUM_QOS-1:0][3:0]           qos_weight;
    logic [9:0]                        aging_limit;
    logic [NUM_PARTS-1:0][TRK_W:0]     trk_min;
    logic [NUM_PARTS-1:0][SF_WAYS-1:0] way_mask;
    logic [NUM_PARTS-1:0][FMP_INDEX_W:0] pool_limit;
    logic [NUM_PARTS-1:0]              stash_enable;
  } cfg_t;

  // Reset configuration: every agent in partition 0 with all ways and pool vectors open
  function automatic cfg_t cfg_default();
    cfg_t cfg;
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      cfg.agent_part[agent] = PART_W'(0);
    end
    cfg.qos_weight = '{default: 4'd1};
    cfg.aging_limit = 10'd128;
    cfg.trk_min = '{default: '0};
    cfg.way_mask = '{default: '1};
    cfg.pool_limit = '{default: (FMP_INDEX_W + 1)'(FMP_VECTORS)};
    cfg.stash_enable = '0;
    return cfg;
  endfunction

  // Error event reported to the register block
  typedef struct packed {
    logic               valid;
    logic [3:0]         code;
    logic               stash;
    logic [AGENT_W-1:0] agent;
    logic [SET_W-1:0]   set;
    logic [WAY_W-1:0]   way;
    logic [LINE_W-1:0]  line;
  } err_event_t;

  localparam int unsigned NUM_ERR_SOURCES = 8;
  localparam int unsigned NUM_ERR_CLASSES = 7;
  localparam int unsigned ERR_HITS_W = 4;

  // Events of one source in one cycle, counted by class
  typedef logic [NUM_ERR_CLASSES-1:0][ERR_HITS_W-1:0] err_hits_t;

  // Error count class of a code
  function automatic int unsigned err_class_of(input logic [3:0] code);
    case (code)
      4'd1: return 0;
      4'd2, 4'd3, 4'd4: return 1;
      4'd5: return 2;
      4'd15: return 3;
      4'd6: return 4;
      4'd7, 4'd8, 4'd9: return 5;
      default: return 6;
    endcase
  endfunction

  // Stash outcome events, one bit each, counted by the register block
  localparam int unsigned STASH_TAKEN = 0;
  localparam int unsigned STASH_DECLINED = 1;
  localparam int unsigned STASH_DROPPED = 2;
  localparam int unsigned STASH_CANCELLED = 3;
  localparam int unsigned NUM_STASH_EVENTS = 4;

  // Filter status from the home pipeline and its walkers
  typedef struct packed {
    logic                       init_done;
    logic                       flush_busy;
    logic                       flush_done;
    logic                       scrub_busy;
    logic                       poison_clear_busy;
    logic                       poison_clear_done;
    logic [15:0]                poison_count;
    logic [NUM_PARTS-1:0][15:0] occupancy;
  } sf_status_t;

  // Status and occupancy seen by the register block
  typedef struct packed {
    logic                                init_done;
    logic                                flush_busy;
    logic                                scrub_busy;
    logic                                poison_clear_busy;
    logic                                flush_done;
    logic                                poison_clear_done;
    logic [TRK_W:0]                      trk_free;
    logic [VIC_W:0]                      vic_free;
    logic [15:0]                         poison_count;
    logic [NUM_PARTS-1:0][TRK_W:0]       occ_trk;
    logic [NUM_PARTS-1:0][15:0]          occ_sf;
    logic [NUM_PARTS-1:0][FMP_INDEX_W:0] occ_pool;
  } status_t;

  // Maintenance commands from the register block
  typedef struct packed {
    logic              flush_start;
    logic [LINE_W-1:0] flush_base;
    logic [LINE_W-1:0] flush_limit;
    logic              scrub_enable;
    logic [15:0]       scrub_interval;
    logic              poison_clear_start;
  } maint_t;

  // Tell victim entries from trackers by home transaction ID
  function automatic logic htid_is_victim(input logic [HTID_W-1:0] htid);
    return htid >= HTID_W'(NUM_TRK);
  endfunction

  // Set index hash and tag, each reading only part of the line address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(input logic [LINE_W-1:0] line);
    return line[SET_W-1:0] ^ line[2*SET_W-1:SET_W];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(input logic [LINE_W-1:0] line);
    return line[LINE_W-1:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage
