`verilator_config
// The package holds constants for every unit, and a build uses a subset.
lint_off -rule UNUSEDPARAM -file "*rtl/common/sav_pkg.sv"
// The synchronizer output is the design's reset by intent, released on a clock edge.
lint_off -rule SYNCASYNCNET -file "*rtl/common/sav_rst_sync.sv"
