// Simulation models of the SRAM and register file macros, for simulation
// and lint only. Synthesis reads the macros as black boxes.
fakeram7_256x256.sv
fakeram7_64x256.sv
fakeram7_128x64.sv
fakeram7_256x32.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
