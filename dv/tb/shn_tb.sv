// Salween-HN top-level testbench

module shn_tb
  import shn_pkg::*;
;

  localparam int unsigned CA_ENTRIES = 16;
  // Cache capacity of a CA model; tests set the depth they use
  localparam int unsigned CA_CACHE_ENTRIES = 512;
  localparam int unsigned AGENT_SLOTS = 24;
  // Request slots of an IO agent; tests set the number they use
  localparam int unsigned IO_SLOTS = 32;
  localparam int unsigned IO_SLOTS_USED = 12;
  localparam int unsigned CHECKED_SLOTS = IO_SLOTS > AGENT_SLOTS ? IO_SLOTS : AGENT_SLOTS;
  localparam int unsigned CA_COPIES = CA_CACHE_ENTRIES + AGENT_SLOTS;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;

  // Commands understood by the agents
  localparam logic [3:0] CMD_READ = 4'd1;
  localparam logic [3:0] CMD_WRITE = 4'd2;
  localparam logic [3:0] CMD_EVICT = 4'd3;
  localparam logic [3:0] CMD_IO_READ = 4'd5;
  localparam logic [3:0] CMD_IO_WRITE_FULL = 4'd6;
  localparam logic [3:0] CMD_IO_WRITE_PARTIAL = 4'd7;
  localparam logic [3:0] CMD_ATOMIC = 4'd8;
  localparam logic [3:0] CMD_IO_READ_AFTER_RESET = 4'd9;
  localparam logic [3:0] CMD_READ_AFTER_RESET = 4'd10;

  typedef struct packed {
    logic [3:0]      op;
    logic [PA_W-1:0] addr;
    logic [63:0]     data;
    logic [63:0]     aux;
    logic [7:0]      param;
    logic [5:0]      stash;
    logic [31:0]     tag;
  } command_t;

  typedef struct packed {
    logic                 ok;
    logic [LINE_BITS-1:0] data;
  } result_t;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  // Home ports
  logic req_valid;
  req_flit_t req_flit;
  logic crd_valid;
  logic [AGENT_W-1:0] crd_agent;
  logic rsp_in_valid;
  rsp_in_flit_t rsp_in_flit;
  logic rsp_in_crd_rtn;
  logic dat_in_valid;
  dat_in_flit_t dat_in_flit;
  logic dat_in_crd_rtn;
  logic snp_valid;
  snp_flit_t snp_flit;
  logic snp_crd_rtn;
  logic rsp_out_valid;
  rsp_out_flit_t rsp_out_flit;
  logic rsp_out_crd_rtn;
  logic dat_out_valid;
  dat_out_flit_t dat_out_flit;
  logic dat_out_crd_rtn;

  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_W-1:0] apb_paddr;
  logic [APB_DATA_W-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [APB_DATA_W-1:0] apb_prdata;
  logic apb_pslverr;
  logic irq;

  // Agent side of the fabric
  logic [NUM_AGENTS-1:0] agent_req_valid;
  req_flit_t [NUM_AGENTS-1:0] agent_req_flit;
  logic [NUM_AGENTS-1:0] agent_rsp_valid;
  rsp_in_flit_t [NUM_AGENTS-1:0] agent_rsp_flit;
  logic [NUM_AGENTS-1:0] agent_dat_valid;
  dat_in_flit_t [NUM_AGENTS-1:0] agent_dat_flit;
  logic [NUM_AGENTS-1:0] agent_fwd_valid;
  dat_out_flit_t [NUM_AGENTS-1:0] agent_fwd_flit;
  logic [NUM_AGENTS-1:0] to_agent_snp_valid;
  snp_flit_t [NUM_AGENTS-1:0] to_agent_snp_flit;
  logic [NUM_AGENTS-1:0] to_agent_rsp_valid;
  rsp_out_flit_t [NUM_AGENTS-1:0] to_agent_rsp_flit;
  logic [NUM_AGENTS-1:0] to_agent_dat_valid;
  logic [NUM_AGENTS-1:0] to_agent_dat_forwarded;
  dat_out_flit_t [NUM_AGENTS-1:0] to_agent_dat_flit;

  // Commands and results
  logic [NUM_AGENTS-1:0] cmd_valid;
  command_t [NUM_AGENTS-1:0] cmd;
  logic [NUM_AGENTS-1:0] done_valid;
  logic [NUM_AGENTS-1:0][31:0] done_tag;
  logic [NUM_AGENTS-1:0] done_ok;
  logic [NUM_AGENTS-1:0][LINE_BITS-1:0] done_data;
  shn_tb_pkg::shn_request_table requests = new();

  // Checker inputs
  logic [NUM_CA-1:0][CA_COPIES-1:0] copy_valid;
  logic [NUM_CA-1:0][CA_COPIES-1:0][LINE_W-1:0] copy_line;
  logic [NUM_CA-1:0][CA_COPIES-1:0][2:0] copy_state;
  logic [NUM_CA-1:0][CA_COPIES-1:0] copy_stashed;
  logic [NUM_CA-1:0][shn_ca_pkg::STASH_SLOTS-1:0] ca_stash_busy;
  logic [NUM_CA-1:0][shn_ca_pkg::STASH_SLOTS-1:0][LINE_W-1:0] ca_stash_busy_line;
  logic [NUM_CA-1:0][31:0] ca_stash_takes;
  logic [NUM_CA-1:0][31:0] ca_stash_declines;
  logic [NUM_CA-1:0][31:0] ca_stash_installs;
  logic [NUM_CA-1:0][31:0] ca_stash_cancels;
  logic [NUM_AGENTS-1:0][CHECKED_SLOTS-1:0] slot_busy;
  logic [NUM_AGENTS-1:0][CHECKED_SLOTS-1:0][31:0] slot_sequence;

  // Error counts
  logic [NUM_AGENTS-1:0][31:0] agent_errors;
  logic [NUM_CA-1:0][31:0] ca_loads;
  logic [NUM_CA-1:0][31:0] ca_stores;
  logic [31:0] fabric_errors;
  logic [31:0] checker_errors;
  logic [31:0] worst_latency;
  logic [31:0] mem_errors;
  logic [31:0] apb_errors;
  logic [31:0] ref_errors;
  logic [31:0] monitor_errors;

  logic [NUM_AGENTS-1:0] post_reset_valid;
  req_flit_t [NUM_AGENTS-1:0] post_reset_flit;
  logic poke_in_reset;
  logic reset_ending;
  logic strict_reset;
  logic any_post_reset_valid;
  req_flit_t any_post_reset_flit;

  // Agent IDs are variables so that the agent code is shared by every instance
  logic [NUM_AGENTS-1:0][AGENT_W-1:0] agent_ids;

  // Caching-agent depth and class; most tests keep 8 lines and 12 requests
  int unsigned ca_entry_limit[NUM_CA];
  int unsigned ca_slot_limit[NUM_CA];
  logic [NUM_CA-1:0][1:0] ca_class_select;
  int unsigned io_slot_limit[NUM_IO];

  // Stash policy of each CA: a take percentage used under STASH_BY_RATE, or a forced answer
  int unsigned ca_stash_take_percent[NUM_CA];
  int ca_stash_mode[NUM_CA];

  // Answer delays in cycles: of every snoop but a stash offer, and of stash offers
  int unsigned ca_snoop_answer_delay[NUM_CA];
  int unsigned ca_stash_answer_delay[NUM_CA];

  // Lowest txn a CA picks for a stash; txns below AGENT_SLOTS may then meet its request txns
  int unsigned ca_stash_txn_low[NUM_CA];

  // Wrong stash answers of each CA, and the cycles to the second message of one
  int ca_stash_fault[NUM_CA];
  int unsigned ca_stash_fault_delay[NUM_CA];

  initial begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) agent_ids[agent] = AGENT_W'(agent);
    for (int io = 0; io < NUM_IO; io++) io_slot_limit[io] = IO_SLOTS_USED;
    for (int agent = 0; agent < NUM_CA; agent++) begin
      ca_entry_limit[agent]  = 8;
      ca_slot_limit[agent]   = 12;
      ca_class_select[agent] = 2'b00;
      ca_stash_take_percent[agent] = 50;
      ca_stash_mode[agent] = shn_ca_pkg::STASH_BY_RATE;
      ca_snoop_answer_delay[agent] = 0;
      ca_stash_answer_delay[agent] = 0;
      ca_stash_txn_low[agent] = AGENT_SLOTS;
      ca_stash_fault[agent] = shn_ca_pkg::STASH_FAULT_NONE;
      ca_stash_fault_delay[agent] = 0;
    end
  end

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Design under test
  shn_top u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_flit       (req_flit),
      .crd_valid      (crd_valid),
      .crd_agent      (crd_agent),
      .rsp_in_valid   (rsp_in_valid),
      .rsp_in_flit    (rsp_in_flit),
      .rsp_in_crd_rtn (rsp_in_crd_rtn),
      .dat_in_valid   (dat_in_valid),
      .dat_in_flit    (dat_in_flit),
      .dat_in_crd_rtn (dat_in_crd_rtn),
      .snp_valid      (snp_valid),
      .snp_flit       (snp_flit),
      .snp_crd_rtn    (snp_crd_rtn),
      .rsp_out_valid  (rsp_out_valid),
      .rsp_out_flit   (rsp_out_flit),
      .rsp_out_crd_rtn(rsp_out_crd_rtn),
      .dat_out_valid  (dat_out_valid),
      .dat_out_flit   (dat_out_flit),
      .dat_out_crd_rtn(dat_out_crd_rtn),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_awcache    (axi_awcache),
      .axi_awprot     (axi_awprot),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_arcache    (axi_arcache),
      .axi_arprot     (axi_arprot),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_pready     (apb_pready),
      .apb_prdata     (apb_prdata),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq)
  );

  // Fabric
  always_comb begin
    any_post_reset_valid = 1'b0;
    any_post_reset_flit  = '0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (post_reset_valid[agent] && !any_post_reset_valid) begin
        any_post_reset_valid = 1'b1;
        any_post_reset_flit  = post_reset_flit[agent];
      end
    end
  end

  shn_fabric u_fabric (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .req_valid             (req_valid),
      .req_flit              (req_flit),
      .crd_valid             (crd_valid),
      .crd_agent             (crd_agent),
      .rsp_in_valid          (rsp_in_valid),
      .rsp_in_flit           (rsp_in_flit),
      .rsp_in_crd_rtn        (rsp_in_crd_rtn),
      .dat_in_valid          (dat_in_valid),
      .dat_in_flit           (dat_in_flit),
      .dat_in_crd_rtn        (dat_in_crd_rtn),
      .snp_valid             (snp_valid),
      .snp_flit              (snp_flit),
      .snp_crd_rtn           (snp_crd_rtn),
      .rsp_out_valid         (rsp_out_valid),
      .rsp_out_flit          (rsp_out_flit),
      .rsp_out_crd_rtn       (rsp_out_crd_rtn),
      .dat_out_valid         (dat_out_valid),
      .dat_out_flit          (dat_out_flit),
      .dat_out_crd_rtn       (dat_out_crd_rtn),
      .agent_req_valid       (agent_req_valid),
      .agent_req_flit        (agent_req_flit),
      .agent_rsp_valid       (agent_rsp_valid),
      .agent_rsp_flit        (agent_rsp_flit),
      .agent_dat_valid       (agent_dat_valid),
      .agent_dat_flit        (agent_dat_flit),
      .agent_fwd_valid       (agent_fwd_valid),
      .agent_fwd_flit        (agent_fwd_flit),
      .to_agent_snp_valid    (to_agent_snp_valid),
      .to_agent_snp_flit     (to_agent_snp_flit),
      .to_agent_rsp_valid    (to_agent_rsp_valid),
      .to_agent_rsp_flit     (to_agent_rsp_flit),
      .to_agent_dat_valid    (to_agent_dat_valid),
      .to_agent_dat_forwarded(to_agent_dat_forwarded),
      .to_agent_dat_flit     (to_agent_dat_flit),
      .post_reset_req_valid  (any_post_reset_valid),
      .post_reset_req_flit   (any_post_reset_flit),
      .reset_ending          (reset_ending),
      .poke_in_reset         (poke_in_reset),
      .error_count           (fabric_errors)
  );

  // Caching agents
  for (genvar ca = 0; ca < NUM_CA; ca++) begin : g_ca
    shn_ca_agent #(
        .ENTRIES(CA_CACHE_ENTRIES),
        .SLOTS  (AGENT_SLOTS)
    ) u_agent (
        .clk             (clk),
        .rst_n           (rst_n),
        .agent_id        (agent_ids[ca]),
        .entry_limit     (ca_entry_limit[ca]),
        .slot_limit      (ca_slot_limit[ca]),
        .class_select    (ca_class_select[ca]),
        .stash_take_percent(ca_stash_take_percent[ca]),
        .stash_mode      (ca_stash_mode[ca]),
        .snoop_answer_delay(ca_snoop_answer_delay[ca]),
        .stash_answer_delay(ca_stash_answer_delay[ca]),
        .stash_txn_low   (ca_stash_txn_low[ca]),
        .stash_fault     (ca_stash_fault[ca]),
        .stash_fault_delay(ca_stash_fault_delay[ca]),
        .cmd_valid       (cmd_valid[ca]),
        .cmd_op          (cmd[ca].op),
        .cmd_addr        (cmd[ca].addr),
        .cmd_data        (cmd[ca].data),
        .cmd_tag         (cmd[ca].tag),
        .done_valid      (done_valid[ca]),
        .done_tag        (done_tag[ca]),
        .done_ok         (done_ok[ca]),
        .done_data       (done_data[ca]),
        .req_valid       (agent_req_valid[ca]),
        .req_flit        (agent_req_flit[ca]),
        .rsp_valid       (agent_rsp_valid[ca]),
        .rsp_flit        (agent_rsp_flit[ca]),
        .dat_valid       (agent_dat_valid[ca]),
        .dat_flit        (agent_dat_flit[ca]),
        .fwd_valid       (agent_fwd_valid[ca]),
        .fwd_flit        (agent_fwd_flit[ca]),
        .snp_in_valid    (to_agent_snp_valid[ca]),
        .snp_in_flit     (to_agent_snp_flit[ca]),
        .rsp_in_valid    (to_agent_rsp_valid[ca]),
        .rsp_in_flit     (to_agent_rsp_flit[ca]),
        .dat_in_valid    (to_agent_dat_valid[ca]),
        .dat_in_forwarded(to_agent_dat_forwarded[ca]),
        .dat_in_flit     (to_agent_dat_flit[ca]),
        .post_reset_valid(post_reset_valid[ca]),
        .post_reset_flit (post_reset_flit[ca]),
        .copy_valid      (copy_valid[ca]),
        .copy_line       (copy_line[ca]),
        .copy_state      (copy_state[ca]),
        .copy_stashed    (copy_stashed[ca]),
        .stash_busy      (ca_stash_busy[ca]),
        .stash_busy_line (ca_stash_busy_line[ca]),
        .stash_takes     (ca_stash_takes[ca]),
        .stash_declines  (ca_stash_declines[ca]),
        .stash_installs  (ca_stash_installs[ca]),
        .stash_cancels   (ca_stash_cancels[ca]),
        .slot_busy       (slot_busy[ca][AGENT_SLOTS-1:0]),
        .slot_sequence   (slot_sequence[ca][AGENT_SLOTS-1:0]),
        .error_count     (agent_errors[ca]),
        .load_count      (ca_loads[ca]),
        .store_count     (ca_stores[ca])
    );
    if (CHECKED_SLOTS > AGENT_SLOTS) begin : g_unused_slots
      assign slot_busy[ca][CHECKED_SLOTS-1:AGENT_SLOTS] = '0;
      assign slot_sequence[ca][CHECKED_SLOTS-1:AGENT_SLOTS] = '0;
    end
  end

  // I/O agents
  for (genvar io = 0; io < NUM_IO; io++) begin : g_io
    shn_io_agent #(
        .SLOTS(IO_SLOTS)
    ) u_agent (
        .clk             (clk),
        .rst_n           (rst_n),
        .agent_id        (agent_ids[NUM_CA+io]),
        .slot_limit      (io_slot_limit[io]),
        .cmd_valid       (cmd_valid[NUM_CA+io]),
        .cmd_op          (cmd[NUM_CA+io].op),
        .cmd_addr        (cmd[NUM_CA+io].addr),
        .cmd_data        (cmd[NUM_CA+io].data),
        .cmd_aux         (cmd[NUM_CA+io].aux),
        .cmd_param       (cmd[NUM_CA+io].param),
        .cmd_stash       (cmd[NUM_CA+io].stash),
        .cmd_tag         (cmd[NUM_CA+io].tag),
        .done_valid      (done_valid[NUM_CA+io]),
        .done_tag        (done_tag[NUM_CA+io]),
        .done_ok         (done_ok[NUM_CA+io]),
        .done_data       (done_data[NUM_CA+io]),
        .req_valid       (agent_req_valid[NUM_CA+io]),
        .req_flit        (agent_req_flit[NUM_CA+io]),
        .rsp_valid       (agent_rsp_valid[NUM_CA+io]),
        .rsp_flit        (agent_rsp_flit[NUM_CA+io]),
        .dat_valid       (agent_dat_valid[NUM_CA+io]),
        .dat_flit        (agent_dat_flit[NUM_CA+io]),
        .rsp_in_valid    (to_agent_rsp_valid[NUM_CA+io]),
        .rsp_in_flit     (to_agent_rsp_flit[NUM_CA+io]),
        .dat_in_valid    (to_agent_dat_valid[NUM_CA+io]),
        .dat_in_forwarded(to_agent_dat_forwarded[NUM_CA+io]),
        .dat_in_flit     (to_agent_dat_flit[NUM_CA+io]),
        .post_reset_valid(post_reset_valid[NUM_CA+io]),
        .post_reset_flit (post_reset_flit[NUM_CA+io]),
        .slot_busy       (slot_busy[NUM_CA+io][IO_SLOTS-1:0]),
        .slot_sequence   (slot_sequence[NUM_CA+io][IO_SLOTS-1:0]),
        .error_count     (agent_errors[NUM_CA+io])
    );
    assign agent_fwd_valid[NUM_CA+io] = 1'b0;
    assign agent_fwd_flit[NUM_CA+io]  = '0;
    if (CHECKED_SLOTS > IO_SLOTS) begin : g_unused_slots
      assign slot_busy[NUM_CA+io][CHECKED_SLOTS-1:IO_SLOTS] = '0;
      assign slot_sequence[NUM_CA+io][CHECKED_SLOTS-1:IO_SLOTS] = '0;
    end
  end

  // Memory
  shn_axi_mem #(
      .READ_LATENCY (120),
      .WRITE_LATENCY(20)
  ) u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .error_count(mem_errors)
  );

  // Registers
  shn_apb_master u_apb (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .error_count(apb_errors)
  );

  // Reference model and filter monitor
  shn_ref_model #(
      .POOL_VECTORS(FMP_VECTORS)
  ) u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_flit       (req_flit),
      .crd_valid      (crd_valid),
      .crd_agent      (crd_agent),
      .rsp_in_valid   (rsp_in_valid),
      .rsp_in_flit    (rsp_in_flit),
      .rsp_in_crd_rtn (rsp_in_crd_rtn),
      .dat_in_valid   (dat_in_valid),
      .dat_in_flit    (dat_in_flit),
      .dat_in_crd_rtn (dat_in_crd_rtn),
      .snp_valid      (snp_valid),
      .snp_flit       (snp_flit),
      .snp_crd_rtn    (snp_crd_rtn),
      .rsp_out_valid  (rsp_out_valid),
      .rsp_out_flit   (rsp_out_flit),
      .rsp_out_crd_rtn(rsp_out_crd_rtn),
      .dat_out_valid  (dat_out_valid),
      .dat_out_flit   (dat_out_flit),
      .dat_out_crd_rtn(dat_out_crd_rtn),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .axi_rid        (axi_rid),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .error_count    (ref_errors)
  );

  shn_filter_monitor #(
      .SWEEP_CYCLES(256)
  ) u_filter_monitor (
      .clk        (clk),
      .rst_n      (rst_n),
      .error_count(monitor_errors)
  );

  // Invariants
  shn_tb_checker #(
      .COPIES       (CA_COPIES),
      .SLOTS        (CHECKED_SLOTS),
      .LATENCY_LIMIT(2000),
      .EVICT_FIRST  (CA_CACHE_ENTRIES)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .copy_valid    (copy_valid),
      .copy_line     (copy_line),
      .copy_state    (copy_state),
      .slot_busy     (slot_busy),
      .slot_sequence (slot_sequence),
      .req_valid     (req_valid),
      .req_flit      (req_flit),
      .rsp_out_flit  (rsp_out_flit),
      .crd_valid     (crd_valid),
      .rsp_in_crd_rtn(rsp_in_crd_rtn),
      .dat_in_crd_rtn(dat_in_crd_rtn),
      .snp_valid     (snp_valid),
      .rsp_out_valid (rsp_out_valid),
      .dat_out_valid (dat_out_valid),
      .axi_arvalid   (axi_arvalid),
      .axi_awvalid   (axi_awvalid),
      .axi_wvalid    (axi_wvalid),
      .axi_rready    (axi_rready),
      .axi_bready    (axi_bready),
      .apb_pready    (apb_pready),
      .strict_reset  (strict_reset),
      .error_count   (checker_errors),
      .worst_latency (worst_latency)
  );

  // Feed commands, one per agent per cycle
  always @(posedge clk) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      cmd_valid[agent] <= 1'b0;
      if (requests.pending(agent)) begin
        cmd_valid[agent] <= 1'b1;
        cmd[agent] <= requests.next(agent);
      end
    end
  end

  // Collect results
  always @(posedge clk) begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) begin
      if (done_valid[agent])
        requests.finish(done_tag[agent], done_ok[agent], done_data[agent]);
    end
  end

  // Run one command on an agent and wait for its result
  task automatic agent_run(input int agent, input logic [3:0] op, input logic [PA_W-1:0] addr,
                           input logic [63:0] data, input logic [63:0] aux, input logic [7:0] param,
                           output logic ok, output logic [LINE_BITS-1:0] line_data);
    int unsigned tag;
    tag = requests.post(agent, op, addr, data, aux, param);
    while (!requests.done(tag)) @(posedge clk);
    requests.take(tag, ok, line_data);
  endtask

  // Agent operations used by the tests
  task automatic ca_read(input int agent, input logic [PA_W-1:0] addr,
                         output logic [LINE_BITS-1:0] data);
    logic ok;
    agent_run(agent, CMD_READ, addr, '0, '0, '0, ok, data);
    if (!ok && rst_n) test_error($sformatf("ca%0d read %h did not complete", agent, addr));
  endtask

  task automatic ca_write(input int agent, input logic [PA_W-1:0] addr, input logic [63:0] value);
    logic ok;
    logic [LINE_BITS-1:0] data;
    agent_run(agent, CMD_WRITE, addr, value, '0, '0, ok, data);
    if (!ok && rst_n) test_error($sformatf("ca%0d write %h did not complete", agent, addr));
  endtask

  task automatic ca_evict(input int agent, input logic [PA_W-1:0] addr);
    logic ok;
    logic [LINE_BITS-1:0] data;
    agent_run(agent, CMD_EVICT, addr, '0, '0, '0, ok, data);
    if (!ok && rst_n) test_error($sformatf("ca%0d evict %h did not complete", agent, addr));
  endtask

  task automatic io_read(input int agent, input logic [PA_W-1:0] addr,
                         output logic [LINE_BITS-1:0] data);
    logic ok;
    agent_run(agent, CMD_IO_READ, addr, '0, '0, '0, ok, data);
    if (!ok && rst_n) test_error($sformatf("agent %0d read once %h did not complete", agent, addr));
  endtask

  task automatic io_write(input int agent, input logic [PA_W-1:0] addr, input logic [63:0] value,
                          input logic [63:0] byte_mask, input int stream, input logic partial);
    logic ok;
    logic [LINE_BITS-1:0] data;
    agent_run(agent, partial ? CMD_IO_WRITE_PARTIAL : CMD_IO_WRITE_FULL, addr, value, byte_mask,
              8'(stream), ok, data);
    if (!ok && rst_n) test_error($sformatf("agent %0d write %h did not complete", agent, addr));
  endtask

  task automatic io_atomic(input int agent, input logic [PA_W-1:0] addr, input amo_op_e op,
                           input logic [63:0] operand, input logic [63:0] swap,
                           output logic [63:0] old_value);
    logic ok;
    logic [LINE_BITS-1:0] data;
    agent_run(agent, CMD_ATOMIC, addr, operand, swap, 8'(op), ok, data);
    old_value = data[addr[5:0]*8+:64];
    if (!ok && rst_n) test_error($sformatf("agent %0d atomic %h did not complete", agent, addr));
  endtask

  // Stashing writes
  localparam logic [APB_ADDR_W-1:0] REG_STASH_CTRL = 12'h0A0;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_TAKEN = 12'h0A4;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_DECLINED = 12'h0A8;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_DROPPED = 12'h0AC;
  localparam logic [APB_ADDR_W-1:0] REG_STASH_CANCELLED = 12'h0B0;
  localparam logic [2:0] CS_STASH = shn_ca_pkg::CS_STASH;
  localparam int STASH_BY_RATE = shn_ca_pkg::STASH_BY_RATE;
  localparam int STASH_FORCE_TAKE = shn_ca_pkg::STASH_FORCE_TAKE;
  localparam int STASH_FORCE_DECLINE = shn_ca_pkg::STASH_FORCE_DECLINE;

  // Send a stashing write and wait for its completion
  task automatic io_write_stash(input int agent, input logic [PA_W-1:0] addr, input logic [63:0] value,
                                input logic [63:0] byte_mask, input int stream, input logic partial,
                                input int target);
    logic ok;
    logic [LINE_BITS-1:0] data;
    requests_run_stash(agent, partial ? CMD_IO_WRITE_PARTIAL : CMD_IO_WRITE_FULL, addr, value, byte_mask,
                       8'(stream), target, ok, data);
    if (!ok && rst_n) test_error($sformatf("agent %0d stashing write %h did not complete", agent, addr));
  endtask

  // Run any I/O command with the stash field set, for a target of 0 to 31
  task automatic requests_run_stash(input int agent, input logic [3:0] op, input logic [PA_W-1:0] addr,
                                    input logic [63:0] data, input logic [63:0] aux, input logic [7:0] param,
                                    input int target, output logic ok, output logic [LINE_BITS-1:0] line_data);
    int unsigned tag;
    tag = requests.post(agent, op, addr, data, aux, param, {1'b1, 5'(target)});
    while (!requests.done(tag)) @(posedge clk);
    requests.take(tag, ok, line_data);
  endtask

  // State of a line in a CA model: CS_I, S, E, M, O (0 to 4), or CS_STASH between take and beats
  function automatic logic [2:0] ca_line_state(input int agent, input logic [LINE_W-1:0] line);
    for (int index = 0; index < shn_ca_pkg::STASH_SLOTS; index++) begin
      if (ca_stash_busy[agent][index] && ca_stash_busy_line[agent][index] == line) return CS_STASH;
    end
    for (int copy = 0; copy < CA_COPIES; copy++) begin
      if (copy_valid[agent][copy] && copy_line[agent][copy] == line) return copy_state[agent][copy];
    end
    return 3'd0;
  endfunction

  // Tell whether a CA waits for the beats of a stash it took
  function automatic logic ca_stash_pending(input int agent, input logic [LINE_W-1:0] line);
    return ca_line_state(agent, line) == CS_STASH;
  endfunction

  // Tell whether a CA holds a line that a stash installed and nothing has refilled since
  function automatic logic ca_holds_stashed(input int agent, input logic [LINE_W-1:0] line);
    for (int copy = 0; copy < CA_CACHE_ENTRIES; copy++) begin
      if (copy_valid[agent][copy] && copy_stashed[agent][copy] && copy_line[agent][copy] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Count the stashed lines a CA holds
  function automatic int unsigned ca_stashed_lines(input int agent);
    int unsigned count;
    count = 0;
    for (int copy = 0; copy < CA_CACHE_ENTRIES; copy++) begin
      if (copy_valid[agent][copy] && copy_stashed[agent][copy]) count++;
    end
    return count;
  endfunction

  // Set every CA's stash policy at once
  function automatic void ca_stash_policy_all(input int mode, input int unsigned take_percent);
    for (int agent = 0; agent < NUM_CA; agent++) begin
      ca_stash_mode[agent] = mode;
      ca_stash_take_percent[agent] = take_percent;
    end
  endfunction

  // Set each CA's take rate from +stash_take=P0,P1,... (percentages); a shorter list repeats over the CAs
  // Returns 0 without the plusarg, and -1 for a list that does not parse.
  function automatic int ca_stash_rates_from_plusarg();
    string list;
    int unsigned rates[$];
    int unsigned value;
    logic digits;
    if (!$value$plusargs("stash_take=%s", list)) return 0;
    value  = 0;
    digits = 1'b0;
    for (int index = 0; index <= list.len(); index++) begin
      byte character;
      character = index < list.len() ? list[index] : 8'h2c;
      if (character >= "0" && character <= "9") begin
        value  = value * 10 + int'(character - "0");
        digits = 1'b1;
      end else if (character == 8'h2c && digits && value <= 100) begin
        rates.push_back(value);
        value  = 0;
        digits = 1'b0;
      end else begin
        return -1;
      end
    end
    for (int agent = 0; agent < NUM_CA; agent++) begin
      ca_stash_mode[agent] = STASH_BY_RATE;
      ca_stash_take_percent[agent] = rates[agent % rates.size()];
    end
    return rates.size();
  endfunction

  // Stash events at the home's ports, one record per stashing write
  typedef enum int {
    STASH_OPEN,
    STASH_SEEN_TAKEN,
    STASH_SEEN_DECLINED,
    STASH_SEEN_DROPPED,
    STASH_SEEN_CANCELLED
  } stash_outcome_e;

  typedef struct {
    int                io_agent;
    int                io_txn;
    int                target;
    logic [LINE_W-1:0] line;
    logic              partial;
    int                htid;
    int                stash_txn;
    longint unsigned   request_cycle;
    longint unsigned   grant_cycle;
    longint unsigned   order_ack_cycle;
    longint unsigned   offer_cycle;
    longint unsigned   answer_cycle;
    longint unsigned   beat_cycle[2];
    longint unsigned   comp_ack_cycle;
    longint unsigned   write_comp_cycle;
    stash_outcome_e    outcome;
  } stash_record_t;

  stash_record_t stash_records[$];
  int stash_open_by_request[int unsigned];
  int stash_open_by_htid[int];

  always @(posedge clk) begin
    int unsigned key;
    int index;
    if (!rst_n) begin
      stash_open_by_request.delete();
      stash_open_by_htid.delete();
    end else begin
      // A fresh stashing write opens a record, a resend moves its request cycle
      if (req_valid && req_flit.stash && req_flit.opcode inside {REQ_WR_FULL, REQ_WR_PARTIAL} &&
          req_flit.stash_target < NUM_CA) begin
        key = {req_flit.src, req_flit.txn};
        if (req_flit.allow_retry || !stash_open_by_request.exists(key)) begin
          stash_record_t record;
          record = '{io_agent: int'(req_flit.src), io_txn: int'(req_flit.txn), target: int'(req_flit.stash_target),
                     line: req_flit.addr[PA_W-1:LINE_OFFSET_W], partial: req_flit.opcode == REQ_WR_PARTIAL,
                     htid: -1, stash_txn: -1, request_cycle: cycle, grant_cycle: 0, order_ack_cycle: 0,
                     offer_cycle: 0, answer_cycle: 0, beat_cycle: '{0, 0}, comp_ack_cycle: 0,
                     write_comp_cycle: 0, outcome: STASH_OPEN};
          stash_records.push_back(record);
          stash_open_by_request[key] = stash_records.size() - 1;
        end else begin
          stash_records[stash_open_by_request[key]].request_cycle = cycle;
        end
      end

      // Home answers to the IO agent
      if (rsp_out_valid && rsp_out_flit.opcode inside {RSPO_DBUF_GRANT, RSPO_ORDER_ACK, RSPO_WRITE_COMP}) begin
        key = {rsp_out_flit.dst, rsp_out_flit.txn};
        if (stash_open_by_request.exists(key)) begin
          index = stash_open_by_request[key];
          case (rsp_out_flit.opcode)
            RSPO_DBUF_GRANT: begin
              stash_records[index].grant_cycle = cycle;
              stash_records[index].htid = int'(rsp_out_flit.htid);
              stash_open_by_htid[int'(rsp_out_flit.htid)] = index;
            end
            RSPO_ORDER_ACK: stash_records[index].order_ack_cycle = cycle;
            default: begin
              stash_records[index].write_comp_cycle = cycle;
              if (stash_records[index].outcome == STASH_OPEN) stash_records[index].outcome = STASH_SEEN_DROPPED;
              stash_open_by_request.delete(key);
              if (stash_open_by_htid.exists(stash_records[index].htid) &&
                  stash_open_by_htid[stash_records[index].htid] == index) begin
                stash_open_by_htid.delete(stash_records[index].htid);
              end
            end
          endcase
        end
      end

      // Offer, answer, beats and acknowledgment of the target
      if (snp_valid && snp_flit.opcode == SNP_STASH && stash_open_by_htid.exists(int'(snp_flit.htid))) begin
        stash_records[stash_open_by_htid[int'(snp_flit.htid)]].offer_cycle = cycle;
      end
      // Only the first answer of the target counts, and any other response in its place is a decline
      if (rsp_in_valid && stash_open_by_htid.exists(int'(rsp_in_flit.htid))) begin
        index = stash_open_by_htid[int'(rsp_in_flit.htid)];
        if (int'(rsp_in_flit.src) == stash_records[index].target && stash_records[index].offer_cycle != 0) begin
          if (stash_records[index].answer_cycle == 0) begin
            stash_records[index].answer_cycle = cycle;
            if (rsp_in_flit.opcode == RSPI_STASH_TAKE) stash_records[index].stash_txn = int'(rsp_in_flit.txn);
            else stash_records[index].outcome = STASH_SEEN_DECLINED;
          end else if (rsp_in_flit.opcode == RSPI_COMP_ACK) begin
            stash_records[index].comp_ack_cycle = cycle;
          end
        end
      end
      if (dat_out_valid && stash_open_by_htid.exists(int'(dat_out_flit.htid))) begin
        index = stash_open_by_htid[int'(dat_out_flit.htid)];
        if (int'(dat_out_flit.dst) == stash_records[index].target) begin
          stash_records[index].beat_cycle[dat_out_flit.beat] = cycle;
          stash_records[index].outcome = dat_out_flit.state == ST_M ? STASH_SEEN_TAKEN : STASH_SEEN_CANCELLED;
        end
      end
    end
  end

  // Count the records of one outcome
  function automatic int unsigned stash_seen(input stash_outcome_e outcome);
    int unsigned count;
    count = 0;
    foreach (stash_records[index]) if (stash_records[index].outcome == outcome) count++;
    return count;
  endfunction

  // Read the four stash counts
  task automatic stash_read_counts(output int unsigned taken, output int unsigned declined,
                                   output int unsigned dropped, output int unsigned cancelled);
    logic [APB_DATA_W-1:0] value;
    logic slverr;
    u_apb.apb_read(REG_STASH_TAKEN, value, slverr);
    taken = value;
    u_apb.apb_read(REG_STASH_DECLINED, value, slverr);
    declined = value;
    u_apb.apb_read(REG_STASH_DROPPED, value, slverr);
    dropped = value;
    u_apb.apb_read(REG_STASH_CANCELLED, value, slverr);
    cancelled = value;
  endtask

  // Check the stash counts against the reference model once traffic has drained
  task automatic stash_check_counts();
    int unsigned seen[4];
    stash_read_counts(seen[0], seen[1], seen[2], seen[3]);
    u_ref.ref_check_stash_counts(seen[0], seen[1], seen[2], seen[3]);
  endtask

  // Print the share of each outcome of the stashing writes seen so far
  function automatic void stash_report(input string name);
    int unsigned total;
    int unsigned counts[5];
    foreach (counts[index]) counts[index] = stash_seen(stash_outcome_e'(index));
    total = stash_records.size();
    $display("INFO %s: %0d stashing writes, taken %0d, declined %0d, dropped %0d, cancelled %0d, open %0d", name, total,
             counts[STASH_SEEN_TAKEN], counts[STASH_SEEN_DECLINED], counts[STASH_SEEN_DROPPED],
             counts[STASH_SEEN_CANCELLED], counts[STASH_OPEN]);
    if (total != 0) begin
      $display("FIGURE stash_taken_share %0.3f", real'(counts[STASH_SEEN_TAKEN]) / real'(total));
      $display("FIGURE stash_declined_share %0.3f", real'(counts[STASH_SEEN_DECLINED]) / real'(total));
      $display("FIGURE stash_dropped_share %0.3f", real'(counts[STASH_SEEN_DROPPED]) / real'(total));
      $display("FIGURE stash_cancelled_share %0.3f", real'(counts[STASH_SEEN_CANCELLED]) / real'(total));
    end
  endfunction

  // Test bookkeeping
  string test_name;
  int unsigned seed;
  longint unsigned watchdog_cycles;
  int unsigned test_errors;
  string first_test_error;

  function automatic void test_error(input string message);
    test_errors++;
    if (test_errors == 1) first_test_error = message;
    if (test_errors <= 20) $display("ERROR %0t test: %s", $time, message);
  endfunction

  // Total of every error source
  function automatic int unsigned total_errors();
    int unsigned total;
    total = test_errors + fabric_errors + checker_errors + mem_errors + apb_errors + ref_errors +
        monitor_errors + shn_sb_pkg::sb_errors();
    for (int agent = 0; agent < NUM_AGENTS; agent++) total += agent_errors[agent];
    return total;
  endfunction

  function automatic string error_summary();
    int unsigned agents;
    agents = 0;
    for (int agent = 0; agent < NUM_AGENTS; agent++) agents += agent_errors[agent];
    return $sformatf(
        {
          "test %0d, agents %0d, fabric %0d, checker %0d, scoreboard %0d, ",
          "memory %0d, apb %0d, reference %0d, filter monitor %0d"
        },
        test_errors,
        agents,
        fabric_errors,
        checker_errors,
        shn_sb_pkg::sb_errors(),
        mem_errors,
        apb_errors,
        ref_errors,
        monitor_errors
    );
  endfunction

  // Reset the home; the last reset edge lets the fabric send an armed request
  task automatic reset_home(input int unsigned cycles);
    if (u_fabric.same_cycle) test_error("a home reset with +fab_same_cycle, whose fabric steps on the falling edge");
    rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    reset_ending = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    #1 reset_ending = 1'b0;
  endtask

  // Wait until no agent has a request outstanding
  task automatic wait_idle(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (slot_busy != '0 || command_queue_busy()) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        test_error($sformatf("agents not idle after %0d cycles", limit));
        return;
      end
    end
    // Let the home finish its memory writes, which the agents no longer wait for
    repeat (600) @(posedge clk);
    u_ref.ref_check_idle();
  endtask

  function automatic logic command_queue_busy();
    return requests.any_pending();
  endfunction

  // Test sequences
  `include "shn_tests.svh"
  `include "shn_review_tests.svh"
  `include "shn_fair_tests.svh"
  `include "shn_err_tests.svh"
  `include "shn_maint_tests.svh"
  `include "shn_sweep_tests.svh"
  `include "shn_limit_tests.svh"
  `include "shn_order_tests.svh"
  `include "shn_owner_ack_tests.svh"
  `include "shn_pressure_tests.svh"
  `include "shn_admit_tests.svh"
  `include "shn_stash_tests.svh"
  `include "shn_answer_tests.svh"
  `include "shn_stash_more_tests.svh"
  `include "shn_stash_race_tests.svh"
  `include "shn_port_fault_tests.svh"
  `include "shn_rate_tests.svh"
  `include "shn_stash_close_tests.svh"
  `include "shn_reorder_tests.svh"

  // Finish with a verdict
  task automatic finish_test(input string reason);
    shn_sb_pkg::sb_report();
    u_ref.ref_report();
    u_mem.axi_report();
    u_filter_monitor.filter_report();
    $display("INFO worst request latency %0d cycles, %0d cycles run", worst_latency, cycle);
    if (reason != "") begin
      $display("FAIL %s: %s", test_name, reason);
    end else if (total_errors() != 0) begin
      $display("FAIL %s: errors (%s)%s", test_name, error_summary(),
               first_test_error != "" ? {", first: ", first_test_error} : "");
    end else begin
      $display("PASS %s", test_name);
    end
    $finish;
  endtask

  // End at the first error when asked (+stop_on_error), so that a hung design fails at the
  // 2,000-cycle completion check instead of running on to the watchdog
  // Start counting at the first clock edge, because other processes set the error counts at time 0
  initial begin
    if ($test$plusargs("stop_on_error")) begin
      @(posedge clk);
      while (total_errors() == 0) @(posedge clk);
      finish_test("");
    end
  end

  // Cycle watchdog: a time-out is a failure
  initial begin
    while (watchdog_cycles == 0) @(posedge clk);
    while (cycle < watchdog_cycles) @(posedge clk);
    test_error($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
    finish_test($sformatf("watchdog expired after %0d cycles", watchdog_cycles));
  end

  initial begin
    cycle = 0;
    test_errors = 0;
    first_test_error = "";
    watchdog_cycles = 0;
    poke_in_reset = 1'b0;
    reset_ending = 1'b0;
    strict_reset = 1'b0;
    rst_n = 1'b0;
    cmd_valid = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "dir_read";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("INFO test %s seed %0d", test_name, seed);
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    run_test(test_name);
    finish_test("");
  end

endmodule
