rtl/vol_pkg.sv
rtl/vol_trellis_lane.sv
rtl/vol_trellis_lanes.sv
rtl/vol_trellis.sv
rtl/vol_sweep.sv
dv/unit/lanes/tb_lanes.sv
