`verilator_config
// Package constants shared by units that are not all built yet are allowed to sit unused.
lint_off -rule UNUSEDPARAM -file "*/common/ppy_pkg.sv"
