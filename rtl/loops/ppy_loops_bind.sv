// Checker binding of the loops unit
bind ppy_loops ppy_loops_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .LEVEL_W(LEVEL_W),
    .RECORD_DEPTH(RECORD_DEPTH),
    .UPDATE_DEPTH(UPDATE_DEPTH)
) u_checker (.*);
