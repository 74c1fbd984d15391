-F common/common.f
-F ingress/ingress.f
-F host/host.f
