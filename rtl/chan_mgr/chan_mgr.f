ppy_chan_mgr_trk.sv
ppy_chan_mgr.sv
