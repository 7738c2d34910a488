+incdir+rtl/common
rtl/pkg/ckb_pkg.sv
-f rtl/macro_models.f
