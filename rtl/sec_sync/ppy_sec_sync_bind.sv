// Checker binding of the secondary sync unit
bind ppy_sec_sync ppy_sec_sync_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_checker (
    .*,
    .job_states        ({>>{job_state_q}}),
    .engine_base_q     (u_engine.base_q),
    .engine_len_q      (u_engine.len_q),
    .engine_entry_q    (u_engine.entry_q),
    .engine_macs_done_q(u_engine.macs_done_q)
);
