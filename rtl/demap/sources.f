rtl/demap/svl_demap_noise.sv
rtl/demap/svl_demap_fifo.sv
rtl/demap/svl_demap.sv
