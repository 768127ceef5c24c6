// Simulation sources: the synthesis list and the macro model
-F rpf.f
sim/fakeregfile_128x64.sv
