rtl/vol_pkg.sv
rtl/vol_ram_sp.sv
rtl/vol_ram_1r1w.sv
rtl/vol_trellis_pkg.sv
dv/unit/common/tb_back_pkg.sv
rtl/vol_trellis_lane.sv
rtl/vol_trellis_lanes.sv
rtl/vol_trellis_sel_merge.sv
rtl/vol_trellis_select.sv
rtl/vol_trellis_last.sv
rtl/vol_trellis_mac.sv
rtl/vol_trellis_drive_store.sv
rtl/vol_trellis_drive_pass.sv
rtl/vol_trellis_drive.sv
rtl/vol_trellis_out.sv
rtl/vol_trellis_search.sv
rtl/vol_trellis_array.sv
rtl/vol_trellis.sv
rtl/vol_sweep.sv
dv/formal/vol_sweep_props.sv
dv/unit/lanes/tb_lanes.sv
