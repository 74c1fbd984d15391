`verilator_config
// Package constants shared by units that are not all built yet are allowed to sit unused.
lint_off -rule UNUSEDPARAM -file "*/common/ppy_pkg.sv"
// The bound checker samples core_rst_n in its disable condition, so the reset also shows up as a synchronous input.
lint_off -rule SYNCASYNCNET -file "*/chan_mgr/ppy_chan_mgr.sv" -match "*core_rst_n*"
