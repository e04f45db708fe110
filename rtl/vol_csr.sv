// Control and status registers

module vol_csr
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault,
    parameter type apb_req_t = vol_apb_req_t,
    parameter type apb_rsp_t = vol_apb_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output logic job_valid_o,
    input logic job_ready_i,
    output vol_job_t job_o,
    input logic job_end_valid_i,
    input vol_job_end_t job_end_i,
    input logic busy_i,
    output logic [7:0] cnt_clear_o,
    input logic [7:0][31:0] cnt_i,
    output logic irq_o
);

endmodule
