[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D NC_LANES=8 nc_cd_pkg.sv nc_cd_csr_pkg.sv nc_cd_csr.sv nc_cd_csr_formal.sv --top nc_cd_csr
prep -top nc_cd_csr
# Case tables that become ROMs would start from free contents in the induction
# step, so they are mapped to logic.
memory_map -rom-only
# Covers depend on control only, so the cover task drops the banks, which only
# the assertions observe.
cover: chformal -assert -remove
cover: delete -port nc_cd_csr/o_banks
cover: opt_clean

[files]
../../rtl/nc_cd_pkg.sv
../../rtl/nc_cd_csr_pkg.sv
../../rtl/nc_cd_csr.sv
nc_cd_csr_formal.sv
