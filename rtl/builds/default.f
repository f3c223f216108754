-F ../lbn.f
