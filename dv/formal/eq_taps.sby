[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 44

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D NC_LANES=8 nc_eq_pkg.sv nc_eq_taps.sv nc_eq_taps_formal.sv --top nc_eq_taps
prep -top nc_eq_taps
# Case tables that become ROMs would start from free contents in the induction
# step, so they are mapped to logic.
memory_map -rom-only
# Covers depend on control only, so the cover task drops the datapath that only
# the assertions and unit outputs observe.
cover: chformal -assert -remove
cover: delete -port nc_eq_taps/o_taps nc_eq_taps/o_snapshot nc_eq_taps/o_acc_sat
cover: opt_clean

[files]
../../rtl/nc_eq_pkg.sv
../../rtl/nc_eq_taps.sv
nc_eq_taps_formal.sv
