-f rtl/vol.f
dv/unit/trellis/tb_trellis.sv
