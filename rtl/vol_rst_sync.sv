// Reset release synchronizer

module vol_rst_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  // Keep the last stage apart from the others, so that the released reset
  // drives resets alone and lint can tell its synchronous uses
  logic [Stages-2:0] stage_q;
  logic release_q;

  // Assert at once, release after Stages edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q   <= '0;
      release_q <= 1'b0;
    end else begin
      stage_q   <= (Stages - 1)'({stage_q, 1'b1});
      release_q <= stage_q[Stages-2];
    end
  end

  assign rst_no = release_q;

`ifndef SYNTHESIS
  if (Stages < 2) begin : gen_bad_stages
    $error("vol_rst_sync: at least two stages are needed");
  end
`endif

endmodule
