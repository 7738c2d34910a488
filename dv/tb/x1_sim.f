-f rtl/ckb_iob_x1.f
-f rtl/macro_models.f
dv/formal/ckb_wr_props.sv
