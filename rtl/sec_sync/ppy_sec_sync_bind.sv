// Checker binding of the secondary sync unit
bind ppy_sec_sync ppy_sec_sync_checker #(.NUM_CHANNELS(NUM_CHANNELS)) u_checker (.*);
