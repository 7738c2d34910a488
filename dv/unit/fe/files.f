+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_skid.sv
rtl/fe/ckb_fe_pkg.sv
rtl/fe/ckb_fe_ax.sv
rtl/fe/ckb_fe_wgen.sv
rtl/fe/ckb_fe_wline.sv
rtl/fe/ckb_fe_rgen.sv
rtl/fe/ckb_fe_b.sv
rtl/fe/ckb_fe_r.sv
rtl/fe/ckb_fe.sv
dv/unit/fe/fe_bench.sv
dv/unit/fe/tb_fe.sv
