+define+CHV_REDUCED
-f rtl/chv_large.f
