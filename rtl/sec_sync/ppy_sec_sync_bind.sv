// Checker binding of the secondary sync unit
bind ppy_sec_sync ppy_sec_sync_checker u_checker (.*);
