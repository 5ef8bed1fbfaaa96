[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D NC_LANES=8 nc_cd_pkg.sv nc_cd_frame.sv nc_cd_frame_formal.sv --top nc_cd_frame
prep -top nc_cd_frame

[files]
../../rtl/nc_cd_pkg.sv
../../rtl/nc_cd_frame.sv
nc_cd_frame_formal.sv
