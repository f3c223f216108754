# Read after Verilator's makefile of the empty top, in its folder.
lbn_harness_shared.o: $(VK_USER_OBJS) $(VK_GLOBAL_OBJS)
	$(LINK) -r -nostdlib -o $@ $^
