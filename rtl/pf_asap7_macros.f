rtl/asap7/pf_asap7_regfile.sv
rtl/asap7/fakeregfile_32x46.sv
rtl/asap7/fakeregfile_64x64.sv
rtl/asap7/fakeregfile_128x64.sv
