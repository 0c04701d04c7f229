rtl/asap7/fakeram7_64x256.sv
rtl/asap7/fakeregfile_64x64.sv
-f rtl/lcw.f
