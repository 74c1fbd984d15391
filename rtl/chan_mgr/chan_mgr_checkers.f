ppy_chan_mgr_checker.sv
ppy_chan_mgr_store_checker.sv
