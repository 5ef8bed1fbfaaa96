rtl/nc_pkg.sv
rtl/nc_trig_pkg.sv
rtl/nc_ring_pkg.sv
rtl/nc_metric_pkg.sv
rtl/nc_csr_pkg.sv
rtl/nc_ram_1r1w.sv
rtl/nc_sym_fifo.sv
rtl/nc_cordic.sv
rtl/nc_polar.sv
rtl/nc_fot.sv
rtl/nc_metric_cell.sv
rtl/nc_metric_lane.sv
rtl/nc_metric_settings.sv
rtl/nc_metric.sv
rtl/nc_window_sum.sv
rtl/nc_argmin.sv
rtl/nc_window.sv
rtl/nc_unwrap_sum.sv
rtl/nc_unwrap_prefix.sv
rtl/nc_unwrap.sv
rtl/nc_rotator.sv
rtl/nc_slicer.sv
rtl/nc_diff_decoder.sv
rtl/nc_out.sv
rtl/nc_pol.sv
rtl/nc_apb_regs.sv
rtl/nc_commit.sv
rtl/nc_csr.sv
rtl/nc_top.sv
