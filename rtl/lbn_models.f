macro/fakeregfile_64x64.sv
macro/fakeregfile_128x64.sv
