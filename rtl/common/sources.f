rtl/common/svl_reset_sync.sv
rtl/common/macros/svl_regfile_model.sv
rtl/common/macros/fakeregfile_32x46.sv
rtl/common/macros/fakeregfile_64x64.sv
rtl/common/macros/fakeregfile_128x64.sv
rtl/common/svl_ram_1r1w.sv
rtl/common/svl_pipe.sv
rtl/common/svl_sum_tree.sv
rtl/common/svl_cordic.sv
rtl/common/svl_fft_twiddle_pkg.sv
rtl/common/svl_fft_pkg.sv
rtl/common/svl_fft_section.sv
rtl/common/svl_fft_bfp.sv
rtl/common/svl_fft.sv
