ppy_chan_mgr_pkg.sv
ppy_chan_mgr_trk.sv
ppy_chan_mgr_check.sv
ppy_chan_mgr_exec.sv
ppy_chan_mgr_store.sv
ppy_chan_mgr_update.sv
ppy_chan_mgr_swap.sv
ppy_chan_mgr_sync.sv
ppy_chan_mgr.sv
