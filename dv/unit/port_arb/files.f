+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/common/ckb_fifo.sv
rtl/common/ckb_skid.sv
rtl/top/ckb_port_arb_wrr.sv
rtl/top/ckb_port_arb.sv
dv/unit/port_arb/tb_port_arb.sv
