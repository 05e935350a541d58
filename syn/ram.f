syn/ram/cvt_ram_1rw.sv
syn/ram/cvt_ram_1r1w.sv
