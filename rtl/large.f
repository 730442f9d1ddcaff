tct_pkg.sv
tct_ram_1p.sv
tct_ram_1r1w.sv
tct_fifo.sv
