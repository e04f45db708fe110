// Event counters and job monitor

module vol_mon
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_valid_i,
    input vol_job_start_t job_start_i,
    input logic job_end_valid_i,
    input vol_job_end_t job_end_i,
    input logic [JobSeqW-1:0] rec_jseq_i,
    output vol_status_rec_t rec_o,
    input logic clip_valid_i,
    input logic [JobSeqW-1:0] clip_jseq_i,
    input logic clamp_valid_i,
    input logic [JobSeqW-1:0] clamp_jseq_i,
    input logic whiten_valid_i,
    input logic [JobSeqW-1:0] whiten_jseq_i,
    input logic floor_valid_i,
    input logic [JobSeqW-1:0] floor_jseq_i,
    input logic [2:0] floor_count_i,
    input logic [PivotW-1:0] pivot_min_i,
    input logic erase_valid_i,
    input logic [JobSeqW-1:0] erase_jseq_i,
    input logic [2:0] erase_count_i,
    input logic recover_valid_i,
    input logic [JobSeqW-1:0] recover_jseq_i,
    input logic [2:0] recover_count_i,
    input logic [7:0] cnt_clear_i,
    output logic [7:0][31:0] cnt_o
);

endmodule
