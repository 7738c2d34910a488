+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/ctrl/ckb_ctrl.sv
dv/unit/ctrl/tb_ctrl.sv
