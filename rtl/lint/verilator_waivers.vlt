`verilator_config
// Unused one-hot or index outputs of the common pick and arbiter pieces are left open on purpose.
lint_off -rule PINCONNECTEMPTY
// The configuration limits in the package size testbench and checker tables, not RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/mkc_pkg.sv" -match "*MAX_TRACKERS*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/mkc_fabric_pkg.sv" -match "*MAX_SLICES*"
// The home node does not use the chunk count or line size that the bridge takes from the shared package.
lint_off -rule UNUSEDPARAM -file "*rtl/common/mkc_fabric_pkg.sv" -match "*LINE_BYTES*"
lint_off -rule UNUSEDPARAM -file "*rtl/common/mkc_fabric_pkg.sv" -match "*CHUNKS*"
