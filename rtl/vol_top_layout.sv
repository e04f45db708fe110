// Reduced-lane top level for the layout run

module vol_top_layout
  import vol_pkg::*;
(
    input  logic         clk_i,
    input  logic         rst_ni,
    input  vol_apb_req_t apb_req_i,
    output vol_apb_rsp_t apb_rsp_o,
    output vol_axi_req_t axi_req_o,
    input  vol_axi_rsp_t axi_rsp_i,
    output logic         irq_o
);

  vol_top #(
      .Cfg(VolCfgLayout)
  ) u_top (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .apb_req_i(apb_req_i),
      .apb_rsp_o(apb_rsp_o),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .irq_o    (irq_o)
  );

endmodule
