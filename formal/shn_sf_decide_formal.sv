// Filter transition table proof harness

module shn_sf_decide_formal
  import shn_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        valid,
    input req_op_e                     opcode,
    input logic      [    AGENT_W-1:0] agent,
    input logic      [     PART_W-1:0] part,
    input logic                        install,
    input logic                        hit,
    input sf_state_t                   state,
    input logic      [     NUM_CA-1:0] vector,
    input logic                        pool_err,
    input logic                        alloc_ok,
    input logic      [FMP_INDEX_W-1:0] alloc_index
);

  act_kind_e              kind;
  grant_e                 grant;
  logic                   fwd_unique;
  logic                   memory_data;
  logic                   snooped;
  logic      [NUM_CA-1:0] inv_mask;
  logic      [NUM_CA-1:0] home_mask;
  logic                   fwd_valid;
  snp_op_e                fwd_op;
  logic      [  CA_W-1:0] fwd_target;
  logic                   entry_valid;
  sf_state_t              entry_state;
  logic                   touch;
  logic                   want_alloc;
  logic                   vector_write;
  logic      [NUM_CA-1:0] vector_data;
  logic                   vector_release;
  logic                   started = 1'b0;

  // Start in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // Send only lookups that the pipeline can send
  always_comb begin
    if (valid) begin
      assume (u_checker.opcode_legal);
      assume (u_checker.install_legal);
      assume (!hit || state.mode != MODE_POISON);
    end
  end

  shn_sf_decide u_decide (
      .opcode        (opcode),
      .agent         (agent),
      .part          (part),
      .install       (install),
      .hit           (hit),
      .state         (state),
      .vector        (vector),
      .pool_err      (pool_err),
      .alloc_ok      (alloc_ok),
      .alloc_index   (alloc_index),
      .kind          (kind),
      .grant         (grant),
      .fwd_unique    (fwd_unique),
      .memory_data   (memory_data),
      .snooped       (snooped),
      .inv_mask      (inv_mask),
      .home_mask     (home_mask),
      .fwd_valid     (fwd_valid),
      .fwd_op        (fwd_op),
      .fwd_target    (fwd_target),
      .entry_valid   (entry_valid),
      .entry_state   (entry_state),
      .touch         (touch),
      .want_alloc    (want_alloc),
      .vector_write  (vector_write),
      .vector_data   (vector_data),
      .vector_release(vector_release)
  );

  shn_sf_decide_checker u_checker (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (valid),
      .opcode      (opcode),
      .agent       (agent),
      .part        (part),
      .install     (install),
      .hit         (hit),
      .state       (state),
      .vector      (vector),
      .pool_err    (pool_err),
      .kind        (kind),
      .grant       (grant),
      .memory_data (memory_data),
      .inv_mask    (inv_mask),
      .home_mask   (home_mask),
      .fwd_valid   (fwd_valid),
      .fwd_op      (fwd_op),
      .fwd_target  (fwd_target),
      .entry_valid (entry_valid),
      .entry_state (entry_state),
      .want_alloc  (want_alloc),
      .vector_write(vector_write),
      .vector_data (vector_data)
  );

endmodule
