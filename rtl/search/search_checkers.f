ppy_search_checker.sv
ppy_search_lanes_checker.sv
