[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 52

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D NC_LANES=8 nc_eq_pkg.sv nc_eq_csr_pkg.sv nc_eq_csr.sv nc_eq_csr_formal.sv --top nc_eq_csr
prep -top nc_eq_csr
# Case tables that become ROMs would start from free contents in the induction
# step, so they are mapped to logic.
memory_map -rom-only
# Covers depend on control only, so the cover task drops the datapath that only
# the assertions and unit outputs observe.
cover: chformal -assert -remove
cover: delete -port nc_eq_csr/o_banks nc_eq_csr/o_staged nc_eq_csr/o_cmd_valid nc_eq_csr/o_cmd nc_eq_csr/o_freq_wr nc_eq_csr/o_freq_wr_data nc_eq_csr/o_epm_clear
cover: opt_clean

[files]
../../rtl/nc_eq_pkg.sv
../../rtl/nc_eq_csr_pkg.sv
../../rtl/nc_eq_csr.sv
nc_eq_csr_formal.sv
