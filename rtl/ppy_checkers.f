-F ingress/ingress_checkers.f
-F host/host_checkers.f
