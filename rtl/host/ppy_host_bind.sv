// Checker binding of the host unit
bind ppy_host ppy_host_checker #(.NUM_SOURCES(NUM_SOURCES)) u_checker (.*);
