+incdir+rtl
rtl/vol_pkg.sv
rtl/vol_isq.sv
rtl/vol_ingest_mul.sv
rtl/vol_ingest_whiten_term.sv
rtl/vol_ingest_whiten_scale.sv
rtl/vol_ingest_whiten.sv
rtl/vol_ingest_apply.sv
dv/unit/whiten/tb_whiten.sv
