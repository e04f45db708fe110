// Last-depth reduction at 64 lanes

module m34_top
  import vol_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic in_valid_i,
    input vol_last_head_t in_head_i,
    input vol_mod_e [VolCfgLayout.lanes/16-1:0] in_mod_i,
    input logic [VolCfgLayout.lanes-1:0][FinalW-1:0] in_metric_i,
    input logic [VolCfgLayout.lanes-1:0] in_absent_i,
    output logic out_valid_o,
    output logic [MaxPoints/8-1:0] out_take_o,
    output logic [MaxPoints-1:0][FinalW-1:0] out_grid_o,
    output logic [7:0] out_recover_o
);

  vol_trellis_last #(
      .Cfg(VolCfgLayout),
      .meta_t(logic)
  ) u_last (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(in_valid_i),
      .in_head_i(in_head_i),
      .in_mod_i(in_mod_i),
      .in_meta_i(1'b0),
      .in_metric_i(in_metric_i),
      .in_absent_i(in_absent_i),
      .out_valid_o(out_valid_o),
      .out_take_o(out_take_o),
      .out_meta_o(),
      .out_grid_o(out_grid_o),
      .out_recover_o(out_recover_o)
  );

endmodule
