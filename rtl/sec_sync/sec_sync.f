ppy_sec_sync_code.sv
ppy_sec_sync_engine.sv
ppy_sec_sync.sv
