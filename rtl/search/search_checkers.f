ppy_search_checker.sv
