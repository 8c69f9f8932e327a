+define+BLX_USE_MACROS
fakeregfile_32x46.sv
fakeregfile_64x64.sv
fakeregfile_128x64.sv
fakeram7_128x64.sv
fakeram7_256x32.sv
fakeram7_2048x39.sv
