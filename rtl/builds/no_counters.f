-F ../lbn.f
-GCOUNTERS_EN=0
