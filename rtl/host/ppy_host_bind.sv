// Checker binding of the host unit
bind ppy_host ppy_host_checker u_checker (.*);
