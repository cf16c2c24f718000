// Filter transition table checker binding

// The table has no clock, so its checker is bound in the filter and samples the decision that
// the pipeline takes in HP4. A miss served in I does not apply the table's entry.
bind shn_sf shn_sf_decide_checker u_shn_sf_decide_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid       (hp4_valid && proceed && !uncached),
    .opcode      (hp4.look.opcode),
    .agent       (hp4.look.agent),
    .part        (hp4.look.part),
    .install     (hp4.look.install),
    .hit         (hp4_hit),
    .state       (hit_state),
    .vector      (fmp.read_vector),
    .pool_err    (pool_err),
    .kind        (decide_kind),
    .grant       (decide_grant),
    .memory_data (decide_memory_data),
    .inv_mask    (decide_inv_mask),
    .home_mask   (decide_home_mask),
    .fwd_valid   (decide_fwd_valid),
    .fwd_op      (decide_fwd_op),
    .fwd_target  (decide_fwd_target),
    .entry_valid (decide_entry_valid),
    .entry_state (decide_entry_state),
    .want_alloc  (decide_want_alloc),
    .vector_write(decide_vector_write),
    .vector_data (decide_vector_data)
);
