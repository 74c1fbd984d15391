ppy_chan_mgr_checker.sv
