+incdir+rtl
rtl/vol_pkg.sv
rtl/vol_ram_sp.sv
rtl/vol_ram_1r1w.sv
rtl/vol_isq.sv
rtl/vol_split_product.sv
rtl/vol_gram_prep.sv
rtl/vol_gram_mf.sv
rtl/vol_gram.sv
rtl/vol_chol_const.sv
rtl/vol_chol_issue.sv
rtl/vol_chol_row.sv
rtl/vol_chol_schur.sv
rtl/vol_chol_ring.sv
rtl/vol_chol_post.sv
rtl/vol_chol.sv
dv/unit/chol/tb_chol.sv
