// Sweep lane properties

module vol_sweep_props #(
    parameter int unsigned Lanes = 256,
    parameter int unsigned GroupLanes = 16,
    parameter int unsigned ReadCopies = 5,
    parameter int unsigned D2Copies = 21,
    parameter int unsigned MaxPasses = 1,
    parameter int unsigned PassW = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [D2Copies-1:0] d2_q,
    input logic start_pending,
    input logic [PassW-1:0] sel_pass,
    input logic last_lane_valid
);

  // Check that every lane of a pass finds its grid point, so the default of the pass map is
  // never read while the lane may be driven
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane_check
    localparam int unsigned Copy = ReadCopies + lane / GroupLanes;

    assert_on_grid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(d2_q[Copy] || start_pending) || g_lane[lane].on_grid)
    else $error("vol_sweep_props: lane %0d driven off the grid", lane);
  end

  // See the last lane driven in the last pass of each depth
  cover_last_pass_depth1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  last_lane_valid && !d2_q[0] && 32'(sel_pass) == MaxPasses - 1);
  cover_last_pass_depth2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  last_lane_valid && d2_q[0] && 32'(sel_pass) == MaxPasses - 1);

`ifndef VOL_FORMAL
  // Report how often the checks fired
  int unsigned passes_checked = 0;
  int unsigned last_lanes = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && (d2_q[0] || start_pending)) begin
      passes_checked <= passes_checked + 1;
    end
    if (rst_ni && last_lane_valid && 32'(sel_pass) == MaxPasses - 1) begin
      last_lanes <= last_lanes + 1;
    end
  end

  final $display("%m: %0d passes checked, %0d last lanes driven", passes_checked, last_lanes);
`endif

endmodule

bind vol_sweep vol_sweep_props #(
    .Lanes     (Lanes),
    .GroupLanes(GroupLanes),
    .ReadCopies(ReadCopies),
    .D2Copies  (D2Copies),
    .MaxPasses (MaxPasses),
    .PassW     (PassW)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .d2_q           (d2_q),
    .start_pending  (start_pending),
    .sel_pass       (sel_pass),
    .last_lane_valid(lane_o[Lanes-1].valid)
);
