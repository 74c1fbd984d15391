-F common/common.f
-F ingress/ingress.f
-F host/host.f
-F code_mem/code_mem.f
-F loops/loops.f
-F correlator/correlator.f
-F chan_mgr/chan_mgr.f
-F search/search.f
-F sec_sync/sec_sync.f
top/ppy_top.sv
