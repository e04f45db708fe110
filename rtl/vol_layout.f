-f rtl/vol.f
rtl/vol_top_layout.sv
