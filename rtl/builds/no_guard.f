-F ../lbn.f
-GGUARD_EN=0
