macro_models/hsr_sim_ram_sp.sv
macro_models/hsr_sim_regfile.sv
macro_models/fakeram7_128x64.sv
macro_models/fakeram7_2048x39.sv
macro_models/fakeram7_256x256.sv
macro_models/fakeram7_256x32.sv
macro_models/fakeram7_64x256.sv
macro_models/fakeregfile_128x64.sv
macro_models/fakeregfile_32x46.sv
macro_models/fakeregfile_64x64.sv
