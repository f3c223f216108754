macro/fakeregfile_64x64.sv
