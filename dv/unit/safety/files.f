+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/safety/ckb_safety_wdog.sv
rtl/safety/ckb_safety.sv
dv/unit/safety/tb_safety.sv
