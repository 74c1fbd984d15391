ppy_search_pkg.sv
ppy_search_replica.sv
ppy_search_lanes.sv
ppy_search_power.sv
ppy_search_peaks.sv
ppy_search.sv
