rtl/nc_cd_pkg.sv
rtl/nc_cd_twiddle_pkg.sv
rtl/nc_cd_csr_pkg.sv
rtl/nc_cd_fft_stage.sv
rtl/nc_cd_fft.sv
rtl/nc_cd_frame.sv
rtl/nc_cd_coef_bin.sv
rtl/nc_cd_coef.sv
rtl/nc_cd_out.sv
rtl/nc_cd_csr.sv
rtl/nc_cd_top.sv
