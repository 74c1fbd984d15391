ppy_correlator_checker.sv
