-GRTR_INPUTS=2
-GRTR_OUTPUTS=1
-GRTR_RING_ADDR_W=8
-f rtl/mlg_rtr.f
