-f rtl/kt_mud.f
-GKT_HAS_IDFT=0
-GKT_HAS_PRECODER=0
