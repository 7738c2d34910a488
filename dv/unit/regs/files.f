+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/regs/ckb_regs.sv
rtl/ctrl/ckb_ctrl.sv
dv/unit/regs/regs_bench.sv
dv/unit/regs/tb_regs.sv
