rtl/cd/svl_cd_twiddle_pkg.sv
rtl/cd/svl_cd_pkg.sv
rtl/cd/svl_cd_section.sv
rtl/cd/svl_cd_bfp.sv
rtl/cd/svl_cd_fft.sv
rtl/cd/svl_cd_coef.sv
rtl/cd/svl_cd_cmul.sv
rtl/cd/svl_cd.sv
