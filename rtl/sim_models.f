macro_models/fakeram7_256x32.sv
macro_models/fakeregfile_128x64.sv
