# Partitioned layout of vol_trellis

# Blocks of the top, left to right, each with its lower left corner in the
# top. The margin and the gap come from config.mk.
set partition_margin $::env(PARTITION_MARGIN)
set partition_gap $::env(PARTITION_GAP)
set partition_blocks {vol_trellis_search u_search vol_trellis_array u_array}

# Layer of the supply pins of each block, its top routing layer
set block_pin_layers {vol_trellis_search M7 vol_trellis_array M6}

# Supply straps of every grid, from the lower left corner of its core: layer,
# offset of the centre of the first strap, width and spacing of the pair, all
# at one pitch. The pins of
# layout_pins.tcl keep clear of them.
set strap_pitch 5.76
set strap_layers {
  M5 {0.300 0.120 0.072}
  M6 {0.513 0.288 0.096}
}
set strap_clearance 0.1

# Pin layers by edge, and the tracks between two pins
set pin_layers {left {M4 M6} right {M4 M6} top {M5} bottom {M5}}
set pin_track_step 2
