+incdir+rtl/include
-f rtl/mlg_cmp.f
