-F ../../rtl/lbn.f
-GROW_SIG_W=1
