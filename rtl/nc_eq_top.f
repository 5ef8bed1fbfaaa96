rtl/nc_pkg.sv
rtl/nc_trig_pkg.sv
rtl/nc_eq_pkg.sv
rtl/nc_ram_1r1w.sv
rtl/nc_eq_fir_lane.sv
rtl/nc_eq_fir.sv
rtl/nc_eq_freq.sv
rtl/nc_eq_search_slice.sv
rtl/nc_eq_search_derotate.sv
rtl/nc_eq_search_metric.sv
rtl/nc_eq_search_window.sv
rtl/nc_eq_search_argmin.sv
rtl/nc_eq_search_decide.sv
rtl/nc_eq_search.sv
rtl/nc_eq_err.sv
rtl/nc_eq_grad.sv
rtl/nc_eq_taps.sv
rtl/nc_eq_csr_pkg.sv
rtl/nc_eq_csr.sv
rtl/nc_eq_top.sv
