// Rebuild factor mask of mutant m67

module m67_mask
  import vol_pkg::*;
  import vol_trellis_pkg::*;
(
    input vol_tab_dest_e dest_i,
    input logic [2:0] nt_i,
    input logic [TabIndexW-1:0] index_i,
    input logic [1:0][5:0][1:0][LW-1:0] fac_i,
    output logic [1:0][5:0][1:0][LW-1:0] fac_o
);

  // Clear the rebuild factors of a trellis step that marks no rebuild
  always_comb begin
    vol_tr_step_t info;
    fac_o = fac_i;
    if (dest_i == TabDrive) begin
      for (int half = 0; half < 2; half++) begin
        info = step_info(nt_i, {index_i, 1'(half)});
        for (int part = 2; part < TrParts; part++) begin
          if (!info.out_rebuild[part]) begin
            fac_o[half][part+2] = '0;
          end
        end
      end
    end
  end

endmodule

bind vol_llr_cost_table m67_mask u_m67_mask (
    .dest_i(hold_q.way.dest),
    .nt_i(hold_q.nt),
    .index_i(line_index_q),
    .fac_i(line_fac),
    .fac_o()
);
