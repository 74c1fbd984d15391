ppy_sec_sync_checker.sv
ppy_sec_sync_bind.sv
