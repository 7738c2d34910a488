-f rtl/ckb_hn.f
-f rtl/macro_models.f
