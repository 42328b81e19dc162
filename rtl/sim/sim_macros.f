rtl/sim/ats_sim_fakeram7.sv
rtl/sim/ats_sim_fakeregfile.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_64x256.sv
rtl/sim/fakeram7_2048x39.sv
rtl/sim/fakeram7_128x64.sv
rtl/sim/fakeram7_256x32.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
