// Salween-HN top-level testbench

module shn_tb
  import shn_pkg::*;
;

  localparam int unsigned CA_ENTRIES = 16;
  // Cache capacity of a CA model; tests set the depth they use
  localparam int unsigned CA_CACHE_ENTRIES = 512;
  localparam int unsigned AGENT_SLOTS = 24;
  localparam int unsigned IO_SLOTS = 12;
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
  logic [NUM_AGENTS-1:0][AGENT_SLOTS-1:0] slot_busy;
  logic [NUM_AGENTS-1:0][AGENT_SLOTS-1:0][31:0] slot_sequence;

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

  initial begin
    for (int agent = 0; agent < NUM_AGENTS; agent++) agent_ids[agent] = AGENT_W'(agent);
    for (int agent = 0; agent < NUM_CA; agent++) begin
      ca_entry_limit[agent]  = 8;
      ca_slot_limit[agent]   = 12;
      ca_class_select[agent] = 2'b00;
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
        .slot_busy       (slot_busy[ca]),
        .slot_sequence   (slot_sequence[ca]),
        .error_count     (agent_errors[ca]),
        .load_count      (ca_loads[ca]),
        .store_count     (ca_stores[ca])
    );
  end

  // I/O agents
  for (genvar io = 0; io < NUM_IO; io++) begin : g_io
    shn_io_agent #(
        .SLOTS(IO_SLOTS)
    ) u_agent (
        .clk             (clk),
        .rst_n           (rst_n),
        .agent_id        (agent_ids[NUM_CA+io]),
        .cmd_valid       (cmd_valid[NUM_CA+io]),
        .cmd_op          (cmd[NUM_CA+io].op),
        .cmd_addr        (cmd[NUM_CA+io].addr),
        .cmd_data        (cmd[NUM_CA+io].data),
        .cmd_aux         (cmd[NUM_CA+io].aux),
        .cmd_param       (cmd[NUM_CA+io].param),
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
    assign slot_busy[NUM_CA+io][AGENT_SLOTS-1:IO_SLOTS] = '0;
    assign slot_sequence[NUM_CA+io][AGENT_SLOTS-1:IO_SLOTS] = '0;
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
      .SLOTS        (AGENT_SLOTS),
      .LATENCY_LIMIT(2000)
  ) u_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .copy_valid    (copy_valid),
      .copy_line     (copy_line),
      .copy_state    (copy_state),
      .slot_busy     (slot_busy),
      .slot_sequence (slot_sequence),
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
