-f rtl/ckb_hn.f
-f rtl/macro_models.f
dv/formal/ckb_hn_lock_props.sv
dv/formal/ckb_hn_arb_props.sv
