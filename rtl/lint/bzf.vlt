`verilator_config
// Assertions use the reset in disable iff, which Verilator sees as a synchronous use.
lint_off -rule SYNCASYNCNET
// Both builds name their configuration package bzf_cfg_pkg, so the file name differs by build.
lint_off -rule DECLFILENAME -file "*/bzf_cfg_*_pkg.sv"
// The package holds the sizes of every unit, so each unit leaves most of them unused.
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/bzf_pkg.sv"
