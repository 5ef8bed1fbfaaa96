[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
# The unit's named properties are not read by the formal front end, so the
# unit is read without its assertions and the harness on its own.
read_slang -D FORMAL -D NC_LANES=8 --ignore-assertions nc_pkg.sv nc_cordic.sv
read_slang -D FORMAL -D NC_LANES=8 nc_pkg.sv nc_cordic_formal.sv --top nc_cordic_formal
prep -top nc_cordic_formal

[files]
../../rtl/nc_pkg.sv
../../rtl/nc_cordic.sv
nc_cordic_formal.sv
