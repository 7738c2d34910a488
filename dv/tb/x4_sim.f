-f rtl/ckb_iob_x4.f
-f rtl/macro_models.f
dv/tb/tb_x4_port.sv
dv/formal/ckb_wr_props.sv
