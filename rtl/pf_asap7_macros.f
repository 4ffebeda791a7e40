rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_128x64.sv
