+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/hn/ckb_hn_pkg.sv
rtl/common/ckb_fifo.sv
rtl/hn/ckb_hn_lock.sv
dv/unit/hn_lock/tb_hn_lock.sv
dv/formal/ckb_hn_lock_props.sv
