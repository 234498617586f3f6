dv/lib/fakeregfile_128x64.sv
dv/lib/fakeregfile_64x64.sv
dv/lib/fakeregfile_32x46.sv
dv/lib/fakeram7_256x32.sv
dv/lib/fakeram7_128x64.sv
dv/lib/fakeram_256x64.sv
