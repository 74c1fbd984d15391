ppy_corr_pkg.sv
ppy_corr_schedule.sv
ppy_corr_setup.sv
ppy_corr_code_nco.sv
ppy_corr_carrier_nco.sv
ppy_corr_replica.sv
ppy_corr_wipe.sv
ppy_corr_mac.sv
ppy_corr_accum.sv
ppy_correlator.sv
