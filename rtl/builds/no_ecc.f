-F ../lbn.f
-GECC_EN=0
