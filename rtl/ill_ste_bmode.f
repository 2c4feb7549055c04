-f rtl/ill_ste_core.f
rtl/ill_ste_bmode.v
