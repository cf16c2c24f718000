// Filter decision between registers for layout

module shn_sf_decide_flat
  import shn_pkg::*;
(
    input  logic                        clk,
    input  req_op_e                     opcode,
    input  logic      [    AGENT_W-1:0] agent,
    input  logic      [     PART_W-1:0] part,
    input  logic                        install,
    input  logic                        hit,
    input  sf_state_t                   state,
    input  logic      [     NUM_CA-1:0] vector,
    input  logic                        pool_err,
    input  logic                        alloc_ok,
    input  logic      [FMP_INDEX_W-1:0] alloc_index,
    output act_kind_e                   kind,
    output grant_e                      grant,
    output logic                        fwd_unique,
    output logic                        memory_data,
    output logic                        snooped,
    output logic      [     NUM_CA-1:0] inv_mask,
    output logic      [     NUM_CA-1:0] home_mask,
    output logic                        fwd_valid,
    output snp_op_e                     fwd_op,
    output logic      [       CA_W-1:0] fwd_target,
    output logic                        entry_valid,
    output sf_state_t                   entry_state,
    output logic                        touch,
    output logic                        want_alloc,
    output logic                        vector_write,
    output logic      [     NUM_CA-1:0] vector_data,
    output logic                        vector_release
);

  req_op_e                     opcode_q;
  logic      [    AGENT_W-1:0] agent_q;
  logic      [     PART_W-1:0] part_q;
  logic                        install_q;
  logic                        hit_q;
  sf_state_t                   state_q;
  logic      [     NUM_CA-1:0] vector_q;
  logic                        pool_err_q;
  logic                        alloc_ok_q;
  logic      [FMP_INDEX_W-1:0] alloc_index_q;
  act_kind_e                   kind_d;
  grant_e                      grant_d;
  logic                        fwd_unique_d;
  logic                        memory_data_d;
  logic                        snooped_d;
  logic      [     NUM_CA-1:0] inv_mask_d;
  logic      [     NUM_CA-1:0] home_mask_d;
  logic                        fwd_valid_d;
  snp_op_e                     fwd_op_d;
  logic      [       CA_W-1:0] fwd_target_d;
  logic                        entry_valid_d;
  sf_state_t                   entry_state_d;
  logic                        touch_d;
  logic                        want_alloc_d;
  logic                        vector_write_d;
  logic      [     NUM_CA-1:0] vector_data_d;
  logic                        vector_release_d;

  // Register the inputs
  always_ff @(posedge clk) begin
    opcode_q      <= opcode;
    agent_q       <= agent;
    part_q        <= part;
    install_q     <= install;
    hit_q         <= hit;
    state_q       <= state;
    vector_q      <= vector;
    pool_err_q    <= pool_err;
    alloc_ok_q    <= alloc_ok;
    alloc_index_q <= alloc_index;
  end

  shn_sf_decide u_decide (
      .opcode        (opcode_q),
      .agent         (agent_q),
      .part          (part_q),
      .install       (install_q),
      .hit           (hit_q),
      .state         (state_q),
      .vector        (vector_q),
      .pool_err      (pool_err_q),
      .alloc_ok      (alloc_ok_q),
      .alloc_index   (alloc_index_q),
      .kind          (kind_d),
      .grant         (grant_d),
      .fwd_unique    (fwd_unique_d),
      .memory_data   (memory_data_d),
      .snooped       (snooped_d),
      .inv_mask      (inv_mask_d),
      .home_mask     (home_mask_d),
      .fwd_valid     (fwd_valid_d),
      .fwd_op        (fwd_op_d),
      .fwd_target    (fwd_target_d),
      .entry_valid   (entry_valid_d),
      .entry_state   (entry_state_d),
      .touch         (touch_d),
      .want_alloc    (want_alloc_d),
      .vector_write  (vector_write_d),
      .vector_data   (vector_data_d),
      .vector_release(vector_release_d)
  );

  // Register the outputs
  always_ff @(posedge clk) begin
    kind           <= kind_d;
    grant          <= grant_d;
    fwd_unique     <= fwd_unique_d;
    memory_data    <= memory_data_d;
    snooped        <= snooped_d;
    inv_mask       <= inv_mask_d;
    home_mask      <= home_mask_d;
    fwd_valid      <= fwd_valid_d;
    fwd_op         <= fwd_op_d;
    fwd_target     <= fwd_target_d;
    entry_valid    <= entry_valid_d;
    entry_state    <= entry_state_d;
    touch          <= touch_d;
    want_alloc     <= want_alloc_d;
    vector_write   <= vector_write_d;
    vector_data    <= vector_data_d;
    vector_release <= vector_release_d;
  end

endmodule
