`verilator_config

// Packages hold the widths and constants of several units, and a build of
// one unit or of 8 lanes reads only some of them.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The tag check of nc_metric looks back over all twelve stages, which costs
// little because the tag is eleven bits wide.
lint_off -rule TICKCOUNT -file "*/nc_metric.sv"

// The equalizer's register port serves every access alike, so its APB
// protection input is not read.
lint_off -rule UNUSEDSIGNAL -file "*/nc_eq_csr.sv" -match "*'i_pprot'*"

// The CD compensator's register port serves every access alike, so its APB
// protection input is not read.
lint_off -rule UNUSEDSIGNAL -file "*/nc_cd_csr.sv" -match "*'i_pprot'*"

// The CD compensator's transform is linted as a block of its own at full size,
// and the hierarchical build renames each parameter set of it (nc_cd_fft_0),
// which no longer matches its file name.
lint_off -rule DECLFILENAME -file "*/nc_cd_fft.sv" -match "*'nc_cd_fft_*"
