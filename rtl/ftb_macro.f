-f rtl/ftb_rtl.f
+define+FTB_ASAP7_MACROS
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeregfile_128x64.sv
