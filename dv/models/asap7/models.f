// Simulation models of the ASAP7 macros and cells that the asap7 technology wrappers use.
// Not for synthesis: the flow takes these from the platform's LEF and Liberty.
dv/models/asap7/ICGx1_ASAP7_75t_R.sv
dv/models/asap7/fakeram7_128x64.sv
dv/models/asap7/fakeram7_2048x39.sv
dv/models/asap7/fakeram7_256x256.sv
dv/models/asap7/fakeram7_256x32.sv
dv/models/asap7/fakeram7_256x34.sv
dv/models/asap7/fakeram7_64x21.sv
dv/models/asap7/fakeram7_64x25.sv
dv/models/asap7/fakeram7_64x256.sv
dv/models/asap7/fakeram7_64x28.sv
dv/models/asap7/fakeram_256x128.sv
dv/models/asap7/fakeram_256x64.sv
dv/models/asap7/fakeram_32x46.sv
dv/models/asap7/fakeram_512x8.sv
dv/models/asap7/fakeram_64x20.sv
dv/models/asap7/fakeram_64x22.sv
dv/models/asap7/fakeregfile_32x46.sv
