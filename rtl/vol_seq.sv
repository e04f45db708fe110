// Job and group sequencer

module vol_seq
  import vol_pkg::*;
#(
    parameter vol_cfg_t Cfg = VolCfgDefault
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_valid_i,
    output logic job_ready_o,
    input vol_job_t job_i,
    output logic [3:0] rd_valid_o,
    input logic [3:0] rd_ready_i,
    output vol_rd_cmd_t [3:0] rd_o,
    output logic wr_valid_o,
    input logic wr_ready_i,
    output vol_wr_cmd_t wr_o,
    input logic evt_valid_i,
    input vol_dma_evt_t evt_i,
    output logic prep_valid_o,
    input logic prep_ready_i,
    output vol_prep_cmd_t prep_o,
    output logic tok_valid_o,
    input logic tok_ready_i,
    output vol_re_tok_t tok_o,
    input logic release_valid_i,
    input logic release_half_i,
    output logic job_start_valid_o,
    output vol_job_start_t job_start_o,
    output logic job_end_valid_o,
    output vol_job_end_t job_end_o,
    output logic [JobSeqW-1:0] rec_jseq_o,
    input vol_status_rec_t rec_i,
    output logic busy_o
);

endmodule
