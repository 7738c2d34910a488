`verilator_config

// The package holds constants for both variants, the register header and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/ckb_pkg.sv"

// The synchronizer's last stage is the synchronous flop that drives every asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ckb_rst_sync.sv"

// The home node's packages hold constants for every unit, the register header and the testbench.
lint_off -rule UNUSEDPARAM -file "*rtl/hn/ckb_hn_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/hn/ckb_hn_regs_pkg.sv"
