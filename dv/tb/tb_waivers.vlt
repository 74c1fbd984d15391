`verilator_config
// Interface signals are driven through virtual interfaces from classes, which lint cannot see.
lint_off -rule UNDRIVEN -file "*dv/tb/ppy_tb_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/ppy_tb_*_if.sv"
// Class code mixes int arithmetic with enum and packed register fields on purpose.
lint_off -rule WIDTHEXPAND -file "*dv/tb/ppy_tb_*.svh"
// Helpers take whole records and words and read only some fields of them.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/ppy_tb_*.svh"
// Clock periods and reset skews are real values from plusargs and the stimulus generator.
lint_off -rule ZERODLY -file "*dv/tb/ppy_tb_*"
