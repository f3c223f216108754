-F ../lbn.f
-GRFM_EN=0
