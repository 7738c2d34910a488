+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
rtl/hn/ckb_hn_pkg.sv
rtl/common/ckb_ram_1rw.sv
rtl/common/macro/fakeram7_256x256.sv
rtl/common/macro/fakeram7_256x32.sv
rtl/hn/ckb_hn_sf_walk.sv
rtl/hn/ckb_hn_sf_lookup.sv
rtl/hn/ckb_hn_sf_update.sv
rtl/hn/ckb_hn_sf.sv
dv/unit/hn_sf/tb_hn_sf.sv
