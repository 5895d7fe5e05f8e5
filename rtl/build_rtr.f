-GRTR_INPUTS=4
-GRTR_OUTPUTS=2
-GRTR_RING_ADDR_W=9
-f rtl/mlg_rtr.f
