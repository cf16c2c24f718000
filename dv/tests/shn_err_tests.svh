// Error, register and maintenance tests

// Registers the other test files do not name
localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h008;
localparam logic [APB_ADDR_W-1:0] REG_ERR_CTRL = 12'h00C;
localparam logic [APB_ADDR_W-1:0] REG_POISON_COUNT = 12'h03C;
localparam logic [APB_ADDR_W-1:0] REG_PART_MAP1 = 12'h044;
localparam logic [APB_ADDR_W-1:0] REG_QOS_CTRL = 12'h048;
localparam logic [APB_ADDR_W-1:0] REG_SCRUB_CTRL = 12'h094;
localparam logic [APB_ADDR_W-1:0] REG_POISON_CLEAR = 12'h098;

// Register fields
localparam logic [APB_DATA_W-1:0] STATUS_RESET_VALUE = 32'h0010_8000;
localparam logic [APB_DATA_W-1:0] STATUS_IDLE_VALUE = 32'h0010_8001;
localparam logic [APB_DATA_W-1:0] IRQ_ENABLE_RESET_VALUE = 32'h0000_003A;
localparam int unsigned STATUS_INIT_DONE_BIT = 0;
localparam int unsigned STATUS_SCRUB_BUSY_BIT = 2;
localparam int unsigned STATUS_POISON_CLEAR_BUSY_BIT = 3;
localparam int unsigned IRQ_SF_SBE_BIT = 0;
localparam int unsigned IRQ_FMP_DBE_BIT = 2;
localparam int unsigned IRQ_DBUF_DBE_BIT = 3;
localparam int unsigned IRQ_AXI_ERR_BIT = 4;
localparam int unsigned IRQ_PROTOCOL_BIT = 5;
localparam int unsigned IRQ_POISON_CLEAR_DONE_BIT = 7;
localparam int unsigned ERR_LOG_VALID_BIT = 31;
localparam logic [APB_DATA_W-1:0] ERR_CTRL_CLEAR_LOG = 32'h1;
localparam logic [APB_DATA_W-1:0] ERR_CTRL_CLEAR_COUNTS = 32'h2;
localparam int unsigned ERR_CLASSES = 7;
localparam int unsigned APB_WAIT_STATES = 1;

// Error codes and count classes
localparam int unsigned ERR_CODE_SF_SBE = 1;
localparam int unsigned ERR_CODE_SF_STATE = 2;
localparam int unsigned ERR_CODE_SF_POISON = 4;
localparam int unsigned ERR_CODE_FMP_DBE = 5;
localparam int unsigned ERR_CODE_DBUF_DBE = 6;
localparam int unsigned ERR_CODE_AXI_READ = 7;
localparam int unsigned ERR_CODE_AXI_WRITE = 8;
localparam int unsigned ERR_CODE_AXI_STRAY = 9;
localparam int unsigned ERR_CODE_CREDIT = 10;
localparam int unsigned ERR_CODE_BAD_REQUEST = 11;
localparam int unsigned ERR_CODE_NO_GRANT = 12;
localparam int unsigned ERR_CODE_BAD_RESPONSE = 13;
localparam int unsigned ERR_CODE_BAD_DATA = 14;
localparam int unsigned ERR_CLASS_SF_SINGLE = 0;
localparam int unsigned ERR_CLASS_FMP_DOUBLE = 2;
localparam int unsigned ERR_CLASS_DBUF_DOUBLE = 4;
localparam int unsigned ERR_CLASS_PROTOCOL = 6;

// Filter row layout from the Testbench access section
localparam int unsigned SF_ROWS_PER_BANK = SF_SETS / SF_BANKS;
localparam int unsigned SF_PLRU_LSB = SF_WAYS * SF_WAY_CODE_W;
localparam int unsigned SF_XOR_LSB = SF_PLRU_LSB + PLRU_W;
localparam int unsigned CODE_MAX_W = 64;

// Admission bound used by dir_admit_first_tracker
localparam int unsigned ADMIT_OTHER_MIN = 25;

typedef logic [SF_ROW_W-1:0] sf_row_t;

// ---------------------------------------------------------------------------
// Filter RAM access

// Read one filter row
function automatic sf_row_t sf_row_read(input int unsigned set);
  int unsigned row;
  row = set / SF_BANKS;
  case (set % SF_BANKS)
    0: return u_dut.u_sf.g_bank[0].u_bank.u_ram.g_flops.memory[row];
    1: return u_dut.u_sf.g_bank[1].u_bank.u_ram.g_flops.memory[row];
    2: return u_dut.u_sf.g_bank[2].u_bank.u_ram.g_flops.memory[row];
    default: return u_dut.u_sf.g_bank[3].u_bank.u_ram.g_flops.memory[row];
  endcase
endfunction

// Overwrite one filter row
function automatic void sf_row_write(input int unsigned set, input sf_row_t value);
  int unsigned row;
  row = set / SF_BANKS;
  case (set % SF_BANKS)
    0: u_dut.u_sf.g_bank[0].u_bank.u_ram.g_flops.memory[row] = value;
    1: u_dut.u_sf.g_bank[1].u_bank.u_ram.g_flops.memory[row] = value;
    2: u_dut.u_sf.g_bank[2].u_bank.u_ram.g_flops.memory[row] = value;
    default: u_dut.u_sf.g_bank[3].u_bank.u_ram.g_flops.memory[row] = value;
  endcase
endfunction

// Codeword positions of each field
function automatic int unsigned state_lsb(input int unsigned way);
  return way * SF_WAY_CODE_W;
endfunction

function automatic int unsigned tag_lsb(input int unsigned way);
  return way * SF_WAY_CODE_W + SF_STATE_CODE_W;
endfunction

// Take a codeword out of a row
function automatic logic [CODE_MAX_W-1:0] row_code(input sf_row_t row, input int unsigned lsb,
                                                   input int unsigned width);
  logic [CODE_MAX_W-1:0] code;
  code = '0;
  for (int unsigned index = 0; index < width; index++) code[index] = row[lsb+index];
  return code;
endfunction

// Codeword position of a data bit: positions that are not powers of two, lowest data bit first
function automatic int unsigned data_position(input int unsigned data_bit);
  int unsigned count;
  count = 0;
  for (int unsigned position = 3; position < CODE_MAX_W; position++) begin
    if ((position & (position - 1)) != 0) begin
      if (count == data_bit) return position;
      count++;
    end
  end
  return 0;
endfunction

// Data bits of a codeword
function automatic logic [CODE_MAX_W-1:0] code_data(input logic [CODE_MAX_W-1:0] code,
                                                    input int unsigned width);
  logic [CODE_MAX_W-1:0] data;
  int unsigned count;
  data  = '0;
  count = 0;
  for (int unsigned position = 1; position < width; position++) begin
    if ((position & (position - 1)) != 0) begin
      data[count] = code[position];
      count++;
    end
  end
  return data;
endfunction

// A codeword is clean when its Hamming syndrome is zero and its overall parity even
function automatic logic code_clean(input logic [CODE_MAX_W-1:0] code, input int unsigned width);
  int unsigned syndrome;
  logic parity;
  syndrome = 0;
  parity = code[0];
  for (int unsigned position = 1; position < width; position++) begin
    if (code[position]) syndrome ^= position;
    parity ^= code[position];
  end
  return syndrome == 0 && parity == 1'b0;
endfunction

// Tag and state of one way, read without correction
function automatic sf_tag_t way_tag(input sf_row_t row, input int unsigned way);
  return sf_tag_t'(code_data(row_code(row, tag_lsb(way), SF_TAG_CODE_W), SF_TAG_CODE_W));
endfunction

function automatic sf_state_t way_state(input sf_row_t row, input int unsigned way);
  return sf_state_t'(code_data(row_code(row, state_lsb(way), SF_STATE_CODE_W), SF_STATE_CODE_W));
endfunction

// Way that holds a line in the design's filter, or -1
function automatic int sf_way_of(input logic [LINE_W-1:0] line);
  sf_row_t row;
  sf_tag_t tag;
  row = sf_row_read(set_of(line));
  for (int way = 0; way < SF_WAYS; way++) begin
    tag = way_tag(row, way);
    if (tag.valid && tag.tag == tag_of(line) && way_state(row, way).mode != MODE_POISON) return way;
  end
  return -1;
endfunction

// Flip bits of a filter row between clock edges, so no design write of the same edge races it
task automatic sf_flip(input int unsigned set, input int unsigned positions[$]);
  sf_row_t row;
  @(negedge clk);
  row = sf_row_read(set);
  foreach (positions[index]) row[positions[index]] = ~row[positions[index]];
  sf_row_write(set, row);
  $display("INFO flipped %0d bit(s) of filter set %0d at cycle %0d", positions.size(), set, cycle);
endtask

// Flip data bits of one way's tag or state codeword
task automatic sf_flip_word(input int unsigned set, input int unsigned way, input logic tag_word,
                            input int unsigned data_bits[$]);
  int unsigned positions[$];
  foreach (data_bits[index]) begin
    positions.push_back((tag_word ? tag_lsb(way) : state_lsb(way)) + data_position(data_bits[index]));
  end
  sf_flip(set, positions);
endtask

// Check that every codeword of a row is clean, so the row was written since its error
function automatic void expect_row_clean(input int unsigned set, input string what);
  sf_row_t row;
  row = sf_row_read(set);
  for (int way = 0; way < SF_WAYS; way++) begin
    if (!code_clean(row_code(row, tag_lsb(way), SF_TAG_CODE_W), SF_TAG_CODE_W) ||
        !code_clean(row_code(row, state_lsb(way), SF_STATE_CODE_W), SF_STATE_CODE_W)) begin
      test_error($sformatf("%s: set %0d way %0d still holds a bad codeword", what, set, way));
    end
  end
  if (!code_clean(row_code(row, SF_XOR_LSB, SF_TAG_CODE_W), SF_TAG_CODE_W)) begin
    test_error($sformatf("%s: set %0d tag XOR word is not a clean codeword", what, set));
  end
endfunction

// ---------------------------------------------------------------------------
// Pool and data-buffer RAM access

localparam int unsigned DBUF_WORDS = BEAT_W / DBUF_WORD_W;

typedef logic [FMP_CODE_W-1:0] fmp_code_t;
typedef logic [DBUF_CODE_W-1:0] dbuf_code_t;

// Read and write one pool vector codeword
function automatic fmp_code_t fmp_code_read(input int unsigned index);
  return u_dut.u_fmp.u_vectors.g_flops.memory[index];
endfunction

function automatic void fmp_code_write(input int unsigned index, input fmp_code_t code);
  u_dut.u_fmp.u_vectors.g_flops.memory[index] = code;
endfunction

// Pool index of a line's full-map entry, or -1
function automatic int fmp_index_of(input logic [LINE_W-1:0] line);
  sf_state_t state;
  int way;
  way = sf_way_of(line);
  if (way < 0) return -1;
  state = way_state(sf_row_read(set_of(line)), way);
  if (state.mode != MODE_MAP) return -1;
  return int'(state.payload[FMP_INDEX_W-1:0]);
endfunction

// Flip data bits of a line's pool vector, one bit per named CA
// The stored vector must first decode to the expected sharers, which checks the layout of the
// Testbench access section before anything is flipped.
task automatic fmp_flip_vector(input logic [LINE_W-1:0] line, input logic [NUM_CA-1:0] sharers,
                               input int unsigned cas[$]);
  fmp_code_t code;
  int index;
  index = fmp_index_of(line);
  if (index < 0) begin
    test_error($sformatf("line %h has no full-map entry in the filter RAM", line));
    return;
  end
  @(negedge clk);
  code = fmp_code_read(index);
  if (!code_clean(CODE_MAX_W'(code), FMP_CODE_W)) begin
    test_error($sformatf("pool vector %0d codeword %h is not clean under the Testbench access layout", index, code));
  end
  if (NUM_CA'(code_data(CODE_MAX_W'(code), FMP_CODE_W)) != sharers) begin
    test_error($sformatf("pool vector %0d of line %h holds %h, expected sharers %h", index, line,
                         NUM_CA'(code_data(CODE_MAX_W'(code), FMP_CODE_W)), sharers));
  end
  foreach (cas[position]) code[data_position(cas[position])] = ~code[data_position(cas[position])];
  fmp_code_write(index, code);
  if (code_clean(CODE_MAX_W'(code), FMP_CODE_W)) test_error($sformatf("pool vector %0d is still clean after the flip", index));
  $display("INFO flipped %0d bit(s) of pool vector %0d (line %h) at cycle %0d", cas.size(), index, line, cycle);
endtask

// Read and write one data-buffer codeword: beat of the line numbered by htid, word within the beat
function automatic dbuf_code_t dbuf_code_read(input int unsigned htid, input int unsigned beat, input int unsigned word);
  if (beat == 0) return u_dut.u_dbuf.g_bank[0].u_ram.g_flops.memory[htid][word*DBUF_CODE_W+:DBUF_CODE_W];
  return u_dut.u_dbuf.g_bank[1].u_ram.g_flops.memory[htid][word*DBUF_CODE_W+:DBUF_CODE_W];
endfunction

function automatic void dbuf_code_write(input int unsigned htid, input int unsigned beat, input int unsigned word,
                                        input dbuf_code_t code);
  if (beat == 0) u_dut.u_dbuf.g_bank[0].u_ram.g_flops.memory[htid][word*DBUF_CODE_W+:DBUF_CODE_W] = code;
  else u_dut.u_dbuf.g_bank[1].u_ram.g_flops.memory[htid][word*DBUF_CODE_W+:DBUF_CODE_W] = code;
endfunction

// Data bits of a data-buffer codeword
function automatic logic [DBUF_WORD_W-1:0] dbuf_code_data(input dbuf_code_t code);
  logic [DBUF_WORD_W-1:0] data;
  int unsigned count;
  data  = '0;
  count = 0;
  for (int unsigned position = 1; position < DBUF_CODE_W; position++) begin
    if ((position & (position - 1)) != 0) begin
      data[count] = code[position];
      count++;
    end
  end
  return data;
endfunction

// Flip data bits of one data-buffer word that must hold the given data
task automatic dbuf_flip_word(input int unsigned htid, input int unsigned beat, input int unsigned word,
                              input logic [DBUF_WORD_W-1:0] expected, input int unsigned data_bits[$]);
  dbuf_code_t code;
  @(negedge clk);
  code = dbuf_code_read(htid, beat, word);
  if (dbuf_code_data(code) != expected) begin
    test_error($sformatf("data buffer line %0d beat %0d word %0d holds %h, expected %h under the Testbench access layout",
                         htid, beat, word, dbuf_code_data(code), expected));
  end
  foreach (data_bits[index]) code[data_position(data_bits[index])] = ~code[data_position(data_bits[index])];
  dbuf_code_write(htid, beat, word, code);
  $display("INFO flipped %0d bit(s) of data buffer line %0d beat %0d word %0d at cycle %0d", data_bits.size(), htid,
           beat, word, cycle);
endtask

// ---------------------------------------------------------------------------
// Port records

typedef struct packed {
  longint unsigned cycle;
  dat_out_flit_t   flit;
} err_data_t;

typedef struct packed {
  longint unsigned cycle;
  rsp_out_flit_t   flit;
} err_response_t;

err_data_t err_data[$];
err_response_t err_responses[$];
longint unsigned stray_read_done;
longint unsigned stray_write_done;
logic [AXI_ID_W-1:0] stray_read_id;
logic [AXI_ID_W-1:0] stray_write_id;

initial begin
  stray_read_done = 0;
  stray_write_done = 0;
  stray_read_id = '0;
  stray_write_id = '0;
end

always @(posedge clk) begin
  if (rst_n) begin
    if (dat_out_valid) err_data.push_back('{cycle: cycle, flit: dat_out_flit});
    if (rsp_out_valid) err_responses.push_back('{cycle: cycle, flit: rsp_out_flit});
    if (axi_rvalid && axi_rready && axi_rid == stray_read_id && stray_read_done == 0) stray_read_done = cycle;
    if (axi_bvalid && axi_bready && axi_bid == stray_write_id && stray_write_done == 0) stray_write_done = cycle;
  end
end

function automatic void clear_err_logs();
  clear_review_logs();
  err_data.delete();
  err_responses.delete();
endfunction

// First DAT_OUT beat to an agent, or -1
function automatic longint first_data_cycle(input int agent);
  foreach (err_data[index]) begin
    if (err_data[index].flit.dst == AGENT_W'(agent)) return longint'(err_data[index].cycle);
  end
  return -1;
endfunction

// Answers of any kind to one request
function automatic int answers_to(input int agent, input logic [TXN_W-1:0] txn);
  int count;
  count = 0;
  foreach (err_data[index]) begin
    if (err_data[index].flit.dst == AGENT_W'(agent) && err_data[index].flit.txn == txn) count++;
  end
  foreach (err_responses[index]) begin
    if (err_responses[index].flit.dst == AGENT_W'(agent) && err_responses[index].flit.txn == txn &&
        err_responses[index].flit.opcode != RSPO_CREDIT_GRANT) begin
      count++;
    end
  end
  return count;
endfunction

// Victim snoops of a given opcode for a line, to one CA
function automatic int victim_snoops_of(input snp_op_e op, input logic [LINE_W-1:0] line, input int dst);
  int count;
  count = 0;
  foreach (review_snoops[index]) begin
    if (review_snoops[index].flit.htid >= HTID_W'(NUM_TRK) && review_snoops[index].flit.opcode == op &&
        review_snoops[index].flit.line == line && review_snoops[index].flit.dst == AGENT_W'(dst)) begin
      count++;
    end
  end
  return count;
endfunction

// Cycle of a CA's first forwarding-snoop answer, or -1
function automatic longint owner_answer_cycle(input int agent);
  foreach (review_answers[index]) begin
    if (review_answers[index].flit.opcode == RSPI_SNP_FWD && review_answers[index].flit.src == AGENT_W'(agent)) begin
      return longint'(review_answers[index].cycle);
    end
  end
  return -1;
endfunction

// A broadcast victim sends SNP_INV_HOME to all 16 CAs and nothing else
task automatic expect_broadcast_victim(input logic [LINE_W-1:0] line, input string what);
  int missing;
  missing = 0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    if (victim_snoops_of(SNP_INV_HOME, line, agent) == 0) missing++;
    if (victim_snoops_of(SNP_INV, line, agent) != 0) begin
      test_error($sformatf("%s: the victim of line %h sent SNP_INV to ca%0d", what, line, agent));
    end
  end
  if (missing != 0) begin
    test_error($sformatf("%s: %0d of 16 CAs got no victim SNP_INV_HOME for line %h", what, missing, line));
  end
endtask

// Every CA but the named one holds a line in I
task automatic expect_only_holder(input logic [LINE_W-1:0] line, input int holder, input logic [2:0] state);
  for (int agent = 0; agent < NUM_CA; agent++) expect_state(agent, line, agent == holder ? state : 3'd0);
endtask

// ---------------------------------------------------------------------------
// Register helpers

logic [APB_DATA_W-1:0] err_counts_before[ERR_CLASSES];

// Remember every error count
task automatic snapshot_err_counts();
  for (int index = 0; index < ERR_CLASSES; index++) reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * index), err_counts_before[index]);
endtask

// Check how much one error count grew
task automatic expect_count_growth(input int unsigned class_index, input int unsigned least, input int unsigned most,
                                   input string what);
  logic [APB_DATA_W-1:0] value;
  reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * class_index), value);
  if (value - err_counts_before[class_index] < least || value - err_counts_before[class_index] > most) begin
    test_error($sformatf("%s: ERR_COUNT%0d grew by %0d, expected %0d to %0d", what, class_index,
                         value - err_counts_before[class_index], least, most));
  end
endtask

// Clear the first-error log and the interrupt events
task automatic clear_error_state();
  reg_write(REG_ERR_CTRL, ERR_CTRL_CLEAR_LOG);
  reg_write(REG_IRQ_STATUS, 32'hFFFF_FFFF);
endtask

// Check the first-error log; -1 skips a field the specification does not fill for this event
task automatic expect_error_log(input string what, input int unsigned code, input int agent, input int set,
                                input int way, input logic line_known, input logic [LINE_W-1:0] line);
  logic [APB_DATA_W-1:0] info;
  logic [APB_DATA_W-1:0] low;
  logic [APB_DATA_W-1:0] high;
  logic [LINE_W-1:0] expected_line;
  reg_read(REG_ERR_LOG_INFO, info);
  reg_read(REG_ERR_LOG_LINE_LO, low);
  reg_read(REG_ERR_LOG_LINE_HI, high);
  expected_line = line_known ? line : '0;
  $display("INFO %s: ERR_LOG_INFO %h LINE_HI %h LINE_LO %h", what, info, high, low);
  if (!info[ERR_LOG_VALID_BIT]) begin
    test_error($sformatf("%s: error log not valid (%h)", what, info));
    return;
  end
  if (info[3:0] != 4'(code)) test_error($sformatf("%s: error log code %0d, expected %0d", what, info[3:0], code));
  if (agent >= 0 && info[8:4] != 5'(agent)) test_error($sformatf("%s: error log agent %0d, expected %0d", what, info[8:4], agent));
  if (way >= 0 && info[12:9] != 4'(way)) test_error($sformatf("%s: error log way %0d, expected %0d", what, info[12:9], way));
  if (set >= 0 && info[23:13] != 11'(set)) test_error($sformatf("%s: error log set %0d, expected %0d", what, info[23:13], set));
  if (low != expected_line[31:0] || high[9:0] != 10'(expected_line >> 32) || high[31:10] != '0) begin
    test_error($sformatf("%s: error log line %h_%h, expected %h", what, high, low, expected_line));
  end
endtask

// Check an interrupt event and the irq line that follows it
task automatic expect_irq(input string what, input int unsigned event_bit, input logic line_high);
  logic [APB_DATA_W-1:0] value;
  reg_read(REG_IRQ_STATUS, value);
  if (!value[event_bit]) test_error($sformatf("%s: IRQ_STATUS bit %0d not set (%h)", what, event_bit, value));
  if (irq !== line_high) test_error($sformatf("%s: irq is %b, expected %b", what, irq, line_high));
endtask

// Occupancy registers against the reference model, at a quiet point
task automatic check_occupancy(input string what);
  int unsigned entries[NUM_PARTS];
  int unsigned vectors[NUM_PARTS];
  logic [APB_DATA_W-1:0] value;
  string detail;
  for (int part = 0; part < NUM_PARTS; part++) begin
    reg_read(REG_OCC_TRK0 + APB_ADDR_W'(16 * part), value);
    if (value != 0) test_error($sformatf("%s: OCC_TRK%0d reads %0d with no request open", what, part, value));
    reg_read(REG_OCC_SF0 + APB_ADDR_W'(16 * part), value);
    entries[part] = value;
    reg_read(REG_OCC_POOL0 + APB_ADDR_W'(16 * part), value);
    vectors[part] = value;
  end
  if (!u_ref.ref_occupancy_fits(entries, vectors, detail)) begin
    test_error($sformatf("%s: OCC_SF reads %0d %0d %0d %0d and OCC_POOL %0d %0d %0d %0d, which the reference model's %s do not fit",
                         what, entries[0], entries[1], entries[2], entries[3], vectors[0], vectors[1], vectors[2],
                         vectors[3], detail));
  end
  reg_read(REG_STATUS, value);
  if (value != STATUS_IDLE_VALUE) test_error($sformatf("%s: STATUS %h at a quiet point, expected %h", what, value,
                                                      STATUS_IDLE_VALUE));
  $display("INFO %s: occupancy checked against the reference model's %s", what, detail);
endtask

// Excuse exactly the agent-rule faults a test injected on purpose, and flag any other count
task automatic excuse_ref_faults(input int unsigned previous, input int unsigned expected, input string what);
  int unsigned seen;
  seen = u_ref.agent_errors - previous;
  if (seen != expected) begin
    test_error($sformatf("%s: the reference model flagged %0d agent-rule faults, expected %0d", what, seen, expected));
  end
  if (seen > expected) seen = expected;
  u_ref.errors -= seen;
  u_ref.agent_errors -= seen;
endtask

function automatic int unsigned io_errors(input int agent);
  case (agent)
    NUM_CA: return g_io[0].u_agent.errors;
    NUM_CA + 1: return g_io[1].u_agent.errors;
    NUM_CA + 2: return g_io[2].u_agent.errors;
    default: return g_io[3].u_agent.errors;
  endcase
endfunction

// Excuse one I/O agent's report of a flagged answer that the test caused
task automatic excuse_io_fault(input int agent, input int unsigned previous, input string what);
  if (io_errors(agent) != previous + 1) begin
    test_error($sformatf("%s: agent %0d flagged %0d faults, expected one", what, agent, io_errors(agent) - previous));
    return;
  end
  case (agent)
    NUM_CA: g_io[0].u_agent.errors--;
    NUM_CA + 1: g_io[1].u_agent.errors--;
    NUM_CA + 2: g_io[2].u_agent.errors--;
    default: g_io[3].u_agent.errors--;
  endcase
endtask

// Poll a STATUS bit until it drops
task automatic wait_status_clear(input int unsigned status_bit, input int unsigned limit, input string what,
                                 output int unsigned waited);
  logic [APB_DATA_W-1:0] value;
  waited = 0;
  do begin
    repeat (50) @(posedge clk);
    waited += 54;
    reg_read(REG_STATUS, value);
  end while (value[status_bit] && waited < limit);
  if (value[status_bit]) test_error($sformatf("%s: STATUS bit %0d still set after %0d cycles", what, status_bit, waited));
endtask

// ---------------------------------------------------------------------------
// Filter errors

// A double-bit error in one tag word of a dirty line, found by a read of that line
task automatic test_dir_tag_dbe_dirty();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  int way;
  longint victim_at;
  longint data_at;
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  line = line_in_set(1500, 3);

  // A CA holds the line in M, and a neighbour fills another way of the row
  ca_write(0, addr_of(line, 2), 64'hdb_e001);
  ca_read(5, addr_of(line_in_set(1500, 4), 0), data);
  way = sf_way_of(line);
  if (way < 0) begin
    test_error($sformatf("line %h not found in the filter RAM", line));
    return;
  end
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();

  // Two bits of the line's tag word flip
  sf_flip_word(set_of(line), way, 1'b1, '{0, 1});

  // The read finds its entry rebuilt, the line is swept ahead of it, and the read then misses
  ca_read(1, addr_of(line, 0), data);
  if (data[2*64+:64] != 64'hdb_e001) test_error("reader after a tag error lost the dirty data");
  repeat (500) @(posedge clk);
  expect_broadcast_victim(line, "dir_tag_dbe_dirty");
  victim_at = first_victim_cycle(line);
  data_at = first_data_cycle(1);
  if (victim_at < 0 || data_at < 0 || data_at < victim_at) begin
    test_error($sformatf("the read was answered at %0d, before the line's victim at %0d", data_at, victim_at));
  end
  if (count_snoops_review(SNP_FWD_SHARED, 0, line) != 0) test_error("the read was forwarded from the lost entry");
  expect_only_holder(line, 1, 3'd2);
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error("memory lacks the dirty line");
  expect_row_clean(set_of(line), "dir_tag_dbe_dirty");

  // The event is logged as a rebuilt tag word
  expect_error_log("dir_tag_dbe_dirty", ERR_CODE_TAG_REBUILT, -1, int'(set_of(line)), way, 1'b1, line);
  expect_count_growth(ERR_CLASS_SF_DOUBLE, 1, 2, "dir_tag_dbe_dirty");
  expect_irq("dir_tag_dbe_dirty", IRQ_SF_DBE_BIT, 1'b1);
  review_finish(20000);
  check_occupancy("dir_tag_dbe_dirty");
endtask

// A double-bit error in the tag word of a busy way, found by a lookup of another line of the set
task automatic test_dir_tag_dbe_busy();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  logic [LINE_W-1:0] other;
  int way;
  longint victim_at;
  longint busy_end;
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  line  = line_in_set(1501, 5);
  other = line_in_set(1501, 6);
  ca_write(0, addr_of(line, 1), 64'hdb_e002);
  way = sf_way_of(line);
  if (way < 0) begin
    test_error($sformatf("line %h not found in the filter RAM", line));
    return;
  end
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();

  // The owner answers slowly, so a forwarded read keeps the way busy for about 400 cycles
  u_fabric.rsp_in_last[0] = u_fabric.cycle + 400;
  fork
    ca_read(1, addr_of(line, 0), data);
    begin
      while (count_snoops_review(SNP_FWD_SHARED, 0, line) == 0) @(posedge clk);
      repeat (20) @(posedge clk);
      sf_flip_word(set_of(line), way, 1'b1, '{0, 1});

      // Another line of the set reads the row while the way is busy, then a read chains on the line
      fork
        begin
          logic [LINE_BITS-1:0] value;
          ca_read(3, addr_of(other, 0), value);
        end
        begin
          logic [LINE_BITS-1:0] chained;
          repeat (30) @(posedge clk);
          if (owner_answer_cycle(0) >= 0) test_error("the owner answered before the chained read was sent");
          ca_read(2, addr_of(line, 0), chained);
          if (chained[1*64+:64] != 64'hdb_e002) test_error("chained read after a tag error lost the dirty data");
        end
      join
    end
  join
  if (data[1*64+:64] != 64'hdb_e002) test_error("read after a tag error lost the dirty data");
  repeat (500) @(posedge clk);

  // The way was never evicted while busy, and was evicted everywhere once idle
  victim_at = first_victim_cycle(line);
  busy_end = owner_answer_cycle(0);
  if (victim_at < 0) test_error("the line with the lost tag word was never evicted");
  else if (busy_end < 0 || victim_at <= busy_end) begin
    test_error($sformatf("the busy way was evicted at %0d, before its forwarding snoop was answered at %0d",
                         victim_at, busy_end));
  end
  expect_broadcast_victim(line, "dir_tag_dbe_busy");
  for (int agent = 0; agent < NUM_CA; agent++) begin
    if (agent != 2) expect_state(agent, line, 3'd0);
  end
  if (!(ca_state(2, line) inside {3'd0, 3'd2})) test_error("the chained reader holds the line in neither I nor E");
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error("memory lacks the dirty line");
  expect_error_log("dir_tag_dbe_busy", ERR_CODE_TAG_REBUILT, -1, int'(set_of(line)), way, 1'b1, line);
  expect_count_growth(ERR_CLASS_SF_DOUBLE, 1, 2, "dir_tag_dbe_busy");
  expect_irq("dir_tag_dbe_busy", IRQ_SF_DBE_BIT, 1'b1);
  review_finish(20000);
  check_occupancy("dir_tag_dbe_busy");
endtask

// A double-bit error in a state word: the entry is made broadcast and swept ahead of the read
task automatic test_dir_sf_dbe_state();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  int way;
  longint victim_at;
  longint data_at;
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  line = line_in_set(1502, 1);

  // The owner holds the line dirty in O beside a sharer
  ca_write(0, addr_of(line, 4), 64'h57a7_e001);
  ca_read(1, addr_of(line, 0), data);
  expect_state(0, line, 3'd4);
  way = sf_way_of(line);
  if (way < 0) begin
    test_error($sformatf("line %h not found in the filter RAM", line));
    return;
  end
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();

  // Two bits of the owner field flip
  sf_flip_word(set_of(line), way, 1'b0, '{2, 3});
  ca_read(2, addr_of(line, 0), data);
  if (data[4*64+:64] != 64'h57a7_e001) test_error("read after a state error lost the dirty data");
  repeat (500) @(posedge clk);
  expect_broadcast_victim(line, "dir_sf_dbe_state");
  victim_at = first_victim_cycle(line);
  data_at = first_data_cycle(2);
  if (victim_at < 0 || data_at < victim_at) test_error("the read was answered before the line's victim");
  expect_only_holder(line, 2, 3'd2);
  if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error("memory lacks the dirty line");
  expect_row_clean(set_of(line), "dir_sf_dbe_state");
  expect_error_log("dir_sf_dbe_state", ERR_CODE_SF_STATE, -1, int'(set_of(line)), way, 1'b1, line);
  expect_count_growth(ERR_CLASS_SF_DOUBLE, 1, 2, "dir_sf_dbe_state");
  expect_irq("dir_sf_dbe_state", IRQ_SF_DBE_BIT, 1'b1);
  review_finish(20000);
  check_occupancy("dir_sf_dbe_state");
endtask

// Single-bit errors in a tag word and in a state word are corrected and written back
task automatic sbe_round(input string what, input int owner, input int reader, input logic [LINE_W-1:0] line,
                         input logic tag_word, input int unsigned data_bit);
  logic [LINE_BITS-1:0] data;
  logic [CODE_MAX_W-1:0] previous;
  logic [CODE_MAX_W-1:0] after;
  int way;
  int unsigned lsb;
  int unsigned width;
  ca_write(owner, addr_of(line, 0), 64'h5be0_0000 | 64'(owner));
  way = sf_way_of(line);
  if (way < 0) begin
    test_error($sformatf("%s: line %h not found in the filter RAM", what, line));
    return;
  end
  lsb = tag_word ? tag_lsb(way) : state_lsb(way);
  width = tag_word ? SF_TAG_CODE_W : SF_STATE_CODE_W;
  previous = row_code(sf_row_read(set_of(line)), lsb, width);
  if (!code_clean(previous, width)) begin
    test_error($sformatf("%s: stored codeword %h is not clean under the Testbench access layout", what, previous));
  end
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();

  // A read once must still be forwarded by the right owner
  sf_flip_word(set_of(line), way, tag_word, '{data_bit});
  io_read(reader, addr_of(line, 0), data);
  if (data[63:0] != (64'h5be0_0000 | 64'(owner))) test_error($sformatf("%s: read once lost the owner's data", what));
  if (count_snoops_review(SNP_FWD_ONCE, owner, line) != 1) test_error($sformatf("%s: the owner was not asked to forward", what));
  if (count_victim_snoops(line, -1) != 0) test_error($sformatf("%s: a corrected entry was evicted", what));
  expect_only_holder(line, owner, 3'd3);

  // The corrected word is back in the RAM
  repeat (20) @(posedge clk);
  after = row_code(sf_row_read(set_of(line)), lsb, width);
  if (after != previous) begin
    test_error($sformatf("%s: codeword %h after the read, %h before the flip: the correction was not written back",
                         what, after, previous));
  end
  expect_error_log(what, ERR_CODE_SF_SBE, -1, int'(set_of(line)), way, 1'b1, line);
  expect_count_growth(ERR_CLASS_SF_SINGLE, 1, 2, what);

  // SF_SBE is not enabled at reset, so the irq line stays low
  expect_irq(what, IRQ_SF_SBE_BIT, 1'b0);
endtask

task automatic test_dir_sf_sbe();
  review_settle();
  sbe_round("tag word", 0, NUM_CA, line_in_set(1503, 0), 1'b1, 0);
  sbe_round("state word", 2, NUM_CA + 1, line_in_set(1504, 0), 1'b0, 2);
  review_finish(20000);
  check_occupancy("dir_sf_sbe");
endtask

// Make a full-map entry: an owner in O and three sharers
task automatic make_full_map(input logic [LINE_W-1:0] line, input int first);
  logic [LINE_BITS-1:0] data;
  ca_write(first, addr_of(line, 0), 64'hf0_0000 | 64'(first));
  for (int step = 1; step <= 3; step++) ca_read(first + step, addr_of(line, 0), data);
  expect_state(first, line, 3'd4);
endtask

// A single-bit error in a pool vector is corrected
task automatic test_dir_fmp_sbe();
  logic [APB_DATA_W-1:0] value;
  logic [LINE_W-1:0] line;
  review_settle();
  line = line_in_set(1505, 0);
  make_full_map(line, 4);
  reg_read(REG_OCC_POOL0, value);
  if (value != 1) test_error($sformatf("OCC_POOL0 reads %0d with one full-map entry", value));
  clear_err_logs();

  // One bit of sharer 5 flips, so an uncorrected vector would miss that sharer
  fmp_flip_vector(line, NUM_CA'(16'h00e0), '{5});

  // A unique write must still invalidate exactly the three sharers
  ca_write(8, addr_of(line, 1), 64'h5be_f00d);
  if (count_snoops_review(SNP_FWD_UNIQUE, 4, line) != 1) test_error("the owner got no forwarding snoop");
  for (int agent = 0; agent < NUM_CA; agent++) begin
    if (count_snoops_review(SNP_INV, agent, line) != ((agent >= 5 && agent <= 7) ? 1 : 0)) begin
      test_error($sformatf("ca%0d got %0d invalidations after a corrected vector", agent,
                           count_snoops_review(SNP_INV, agent, line)));
    end
  end
  expect_only_holder(line, 8, 3'd3);
  review_finish(20000);
  check_occupancy("dir_fmp_sbe");
endtask

// A double-bit error in a pool vector makes the entry broadcast and releases the vector
task automatic test_dir_fmp_dbe();
  logic [LINE_W-1:0] line;
  int unsigned others;
  review_settle();
  line = line_in_set(1506, 0);
  make_full_map(line, 4);
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
  fmp_flip_vector(line, NUM_CA'(16'h00e0), '{5, 6});

  // The reference model follows the Errors section: broadcast entry, vector released
  u_ref.release_vector(line);
  u_ref.directory[line].mode = MODE_BCAST;
  u_ref.publish(line);
  ca_write(8, addr_of(line, 1), 64'hdb_f00d);
  others = 0;
  for (int agent = 9; agent < NUM_CA; agent++) others += count_snoops_review(SNP_INV, agent, line);
  if (others != NUM_CA - 9) test_error($sformatf("a broadcast write invalidated %0d of %0d CAs that never held the line",
                                                others, NUM_CA - 9));
  expect_only_holder(line, 8, 3'd3);
  expect_error_log("dir_fmp_dbe", ERR_CODE_FMP_DBE, -1, -1, -1, 1'b0, '0);
  expect_count_growth(ERR_CLASS_FMP_DOUBLE, 1, 1, "dir_fmp_dbe");

  // FMP_DBE is not enabled at reset
  expect_irq("dir_fmp_dbe", IRQ_FMP_DBE_BIT, 1'b0);
  review_finish(20000);
  check_occupancy("dir_fmp_dbe");
endtask

// A double-bit error in a data-buffer line reaches the requester
task automatic test_dir_dbuf_dbe();
  logic [LINE_W-1:0] line;
  logic ok;
  logic [LINE_BITS-1:0] data;
  logic [LINE_BITS-1:0] owner_line;
  logic [LINE_BITS-1:0] memory_line;
  logic [HTID_W-1:0] htid;
  int unsigned io_before;
  int flagged;
  logic io_beat_seen;
  review_settle();
  line = line_in_set(1507, 0);
  ca_write(0, addr_of(line, 1), 64'hdb0f_0001);
  owner_line = shn_sb_pkg::sb_expected(line);
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
  io_before = io_errors(NUM_CA);

  // Hold the writer's beats back, so the owner's line is complete in the buffer first
  u_fabric.dat_in_last[NUM_CA] = u_fabric.cycle + 400;
  io_beat_seen = 1'b0;
  htid = '0;
  fork
    agent_run(NUM_CA, CMD_IO_WRITE_PARTIAL, addr_of(line, 0), 64'h7700, 64'h0000_0000_0000_ff00, 8'd1, ok, data);
    begin
      // Wait for the owner's second beat, then damage a word of it that the partial write leaves alone
      forever begin
        @(negedge clk);
        if (dat_in_valid && dat_in_flit.src == AGENT_W'(NUM_CA)) io_beat_seen = 1'b1;
        if (dat_in_valid && dat_in_flit.src == AGENT_W'(0) && dat_in_flit.kind == DATI_SNOOP &&
            dat_in_flit.beat == 1'b1) begin
          htid = dat_in_flit.htid;
          break;
        end
      end
      repeat (30) @(posedge clk);
      if (io_beat_seen) test_error("the writer's beats arrived before the owner's line, so the case was not set up");
      dbuf_flip_word(int'(htid), 1, 0, owner_line[BEAT_W+:DBUF_WORD_W], '{2, 3});
      u_ref.ref_expect_buffer_error(line);
    end
  join

  // The write completion carries err
  flagged = 0;
  foreach (err_responses[index]) begin
    if (err_responses[index].flit.opcode == RSPO_WRITE_COMP && err_responses[index].flit.dst == NUM_CA &&
        err_responses[index].flit.err) begin
      flagged++;
    end
  end
  if (flagged != 1) test_error("RSPO_WRITE_COMP of the damaged line was not flagged with err");
  else excuse_io_fault(NUM_CA, io_before, "dir_dbuf_dbe");

  // The memory write still happened: the writer's bytes over the owner's line, the damaged word aside
  repeat (200) @(posedge clk);
  memory_line = u_mem.read_line(line);
  for (int word = 0; word < LINE_BITS / 64; word++) begin
    logic [63:0] expected;
    expected = owner_line[word*64+:64];
    if (word == 1) expected = 64'h7701;
    if (word != DBUF_WORDS && memory_line[word*64+:64] != expected) begin
      test_error($sformatf("memory word %0d reads %h after the write, expected %h", word, memory_line[word*64+:64],
                           expected));
    end
  end

  // The damaged word's content is not defined, so the scoreboard takes memory's line
  shn_sb_pkg::sb_set_line(line, memory_line);
  expect_error_log("dir_dbuf_dbe", ERR_CODE_DBUF_DBE, -1, -1, -1, 1'b0, '0);
  expect_count_growth(ERR_CLASS_DBUF_DOUBLE, 1, 1, "dir_dbuf_dbe");
  expect_irq("dir_dbuf_dbe", IRQ_DBUF_DBE_BIT, 1'b1);
  review_finish(20000);
endtask

// ---------------------------------------------------------------------------
// Maintenance

// A flush of a set with sixteen in-range ways
task automatic test_dir_flush_full_set();
  logic [APB_DATA_W-1:0] value;
  logic [LINE_W-1:0] low;
  logic [LINE_W-1:0] high;
  int unsigned waited;
  review_settle();
  fill_set_dirty(1600);
  low  = set_lines[0];
  high = set_lines[0];
  foreach (set_lines[index]) begin
    if (set_lines[index] < low) low = set_lines[index];
    if (set_lines[index] > high) high = set_lines[index];
  end
  clear_review_logs();

  // Flush the range that covers every way
  reg_write(REG_FLUSH_BASE_LO, low[31:0]);
  reg_write(REG_FLUSH_BASE_HI, 32'(low[LINE_W-1:32]));
  reg_write(REG_FLUSH_LIMIT_LO, high[31:0]);
  reg_write(REG_FLUSH_LIMIT_HI, 32'(high[LINE_W-1:32]));
  reg_write(REG_FLUSH_CTRL, 32'h1);
  wait_status_clear(STATUS_FLUSH_BUSY_BIT, 100000, "dir_flush_full_set", waited);
  reg_read(REG_IRQ_STATUS, value);
  if (!value[IRQ_FLUSH_DONE_BIT]) test_error("IRQ_STATUS.FLUSH_DONE not set");
  $display("INFO dir_flush_full_set: flush done after about %0d cycles", waited);

  // Every way was evicted, its owner invalidated and its dirty data written
  repeat (200) @(posedge clk);
  for (int index = 0; index < SF_WAYS; index++) begin
    if (count_victim_snoops(set_lines[index], index % 8) == 0) begin
      test_error($sformatf("line %h of the full set was not flushed", set_lines[index]));
    end
    expect_state(index % 8, set_lines[index], 3'd0);
    if (sf_way_of(set_lines[index]) >= 0) test_error($sformatf("line %h is still in the filter RAM", set_lines[index]));
    if (u_mem.read_line(set_lines[index]) != shn_sb_pkg::sb_expected(set_lines[index])) begin
      test_error($sformatf("memory lacks flushed line %h", set_lines[index]));
    end
  end
  drop_list.delete();
  review_finish(20000);
  check_occupancy("dir_flush_full_set");
endtask

// Random traffic that can be kept off a range of lines
logic range_closed;
int unsigned range_in_flight;
logic [LINE_W-1:0] range_base;
logic [LINE_W-1:0] range_limit;

function automatic logic in_range(input logic [LINE_W-1:0] line);
  return line >= range_base && line <= range_limit;
endfunction

task automatic range_worker(input int agent, input int unsigned thread);
  int unsigned count;
  count = 0;
  while (!random_stop) begin
    logic [LINE_W-1:0] line;
    logic [LINE_BITS-1:0] data;
    logic ok;
    int unsigned choice;
    logic inside_range;
    line = random_pool[$urandom_range(random_pool.size()-1, 0)];
    inside_range = in_range(line);
    if (inside_range && range_closed) begin
      @(posedge clk);
      continue;
    end
    if (inside_range) range_in_flight++;
    choice = $urandom_range(99, 0);
    if (choice < 50) begin
      agent_run(agent, CMD_READ, addr_of(line, 0), '0, '0, '0, ok, data);
    end else if (choice < 85) begin
      agent_run(agent, CMD_WRITE, addr_of(line, $urandom_range(7, 0)), {8'(agent), 8'(thread), 16'(count), 32'(cycle)},
                '0, '0, ok, data);
    end else begin
      agent_run(agent, CMD_EVICT, addr_of(line, 0), '0, '0, '0, ok, data);
    end
    if (inside_range) range_in_flight--;
    if (!ok) test_error($sformatf("ca%0d random command failed", agent));
    count++;
  end
endtask

// A flush of a range while traffic runs on the same sets
task automatic test_dir_flush_range_traffic();
  logic [APB_DATA_W-1:0] value;
  logic slverr;
  int unsigned waited;
  int unsigned flushed;
  review_settle();
  build_pool(4, 6);

  // Lines of index 2 and 3 in every set lie in the range, the others outside it
  range_base = line_in_set(0, 2) & ~LINE_W'(SF_SETS - 1);
  range_limit = range_base + LINE_W'(2 * SF_SETS - 1);
  range_closed = 1'b0;
  range_in_flight = 0;
  random_stop = 1'b0;
  for (int agent = 0; agent < NUM_CA; agent++) begin
    for (int thread = 0; thread < 2; thread++) begin
      fork
        automatic int worker_agent = agent;
        automatic int worker_thread = thread;
        range_worker(worker_agent, worker_thread);
      join_none
    end
  end
  repeat (4000) @(posedge clk);

  // Keep new requests off the range, since a line allocated after the walker left its set stays
  range_closed = 1'b1;
  while (range_in_flight != 0) @(posedge clk);
  clear_review_logs();
  reg_write(REG_FLUSH_BASE_LO, range_base[31:0]);
  reg_write(REG_FLUSH_BASE_HI, 32'(range_base[LINE_W-1:32]));
  reg_write(REG_FLUSH_LIMIT_LO, range_limit[31:0]);
  reg_write(REG_FLUSH_LIMIT_HI, 32'(range_limit[LINE_W-1:32]));
  reg_write(REG_FLUSH_CTRL, 32'h1);

  // A range write is refused while the flush runs
  reg_read(REG_STATUS, value);
  if (!value[STATUS_FLUSH_BUSY_BIT]) test_error($sformatf("STATUS %h right after FLUSH_CTRL.START", value));
  else begin
    u_apb.apb_write(REG_FLUSH_LIMIT_HI, 32'(range_limit[LINE_W-1:32]), 4'hf, slverr);
    if (!slverr) test_error("a flush range write was accepted while the flush ran");
  end
  wait_status_clear(STATUS_FLUSH_BUSY_BIT, 200000, "dir_flush_range_traffic", waited);
  expect_irq("dir_flush_range_traffic", IRQ_FLUSH_DONE_BIT, 1'b0);
  $display("INFO dir_flush_range_traffic: flush done after about %0d cycles under traffic", waited);
  random_stop = 1'b1;
  wait fork;
  wait_idle(20000);

  // No line of the range is left in any agent, in the filter or behind in memory
  flushed = 0;
  foreach (random_pool[index]) begin
    logic [LINE_W-1:0] line;
    line = random_pool[index];
    if (!in_range(line)) continue;
    if (count_victim_snoops(line, -1) != 0) flushed++;
    for (int agent = 0; agent < NUM_CA; agent++) expect_state(agent, line, 3'd0);
    if (sf_way_of(line) >= 0) test_error($sformatf("range line %h is still in the filter RAM", line));
    if (u_ref.directory.exists(line)) test_error($sformatf("range line %h is still listed by the reference model", line));
    if (u_mem.read_line(line) != shn_sb_pkg::sb_expected(line)) test_error($sformatf("memory lacks range line %h", line));
  end
  $display("INFO dir_flush_range_traffic: %0d range lines were evicted by the flush", flushed);
  if (flushed == 0) test_error("the flush evicted no line of the range");
  review_finish(20000);
  check_occupancy("dir_flush_range_traffic");
endtask

// Scrub with single- and double-bit errors in rows that no request reads
task automatic test_dir_scrub_errors();
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] value;
  logic [LINE_W-1:0] clean_line;
  logic [LINE_W-1:0] state_line;
  logic [LINE_W-1:0] tag_line;
  logic [CODE_MAX_W-1:0] previous;
  int clean_way;
  int state_way;
  int tag_way;
  longint unsigned started;
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  clean_line = line_in_set(1510, 0);
  state_line = line_in_set(1511, 0);
  tag_line = line_in_set(1512, 0);
  ca_read(0, addr_of(clean_line, 0), data);
  ca_write(1, addr_of(state_line, 3), 64'h5c0b_0001);
  ca_write(2, addr_of(tag_line, 5), 64'h5c0b_0002);
  clean_way = sf_way_of(clean_line);
  state_way = sf_way_of(state_line);
  tag_way = sf_way_of(tag_line);
  if (clean_way < 0 || state_way < 0 || tag_way < 0) begin
    test_error("a scrub target line is not in the filter RAM");
    return;
  end
  previous = row_code(sf_row_read(1510), tag_lsb(clean_way), SF_TAG_CODE_W);
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();

  // One single-bit error, one state-word and one tag-word double-bit error
  sf_flip_word(1510, clean_way, 1'b1, '{4});
  sf_flip_word(1511, state_way, 1'b0, '{0, 5});
  sf_flip_word(1512, tag_way, 1'b1, '{2, 9});

  // Traffic from the other CAs on other sets runs alongside
  build_pool(4, 6);
  random_done = 0;
  random_target = 1000000;
  random_stop = 1'b0;
  for (int agent = 8; agent < NUM_CA; agent++) begin
    fork
      automatic int worker_agent = agent;
      random_worker(worker_agent, 0);
    join_none
  end

  // Scrub one row every four cycles, so a pass takes about 8,192 cycles
  reg_write(REG_SCRUB_CTRL, 32'h0004_0001);
  repeat (100) @(posedge clk);
  reg_read(REG_STATUS, value);
  if (!value[STATUS_SCRUB_BUSY_BIT]) test_error($sformatf("STATUS %h with scrub enabled", value));
  started = cycle;
  while ((first_victim_cycle(state_line) < 0 || first_victim_cycle(tag_line) < 0) && cycle < started + 30000) begin
    repeat (100) @(posedge clk);
  end
  repeat (1000) @(posedge clk);
  reg_write(REG_SCRUB_CTRL, 32'h0004_0000);
  repeat (100) @(posedge clk);
  reg_read(REG_STATUS, value);
  if (value[STATUS_SCRUB_BUSY_BIT]) test_error($sformatf("STATUS %h with scrub disabled", value));
  random_stop = 1'b1;
  wait fork;
  wait_idle(20000);

  // The single-bit error was written back and nothing else changed for that line
  if (row_code(sf_row_read(1510), tag_lsb(clean_way), SF_TAG_CODE_W) != previous) begin
    test_error("scrub did not write back the corrected tag word");
  end
  if (count_victim_snoops(clean_line, -1) != 0) test_error("scrub evicted a line with a correctable error");
  expect_state(0, clean_line, 3'd2);

  // Each double-bit error swept its line everywhere and wrote its dirty data
  expect_broadcast_victim(state_line, "scrub state word");
  expect_broadcast_victim(tag_line, "scrub tag word");
  expect_only_holder(state_line, -1, 3'd0);
  expect_only_holder(tag_line, -1, 3'd0);
  if (u_mem.read_line(state_line) != shn_sb_pkg::sb_expected(state_line)) test_error("memory lacks the state-error line");
  if (u_mem.read_line(tag_line) != shn_sb_pkg::sb_expected(tag_line)) test_error("memory lacks the tag-error line");
  expect_row_clean(1511, "scrub state word");
  expect_row_clean(1512, "scrub tag word");
  expect_count_growth(ERR_CLASS_SF_SINGLE, 1, 1, "dir_scrub_errors");
  expect_count_growth(ERR_CLASS_SF_DOUBLE, 2, 4, "dir_scrub_errors");

  // The first logged event is one of the three
  reg_read(REG_ERR_LOG_INFO, value);
  if (!value[ERR_LOG_VALID_BIT] ||
      !((value[3:0] == 4'(ERR_CODE_SF_SBE) && value[23:13] == 11'd1510 && value[12:9] == 4'(clean_way)) ||
        (value[3:0] == 4'(ERR_CODE_SF_STATE) && value[23:13] == 11'd1511 && value[12:9] == 4'(state_way)) ||
        (value[3:0] == 4'(ERR_CODE_TAG_REBUILT) && value[23:13] == 11'd1512 && value[12:9] == 4'(tag_way)))) begin
    test_error($sformatf("error log %h names none of the injected errors", value));
  end
  expect_irq("dir_scrub_errors", IRQ_SF_DBE_BIT, 1'b1);
  review_finish(20000);
  check_occupancy("dir_scrub_errors");
endtask

// Two tag words of one row are lost, the ways are poisoned, swept and then cleared
task automatic test_dir_poison_clear();
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] value;
  logic [LINE_W-1:0] first;
  logic [LINE_W-1:0] second;
  logic [LINE_W-1:0] kept;
  logic [LINE_W-1:0] fresh;
  int first_way;
  int second_way;
  int unsigned set;
  int unsigned waited;
  longint victim_at;
  review_settle();
  u_ref.ref_allow_sweep_victims(1'b1);
  set = 1520;
  first = line_in_set(set, 0);
  second = line_in_set(set, 1);
  kept = line_in_set(set, 2);
  ca_write(0, addr_of(first, 0), 64'hb0_0001);
  ca_write(1, addr_of(second, 0), 64'hb0_0002);
  ca_write(2, addr_of(kept, 0), 64'hb0_0003);
  first_way = sf_way_of(first);
  second_way = sf_way_of(second);
  if (first_way < 0 || second_way < 0) begin
    test_error("a poison target line is not in the filter RAM");
    return;
  end
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();

  // Lose two tag words, then read a third line of the row
  sf_flip_word(set, first_way, 1'b1, '{0, 3});
  sf_flip_word(set, second_way, 1'b1, '{1, 6});
  ca_read(3, addr_of(kept, 0), data);
  if (data[63:0] != 64'hb0_0003) test_error("a read of an intact way lost its data");
  reg_read(REG_POISON_COUNT, value);
  if (value[15:0] != 2) test_error($sformatf("POISON_COUNT reads %0d after two lost tag words", value[15:0]));
  expect_error_log("poison", ERR_CODE_SF_POISON, -1, int'(set), -1, 1'b0, '0);
  reg_read(REG_ERR_LOG_INFO, value);
  if (!(value[12:9] inside {4'(first_way), 4'(second_way)})) test_error($sformatf("error log way %0d", value[12:9]));
  expect_count_growth(ERR_CLASS_SF_DOUBLE, 1, 2, "poison");
  expect_irq("poison", IRQ_SF_DBE_BIT, 1'b1);

  // A miss in the set first sweeps its own line from every CA
  fresh = line_in_set(set, 3);
  clear_err_logs();
  ca_read(4, addr_of(fresh, 0), data);
  expect_broadcast_victim(fresh, "miss in a poisoned set");
  victim_at = first_victim_cycle(fresh);
  if (victim_at < 0 || first_data_cycle(4) < victim_at) test_error("the miss was answered before its sweep");

  // The CAs drop the poisoned lines: each write-back is swept, its data written, then answered stale
  stale_completions = 0;
  monitor_on = 1'b1;
  ca_evict(0, addr_of(first, 0));
  ca_evict(1, addr_of(second, 0));
  repeat (300) @(posedge clk);
  expect_broadcast_victim(first, "write-back of a poisoned line");
  expect_broadcast_victim(second, "write-back of a poisoned line");
  if (stale_completions != 2) test_error($sformatf("%0d stale completions for the two poisoned write-backs", stale_completions));
  if (u_mem.read_line(first) != shn_sb_pkg::sb_expected(first)) test_error("memory lacks the first poisoned line");
  if (u_mem.read_line(second) != shn_sb_pkg::sb_expected(second)) test_error("memory lacks the second poisoned line");

  // Clear the poisoned ways
  drop_list.push_back(kept);
  drop_list.push_back(fresh);
  drop_lines();
  review_finish(20000);
  clear_error_state();
  reg_write(REG_POISON_CLEAR, 32'h1);
  wait_status_clear(STATUS_POISON_CLEAR_BUSY_BIT, 20000, "poison clear", waited);
  reg_read(REG_POISON_COUNT, value);
  if (value[15:0] != 0) test_error($sformatf("POISON_COUNT reads %0d after the clear", value[15:0]));
  expect_irq("poison clear", IRQ_POISON_CLEAR_DONE_BIT, 1'b0);

  // All sixteen ways take new lines again, with no victim and no sweep
  clear_err_logs();
  for (int index = 0; index < SF_WAYS; index++) begin
    ca_read(index, addr_of(line_in_set(set, 8 + index), 0), data);
    drop_list.push_back(line_in_set(set, 8 + index));
  end
  foreach (review_snoops[index]) begin
    if (review_snoops[index].flit.htid >= HTID_W'(NUM_TRK)) begin
      test_error($sformatf("victim snoop for line %h while filling a cleared set", review_snoops[index].flit.line));
      break;
    end
  end
  drop_lines();
  review_finish(20000);
  check_occupancy("dir_poison_clear");
endtask

// ---------------------------------------------------------------------------
// Registers

typedef enum int {
  ACCESS_RO,
  ACCESS_RW,
  ACCESS_WO,
  ACCESS_W1C
} access_e;

logic [APB_ADDR_W-1:0] map_offset[$];
string map_name[$];
access_e map_access[$];
logic [APB_DATA_W-1:0] map_reset[$];
logic [APB_DATA_W-1:0] map_mask[$];
logic [APB_DATA_W-1:0] map_probe[$];

// Add a register of the map: mask is the bits that hold a value, probe a legal value to write
function automatic void map_add(input logic [APB_ADDR_W-1:0] offset, input string name, input access_e access,
                                input logic [APB_DATA_W-1:0] reset, input logic [APB_DATA_W-1:0] mask,
                                input logic [APB_DATA_W-1:0] probe);
  map_offset.push_back(offset);
  map_name.push_back(name);
  map_access.push_back(access);
  map_reset.push_back(reset);
  map_mask.push_back(mask);
  map_probe.push_back(probe);
endfunction

// The register map of the specification
function automatic void build_register_map();
  map_add(12'h000, "STATUS", ACCESS_RO, STATUS_RESET_VALUE, '1, '0);
  map_add(12'h004, "IRQ_STATUS", ACCESS_W1C, 32'h0, 32'hFF, 32'hFFFF_FFFF);
  map_add(12'h008, "IRQ_ENABLE", ACCESS_RW, IRQ_ENABLE_RESET_VALUE, 32'hFF, 32'hFFFF_FFFF);
  map_add(12'h00C, "ERR_CTRL", ACCESS_WO, 32'h0, 32'h0, 32'h3);
  map_add(12'h010, "ERR_LOG_INFO", ACCESS_RO, 32'h0, '1, '0);
  map_add(12'h014, "ERR_LOG_LINE_LO", ACCESS_RO, 32'h0, '1, '0);
  map_add(12'h018, "ERR_LOG_LINE_HI", ACCESS_RO, 32'h0, '1, '0);
  for (int count = 0; count < ERR_CLASSES; count++) begin
    map_add(12'h020 + 12'(4 * count), $sformatf("ERR_COUNT%0d", count), ACCESS_RO, 32'h0, '1, '0);
  end
  map_add(12'h03C, "POISON_COUNT", ACCESS_RO, 32'h0, '1, '0);
  map_add(12'h040, "PART_MAP0", ACCESS_RW, 32'h0, 32'hFFFF_FFFF, 32'hA5A5_5A5A);
  map_add(12'h044, "PART_MAP1", ACCESS_RW, 32'h0, 32'hFF, 32'hFFFF_FF6C);
  map_add(12'h048, "QOS_CTRL", ACCESS_RW, 32'h0080_0011, 32'h03FF_00FF, 32'hFFFF_FFFF);
  for (int part = 0; part < NUM_PARTS; part++) begin
    map_add(12'h050 + 12'(4 * part), $sformatf("TRK_MIN%0d", part), ACCESS_RW, 32'h0, 32'hFF, 32'hFFFF_FF1B);
  end
  for (int part = 0; part < NUM_PARTS; part++) begin
    map_add(12'h060 + 12'(4 * part), $sformatf("WAY_MASK%0d", part), ACCESS_RW, 32'h0000_FFFF, 32'hFFFF, 32'hFFFF_5A5A);
  end
  for (int part = 0; part < NUM_PARTS; part++) begin
    map_add(12'h070 + 12'(4 * part), $sformatf("POOL_LIMIT%0d", part), ACCESS_RW, 32'h0000_0400, 32'h7FF, 32'hFFFF_F3A5);
  end
  map_add(12'h080, "FLUSH_BASE_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFFF, 32'hA5A5_5A5A);
  map_add(12'h084, "FLUSH_BASE_HI", ACCESS_RW, 32'h0, 32'h3FF, 32'hFFFF_FFFF);
  map_add(12'h088, "FLUSH_LIMIT_LO", ACCESS_RW, 32'h0, 32'hFFFF_FFFF, 32'h5A5A_A5A5);
  map_add(12'h08C, "FLUSH_LIMIT_HI", ACCESS_RW, 32'h0, 32'h3FF, 32'hFFFF_FC01);
  map_add(12'h090, "FLUSH_CTRL", ACCESS_WO, 32'h0, 32'h0, 32'h0);
  map_add(12'h094, "SCRUB_CTRL", ACCESS_RW, 32'h0100_0000, 32'hFFFF_0001, 32'hFFFF_FFFE);
  map_add(12'h098, "POISON_CLEAR", ACCESS_WO, 32'h0, 32'h0, 32'h0);
  map_add(12'h0A0, "STASH_CTRL", ACCESS_RW, 32'h0, 32'hF, 32'hFFFF_FFF5);
  map_add(12'h0A4, "STASH_TAKEN", ACCESS_RO, 32'h0, '1, '0);
  map_add(12'h0A8, "STASH_DECLINED", ACCESS_RO, 32'h0, '1, '0);
  map_add(12'h0AC, "STASH_DROPPED", ACCESS_RO, 32'h0, '1, '0);
  map_add(12'h0B0, "STASH_CANCELLED", ACCESS_RO, 32'h0, '1, '0);
  for (int part = 0; part < NUM_PARTS; part++) begin
    map_add(12'h100 + 12'(16 * part), $sformatf("OCC_TRK%0d", part), ACCESS_RO, 32'h0, '1, '0);
    map_add(12'h104 + 12'(16 * part), $sformatf("OCC_SF%0d", part), ACCESS_RO, 32'h0, '1, '0);
    map_add(12'h108 + 12'(16 * part), $sformatf("OCC_POOL%0d", part), ACCESS_RO, 32'h0, '1, '0);
  end
endfunction

// Read a register and compare, PSLVERR included
task automatic expect_register(input logic [APB_ADDR_W-1:0] offset, input string name, input logic [APB_DATA_W-1:0] value,
                               input string when);
  logic [APB_DATA_W-1:0] seen;
  logic slverr;
  u_apb.apb_read(offset, seen, slverr);
  expect_wait_states($sformatf("%s: read of %s", when, name));
  if (slverr) test_error($sformatf("%s: read of %s answered PSLVERR", when, name));
  else if (seen != value) test_error($sformatf("%s: %s reads %h, expected %h", when, name, seen, value));
endtask

// Require the wait states of the APB timing on the last transfer
task automatic expect_wait_states(input string what);
  if (u_apb.apb_wait_states() != APB_WAIT_STATES) begin
    test_error($sformatf("%s took %0d wait states, expected %0d", what, u_apb.apb_wait_states(), APB_WAIT_STATES));
  end
endtask

task automatic test_reg_reset_access();
  logic [APB_DATA_W-1:0] value;
  logic slverr;
  logic [APB_ADDR_W-1:0] unmapped[$];
  build_register_map();

  // Reset values, read before the init walkers finish
  expect_register(REG_STATUS, "STATUS", STATUS_RESET_VALUE, "reset");
  foreach (map_offset[index]) expect_register(map_offset[index], map_name[index], map_reset[index], "reset");
  if (irq !== 1'b0) test_error("irq high after reset");
  repeat (HOME_INIT_CYCLES) @(posedge clk);
  expect_register(REG_STATUS, "STATUS", STATUS_IDLE_VALUE, "after initialization");

  // Access types
  foreach (map_offset[index]) begin
    logic [APB_DATA_W-1:0] earlier;
    u_apb.apb_read(map_offset[index], earlier, slverr);
    case (map_access[index])
      ACCESS_RO: begin
        u_apb.apb_write(map_offset[index], ~earlier, 4'hf, slverr);
        expect_wait_states($sformatf("refused write to %s", map_name[index]));
        if (!slverr) test_error($sformatf("write to read-only %s was not refused", map_name[index]));
        expect_register(map_offset[index], map_name[index], earlier, "after a refused write");
      end
      ACCESS_RW: begin
        u_apb.apb_write(map_offset[index], map_probe[index], 4'hf, slverr);
        expect_wait_states($sformatf("write to %s", map_name[index]));
        if (slverr) test_error($sformatf("write of %h to %s answered PSLVERR", map_probe[index], map_name[index]));
        expect_register(map_offset[index], map_name[index], map_probe[index] & map_mask[index], "after a write");
        u_apb.apb_write(map_offset[index], map_reset[index], 4'hf, slverr);
        if (slverr) test_error($sformatf("restoring %s answered PSLVERR", map_name[index]));
        expect_register(map_offset[index], map_name[index], map_reset[index], "after a restore");
      end
      ACCESS_WO: begin
        u_apb.apb_write(map_offset[index], map_probe[index], 4'hf, slverr);
        if (slverr) test_error($sformatf("write to write-only %s answered PSLVERR", map_name[index]));
        expect_register(map_offset[index], map_name[index], 32'h0, "write-only read");
      end
      default: begin
        u_apb.apb_write(map_offset[index], map_probe[index], 4'hf, slverr);
        if (slverr) test_error($sformatf("write-one-to-clear of %s answered PSLVERR", map_name[index]));
        expect_register(map_offset[index], map_name[index], 32'h0, "after write-one-to-clear");
      end
    endcase
  end

  // Unmapped addresses
  unmapped = '{12'h01C, 12'h04C, 12'h09C, 12'h0B4, 12'h0FC, 12'h10C, 12'h11C, 12'h140, 12'h800, 12'hFFC};
  foreach (unmapped[index]) begin
    u_apb.apb_read(unmapped[index], value, slverr);
    expect_wait_states($sformatf("read of unmapped %h", unmapped[index]));
    if (!slverr) test_error($sformatf("read of unmapped %h was not refused", unmapped[index]));
    u_apb.apb_write(unmapped[index], 32'hFFFF_FFFF, 4'hf, slverr);
    expect_wait_states($sformatf("write to unmapped %h", unmapped[index]));
    if (!slverr) test_error($sformatf("write to unmapped %h was not refused", unmapped[index]));
  end

  // Partial strobes and refused values
  u_apb.apb_write(REG_WAY_MASK0, 32'h0000_00FF, 4'b0011, slverr);
  if (!slverr) test_error("a write with two strobes was not refused");
  expect_register(REG_WAY_MASK0, "WAY_MASK0", 32'h0000_FFFF, "after a partial-strobe write");
  reg_write_refused(REG_QOS_CTRL, 32'h0080_0010);
  reg_write_refused(REG_QOS_CTRL, 32'h0080_0001);
  reg_write_refused(REG_WAY_MASK0 + 12'h8, 32'h0);
  reg_write(REG_TRK_MIN0, TRK_MIN_TOTAL_LIMIT);
  reg_write_refused(REG_TRK_MIN0 + 12'h4, 32'h1);
  reg_write(REG_TRK_MIN0, 32'h0);

  // Nothing above raised an interrupt
  expect_register(REG_IRQ_STATUS, "IRQ_STATUS", 32'h0, "end");
  if (irq !== 1'b0) test_error("irq high with no event");
  expect_register(REG_STATUS, "STATUS", STATUS_IDLE_VALUE, "end");
endtask

// Send raw flits through the fabric, which counts their credits
task automatic send_raw_request(input int agent, input req_op_e op, input logic [TXN_W-1:0] txn,
                                input logic [PA_W-1:0] addr, input logic allow_retry, input logic [2:0] amo);
  req_flit_t flit;
  flit = '0;
  flit.opcode = op;
  flit.src = AGENT_W'(agent);
  flit.txn = txn;
  flit.addr = addr;
  flit.allow_retry = allow_retry;
  flit.amo = amo_op_e'(amo);
  u_fabric.req_queue[agent].push_back('{due: u_fabric.cycle, flit: flit});
endtask

task automatic send_raw_response(input int agent, input logic [2:0] op, input logic [HTID_W-1:0] htid);
  rsp_in_flit_t flit;
  flit = '0;
  flit.opcode = rsp_in_op_e'(op);
  flit.src = AGENT_W'(agent);
  flit.htid = htid;
  u_fabric.rsp_in_queue[agent].push_back('{due: u_fabric.cycle, flit: flit});
endtask

task automatic send_raw_data(input int agent, input logic [HTID_W-1:0] htid);
  dat_in_flit_t flit;
  flit = '0;
  flit.src = AGENT_W'(agent);
  flit.htid = htid;
  flit.kind = DATI_WRITE;
  flit.be = '1;
  flit.data = {8{32'hbad0_da7a}};
  u_fabric.dat_in_queue[agent].push_back('{due: u_fabric.cycle, flit: flit});
endtask

// Check one protocol or AXI error: log, count, interrupt, no answer
task automatic protocol_case(input string what, input int unsigned code, input int agent, input logic line_known,
                             input logic [LINE_W-1:0] line, input int unsigned ref_faults, input int unsigned ref_before,
                             input int answer_agent, input logic [TXN_W-1:0] answer_txn);
  repeat (60) @(posedge clk);
  expect_error_log(what, code, agent, -1, -1, line_known, line);
  expect_count_growth(code >= ERR_CODE_CREDIT ? ERR_CLASS_PROTOCOL : ERR_CLASS_AXI, 1, 1, what);
  expect_irq(what, code >= ERR_CODE_CREDIT ? IRQ_PROTOCOL_BIT : IRQ_AXI_ERR_BIT, 1'b1);
  excuse_ref_faults(ref_before, ref_faults, what);
  if (answer_agent >= 0) begin
    if (answers_to(answer_agent, answer_txn) != 0) test_error($sformatf("%s: the dropped request was answered", what));
    if (u_fabric.req_credits[answer_agent] != REQ_CREDITS) begin
      test_error($sformatf("%s: agent %0d holds %0d request credits, the dropped request's credit was not returned",
                           what, answer_agent, u_fabric.req_credits[answer_agent]));
    end
  end

  // Clear for the next case; the irq line falls with the event
  clear_error_state();
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) test_error($sformatf("%s: irq still high after IRQ_STATUS was cleared", what));
  snapshot_err_counts();
  clear_err_logs();
endtask

task automatic test_err_log_protocol();
  logic [LINE_BITS-1:0] data;
  logic [LINE_W-1:0] line;
  int unsigned previous;
  int unsigned io_before;
  logic ok;
  review_settle();
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
  line = line_in_set(1530, 0);

  // Code 11: reserved opcode, wrong kind of agent, misaligned address, reserved atomic operation
  previous = u_ref.agent_errors;
  send_raw_request(3, req_op_e'(4'h6), 8'd200, addr_of(line, 0), 1'b1, 3'd0);
  protocol_case("reserved request opcode", ERR_CODE_BAD_REQUEST, 3, 1'b1, line, 0, previous, 3, 8'd200);
  previous = u_ref.agent_errors;
  send_raw_request(4, REQ_RD_ONCE, 8'd201, addr_of(line, 0), 1'b1, 3'd0);
  protocol_case("read once from a CA", ERR_CODE_BAD_REQUEST, 4, 1'b1, line, 0, previous, 4, 8'd201);
  previous = u_ref.agent_errors;
  send_raw_request(NUM_CA + 1, REQ_RD_SHARED, 8'd202, addr_of(line, 0), 1'b1, 3'd0);
  protocol_case("read shared from an IO agent", ERR_CODE_BAD_REQUEST, NUM_CA + 1, 1'b1, line, 0, previous, NUM_CA + 1,
                8'd202);
  // Each of these two gets a line of its own, so an answer that should not come blocks no other case
  previous = u_ref.agent_errors;
  send_raw_request(5, REQ_RD_SHARED, 8'd203, addr_of(line_in_set(1535, 0), 0) | PA_W'(8), 1'b1, 3'd0);
  protocol_case("misaligned read", ERR_CODE_BAD_REQUEST, 5, 1'b1, line_in_set(1535, 0), 0, previous, 5, 8'd203);
  previous = u_ref.agent_errors;
  send_raw_request(NUM_CA + 2, REQ_ATOMIC, 8'd204, addr_of(line_in_set(1534, 0), 1), 1'b1, 3'd7);
  protocol_case("reserved atomic operation", ERR_CODE_BAD_REQUEST, NUM_CA + 2, 1'b1, line_in_set(1534, 0), 0,
                previous, NUM_CA + 2, 8'd204);

  // Code 12: a resend with no reservation
  previous = u_ref.agent_errors;
  send_raw_request(6, REQ_RD_SHARED, 8'd205, addr_of(line, 0), 1'b0, 3'd0);
  protocol_case("resend without a grant", ERR_CODE_NO_GRANT, 6, 1'b1, line, 1, previous, 6, 8'd205);

  // Code 13: an acknowledgment nobody waits for, and a reserved response opcode
  previous = u_ref.agent_errors;
  send_raw_response(7, RSPI_SNP_ACK, 8'd77);
  protocol_case("unexpected snoop answer", ERR_CODE_BAD_RESPONSE, 7, 1'b0, '0, 1, previous, -1, '0);
  previous = u_ref.agent_errors;
  send_raw_response(8, 3'd7, 8'd5);
  protocol_case("reserved response opcode", ERR_CODE_BAD_RESPONSE, 8, 1'b0, '0, 1, previous, -1, '0);

  // Code 14: a write beat with no grant
  previous = u_ref.agent_errors;
  send_raw_data(9, 8'd60);
  protocol_case("write beat without a grant", ERR_CODE_BAD_DATA, 9, 1'b0, '0, 1, previous, -1, '0);

  // The requests did not disturb later traffic on the line
  ca_read(3, addr_of(line, 0), data);
  expect_state(3, line, 3'd2);
  ca_evict(3, addr_of(line, 0));
  wait_idle(5000);
  snapshot_err_counts();
  clear_err_logs();

  // Code 7: a read error is flagged on both beats
  line = line_in_set(1531, 0);
  u_mem.set_error(line, 2'b10);
  previous = u_ref.agent_errors;
  io_before = io_errors(NUM_CA);
  agent_run(NUM_CA, CMD_IO_READ, addr_of(line, 0), '0, '0, '0, ok, data);
  u_mem.clear_error(line);
  if (ok) test_error("the read once of a line with an AXI read error reported no error");
  begin
    int flagged;
    flagged = 0;
    foreach (err_data[index]) if (err_data[index].flit.dst == NUM_CA && err_data[index].flit.err) flagged++;
    if (flagged != 2) test_error($sformatf("%0d of 2 DAT_OUT beats flagged after an AXI read error", flagged));
  end
  excuse_io_fault(NUM_CA, io_before, "AXI read error");
  protocol_case("AXI read error", ERR_CODE_AXI_READ, -1, 1'b1, line, 0, previous, -1, '0);

  // Code 8: an I/O write whose memory write fails completes with err
  line = line_in_set(1532, 0);
  u_mem.set_error(line, 2'b11);
  previous = u_ref.agent_errors;
  io_before = io_errors(NUM_CA + 1);
  agent_run(NUM_CA + 1, CMD_IO_WRITE_FULL, addr_of(line, 0), 64'h8000, '1, 8'd2, ok, data);
  u_mem.clear_error(line);
  repeat (100) @(posedge clk);
  excuse_io_fault(NUM_CA + 1, io_before, "AXI write error");
  protocol_case("AXI write error", ERR_CODE_AXI_WRITE, -1, 1'b1, line, 0, previous, -1, '0);

  // The refused memory write left the old line in memory
  shn_sb_pkg::sb_set_line(line, u_mem.read_line(line));

  // Code 9: an R and a B whose IDs have nothing outstanding
  previous = u_ref.agent_errors;
  stray_write_id = 6'd63;
  stray_write_done = 0;
  u_mem.send_stray_write_response(6'd63);
  repeat (200) @(posedge clk);
  if (stray_write_done == 0) test_error("the home never took the stray B response");
  protocol_case("stray B response", ERR_CODE_AXI_STRAY, -1, 1'b0, '0, 0, previous, -1, '0);
  previous = u_ref.agent_errors;
  stray_read_id = 6'd62;
  stray_read_done = 0;
  u_mem.send_stray_read(6'd62);
  repeat (200) @(posedge clk);
  if (stray_read_done == 0) test_error("the home never took the stray R beat");
  protocol_case("stray R beat", ERR_CODE_AXI_STRAY, -1, 1'b0, '0, 0, previous, -1, '0);

  // Clearing the counts zeroes every class
  reg_write(REG_ERR_CTRL, ERR_CTRL_CLEAR_COUNTS);
  for (int index = 0; index < ERR_CLASSES; index++) begin
    expect_register(REG_ERR_COUNT0 + APB_ADDR_W'(4 * index), $sformatf("ERR_COUNT%0d", index), 32'h0, "after CLEAR_COUNTS");
  end
  expect_register(REG_ERR_LOG_INFO, "ERR_LOG_INFO", 32'h0, "after CLEAR_LOG");
  review_finish(20000);
  check_occupancy("err_log_protocol");
endtask

// A credit return beyond the initial count is dropped and logged
task automatic test_err_credit_return();
  logic [LINE_BITS-1:0] data;
  int unsigned previous;
  review_settle();
  clear_error_state();
  snapshot_err_counts();
  clear_err_logs();
  previous = u_ref.agent_errors;
  u_fabric.snp_used++;
  u_fabric.snp_return_queue.push_back(u_fabric.cycle);
  protocol_case("extra SNP credit return", ERR_CODE_CREDIT, -1, 1'b0, '0, 1, previous, -1, '0);

  // Snoops still flow afterwards
  ca_write(0, addr_of(line_in_set(1533, 0), 0), 64'hc7ed);
  ca_read(1, addr_of(line_in_set(1533, 0), 0), data);
  if (data[63:0] != 64'hc7ed) test_error("a forwarded read after the extra credit return lost the data");
  review_finish(20000);
  check_occupancy("err_credit_return");
endtask

// ---------------------------------------------------------------------------
// Reset and admission

// Reset in mid-traffic, then a request, AXI responses and an APB access in the first cycle after it
task automatic test_reset_mid_traffic();
  logic [LINE_BITS-1:0] data;
  logic [APB_DATA_W-1:0] register_value;
  logic slverr;
  logic ok;
  logic [LINE_W-1:0] line;
  int unsigned done_before;
  longint unsigned released;
  settle();
  build_pool(4, 6);
  aborts_expected = 1'b0;
  start_random(1000000, 2);
  repeat (3000) @(posedge clk);
  done_before = random_done;
  $display("INFO %0d transactions before reset", done_before);

  // Reset with junk on the inbound channels
  strict_reset = 1'b1;
  aborts_expected = 1'b1;
  random_stop = 1'b1;
  poke_in_reset = 1'b1;
  rst_n <= 1'b0;
  repeat (5) @(posedge clk);
  wait fork;

  // Memory keeps what was written; cached dirty data is gone
  foreach (random_pool[index]) shn_sb_pkg::sb_set_line(random_pool[index], u_mem.read_line(random_pool[index]));
  line = line_in_set(200, 0);
  fork
    agent_run(0, CMD_READ_AFTER_RESET, addr_of(line, 0), '0, '0, '0, ok, data);
  join_none
  repeat (10) @(posedge clk);

  // Release reset: the APB setup phase, the armed request, a stray R and B and high rst_n meet in one cycle.
  // Arm between edges, so the memory model takes the stray responses on the last reset edge only.
  @(negedge clk);
  stray_read_id = 6'd5;
  stray_write_id = 6'd9;
  stray_read_done = 0;
  stray_write_done = 0;
  u_mem.arm_stray_after_reset(5, 9);
  fork
    begin
      u_apb.apb_read(REG_STATUS, register_value, slverr);
      expect_wait_states("the APB read of STATUS in the first cycle after reset");
      if (slverr) test_error("the APB read of STATUS in the first cycle after reset answered PSLVERR");
      else if (register_value != STATUS_RESET_VALUE) begin
        test_error($sformatf("STATUS %h in the first cycle after reset, expected %h", register_value,
                             STATUS_RESET_VALUE));
      end
    end
  join_none
  reset_ending = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  poke_in_reset = 1'b0;
  released = cycle + 1;
  #1 reset_ending = 1'b0;

  // The R beat and the B response offered in the first cycle after reset are taken in that cycle
  @(negedge clk);
  if (!(axi_rvalid && axi_rready)) test_error("the R beat offered in the first cycle after reset was not taken in it");
  if (!(axi_bvalid && axi_bready)) test_error("the B response offered in the first cycle after reset was not taken in it");
  wait fork;
  if (!ok) test_error("request sent in the first cycle after reset did not complete");
  expect_state(0, line, 3'd2);
  aborts_expected = 1'b0;
  $display("INFO first request after reset done at cycle %0d", cycle);

  // The stray responses were taken and logged
  if (stray_read_done == 0 || stray_write_done == 0) begin
    test_error($sformatf("stray R taken at %0d, stray B at %0d, reset released at %0d", stray_read_done,
                         stray_write_done, released));
  end
  expect_error_log("reset_mid_traffic", ERR_CODE_AXI_STRAY, -1, -1, -1, 1'b0, '0);
  reg_read(REG_ERR_COUNT0 + APB_ADDR_W'(4 * ERR_CLASS_AXI), register_value);
  if (register_value != 2) test_error($sformatf("ERR_COUNT5 reads %0d after two stray responses", register_value));
  expect_irq("reset_mid_traffic", IRQ_AXI_ERR_BIT, 1'b1);
  clear_error_state();

  // Resume traffic
  start_random(6000, 2);
  wait fork;
  wait_idle(10000);
  check_occupancy("reset_mid_traffic");
endtask

// An agent of an idle partition is admitted while another partition holds most trackers
task automatic test_dir_admit_first_tracker();
  logic [APB_DATA_W-1:0] occupancy;
  logic [APB_DATA_W-1:0] status;
  int unsigned retried_before;
  int unsigned ceiling;
  int unsigned highest;
  review_settle();

  // Partition 0 is CAs 0 to 11 and the IO agents; CAs 12 to 15 are partitions 1, 2, 3, 3
  for (int agent = 12; agent < NUM_CA; agent++) set_partition(agent, agent == 15 ? 3 : agent - 11);
  for (int part = 1; part < NUM_PARTS; part++) reg_write(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), ADMIT_OTHER_MIN);

  // What is owed to the idle partitions and agents caps partition 0 at 128 - (75 + 8) trackers
  ceiling = NUM_TRK - (3 * ADMIT_OTHER_MIN + (NUM_CA - 12) + NUM_IO);

  // Partition 0 streams memory reads on every slot
  stream_stop = 1'b0;
  for (int agent = 0; agent < 12; agent++) begin
    for (int thread = 0; thread < 8; thread++) begin
      fork
        automatic int worker = agent;
        automatic int lane = thread;
        stream_worker(worker, lane, 4);
      join_none
    end
  end
  repeat (3000) @(posedge clk);

  // Partition 0 never holds more than the admission rule leaves it, and the free count agrees
  highest = 0;
  for (int sample = 0; sample < 20; sample++) begin
    reg_read(REG_OCC_TRK0, occupancy);
    reg_read(REG_STATUS, status);
    if (occupancy[7:0] > highest) highest = occupancy[7:0];
    if (occupancy[7:0] > ceiling) test_error($sformatf("partition 0 holds %0d trackers, above %0d", occupancy[7:0], ceiling));
    if (int'(status[15:8]) + int'(occupancy[7:0]) > NUM_TRK + 8 || int'(status[15:8]) + int'(occupancy[7:0]) < NUM_TRK - 8) begin
      test_error($sformatf("TRK_FREE %0d and OCC_TRK0 %0d do not add up to about %0d", status[15:8], occupancy[7:0],
                           NUM_TRK));
    end
    for (int part = 1; part < NUM_PARTS; part++) begin
      reg_read(REG_OCC_TRK0 + APB_ADDR_W'(16 * part), occupancy);
      if (occupancy != 0) test_error($sformatf("idle partition %0d holds %0d trackers", part, occupancy));
    end
    repeat (97) @(posedge clk);
  end
  $display("INFO dir_admit_first_tracker: partition 0 held at most %0d trackers of a ceiling of %0d", highest, ceiling);
  if (highest < 12) test_error($sformatf("partition 0 held at most %0d trackers, fewer than one per streaming agent", highest));

  // Agents of the other partitions take one tracker each and end it, then each asks again
  for (int round = 0; round < 6; round++) begin
    for (int agent = 12; agent < NUM_CA; agent++) begin
      logic [LINE_BITS-1:0] value;
      logic [LINE_W-1:0] line;
      retried_before = retry_count[agent];
      line = LINE_W'({8'd5, 8'(agent), 26'(round)});
      ca_read(agent, addr_of(line, 0), value);
      ca_evict(agent, addr_of(line, 0));
      if (retry_count[agent] != retried_before) begin
        test_error($sformatf("round %0d: ca%0d of an idle partition was retried", round, agent));
      end
    end
  end
  total_retries_check(0, 12, "partition 0");
  stream_stop = 1'b1;
  wait fork;
  review_finish(20000);

  // Trackers held for the idle partitions go back once their minimums are cleared
  for (int part = 1; part < NUM_PARTS; part++) begin
    reg_read(REG_OCC_TRK0 + APB_ADDR_W'(16 * part), occupancy);
    if (occupancy > ADMIT_OTHER_MIN)
      test_error($sformatf("partition %0d holds %0d trackers at rest, above its minimum", part, occupancy));
    reg_write(REG_TRK_MIN0 + APB_ADDR_W'(4 * part), 0);
  end
  repeat (20) @(posedge clk);
  check_occupancy("dir_admit_first_tracker");
endtask

// ---------------------------------------------------------------------------
// Entry points with their cycle limits

task automatic run_dir_tag_dbe_dirty();
  watchdog_cycles = 100000;
  test_dir_tag_dbe_dirty();
endtask

task automatic run_dir_tag_dbe_busy();
  watchdog_cycles = 100000;
  test_dir_tag_dbe_busy();
endtask

task automatic run_dir_admit_first_tracker();
  watchdog_cycles = 200000;
  test_dir_admit_first_tracker();
endtask

task automatic run_dir_flush_full_set();
  watchdog_cycles = 300000;
  test_dir_flush_full_set();
endtask

task automatic run_err_test(input string name);
  case (name)
    "dir_sf_sbe": begin
      watchdog_cycles = 100000;
      fork
        test_dir_sf_sbe();
      join
    end
    "dir_sf_dbe_state": begin
      watchdog_cycles = 100000;
      fork
        test_dir_sf_dbe_state();
      join
    end
    "dir_fmp_sbe": begin
      watchdog_cycles = 100000;
      fork
        test_dir_fmp_sbe();
      join
    end
    "dir_fmp_dbe": begin
      watchdog_cycles = 100000;
      fork
        test_dir_fmp_dbe();
      join
    end
    "dir_dbuf_dbe": begin
      watchdog_cycles = 100000;
      fork
        test_dir_dbuf_dbe();
      join
    end
    "dir_flush_range_traffic": begin
      watchdog_cycles = 600000;
      fork
        test_dir_flush_range_traffic();
      join
    end
    "dir_scrub_errors": begin
      watchdog_cycles = 200000;
      fork
        test_dir_scrub_errors();
      join
    end
    "dir_poison_clear": begin
      watchdog_cycles = 200000;
      fork
        test_dir_poison_clear();
      join
    end
    "reg_reset_access": begin
      watchdog_cycles = 100000;
      fork
        test_reg_reset_access();
      join
    end
    "err_log_protocol": begin
      watchdog_cycles = 200000;
      fork
        test_err_log_protocol();
      join
    end
    "err_credit_return": begin
      watchdog_cycles = 100000;
      fork
        test_err_credit_return();
      join
    end
    default: test_error($sformatf("unknown test %s", name));
  endcase
endtask
