-f rtl/ckb_iob_x1.f
-f rtl/macro_models.f
