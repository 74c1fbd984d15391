-F ingress/ingress_checkers.f
-F host/host_checkers.f
-F code_mem/code_mem_checkers.f
-F loops/loops_checkers.f
-F correlator/correlator_checkers.f
-F chan_mgr/chan_mgr_checkers.f
-F search/search_checkers.f
-F sec_sync/sec_sync_checkers.f
