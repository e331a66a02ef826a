+define+DLP_RAM_MACROS
syn/sim/fakeregfile_128x64.sv
syn/sim/fakeregfile_64x64.sv
syn/sim/fakeregfile_32x46.sv
-f rtl/dlp_top.f
