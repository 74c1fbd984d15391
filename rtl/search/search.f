ppy_search_pkg.sv
ppy_search_multiplier.sv
ppy_search_command.sv
ppy_search_snapshot.sv
ppy_search_sequencer.sv
ppy_search_replica.sv
ppy_search_lanes.sv
ppy_search_power.sv
ppy_search_peaks.sv
ppy_search_post.sv
ppy_search_results.sv
ppy_search.sv
