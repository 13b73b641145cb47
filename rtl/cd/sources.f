rtl/cd/svl_cd_coef.sv
rtl/cd/svl_cd_cmul.sv
rtl/cd/svl_cd.sv
