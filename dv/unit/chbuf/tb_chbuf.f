rtl/vol_pkg.sv
rtl/vol_ram_sp.sv
rtl/vol_chbuf.sv
dv/unit/chbuf/tb_chbuf.sv
dv/formal/vol_chbuf_props.sv
