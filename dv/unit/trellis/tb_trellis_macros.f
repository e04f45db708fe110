-f rtl/macros/vol_macros.f
dv/unit/common/tb_back_pkg.sv
dv/unit/trellis/tb_trellis.sv
