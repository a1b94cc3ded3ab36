rtl/lib/asap7/fakeram7_256x256.sv
rtl/lib/asap7/fakeram7_64x256.sv
rtl/lib/asap7/fakeregfile_128x64.sv
rtl/lib/asap7/fakeregfile_64x64.sv
rtl/lib/asap7/fakeregfile_32x46.sv
