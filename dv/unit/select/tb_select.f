+incdir+rtl
rtl/vol_pkg.sv
rtl/vol_trellis_sel_merge.sv
rtl/vol_trellis_select.sv
rtl/vol_trellis_last.sv
dv/unit/select/tb_select.sv
