// Scale lanes of the whitening factorization

module vol_ingest_whiten_scale
  import vol_pkg::*;
#(
    parameter int unsigned Lanes = MaxAnt,
    parameter int unsigned OpW = 33,
    parameter int unsigned ShiftW = 7,
    parameter type dst_t = logic,
    localparam int unsigned MulYW = 18,  // unsigned factor with a zero sign bit
    localparam int unsigned RoundW = OpW + MulYW + 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Lanes-1:0] issue_i,
    input logic signed [Lanes-1:0][1:0][OpW-1:0] x_i,
    input logic [Lanes-1:0][IsqW-1:0] y_i,
    input logic signed [Lanes-1:0][ShiftW-1:0] shift_i,
    input dst_t [Lanes-1:0] dst_i,
    output logic [Lanes-1:0] valid_o,
    output dst_t [Lanes-1:0] dst_o,
    output logic signed [Lanes-1:0][1:0][RoundW-1:0] value_o
);

  localparam int unsigned ScaleProdW = OpW + MulYW;

  typedef logic signed [1:0][OpW-1:0] op_t;

  function automatic logic signed [RoundW-1:0] round_shift(logic signed [ScaleProdW-1:0] value,
                                                           logic signed [ShiftW-1:0] shift);
    logic signed [RoundW-1:0] wide;
    wide = RoundW'(value);
    if (shift <= 0) begin
      return wide <<< (-shift);
    end
    return (wide + (RoundW'(1) <<< (shift - 1))) >>> shift;
  endfunction

  logic [Lanes-1:0] scale_valid_q;
  op_t [Lanes-1:0] scale_x_q;
  logic [Lanes-1:0][IsqW-1:0] scale_y_q;
  logic [Lanes-1:0][2:0] scale_pipe_q;
  logic signed [Lanes-1:0][2:0][ShiftW-1:0] scale_shift_q;
  dst_t [Lanes-1:0][3:0] scale_dst_q;
  logic signed [Lanes-1:0][1:0][RoundW-1:0] scale_round_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= '0;
      scale_pipe_q  <= '0;
    end else begin
      scale_valid_q <= issue_i;
      for (int t = 0; t < Lanes; t++) begin
        scale_pipe_q[t] <= {scale_pipe_q[t][1:0], scale_valid_q[t]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scale_x_q <= x_i;
    scale_y_q <= y_i;
    for (int t = 0; t < Lanes; t++) begin
      scale_shift_q[t] <= {scale_shift_q[t][1:0], shift_i[t]};
      scale_dst_q[t]   <= {scale_dst_q[t][2:0], dst_i[t]};
    end
  end

  for (genvar t = 0; t < Lanes; t++) begin : g_scale
    for (genvar part = 0; part < 2; part++) begin : g_part
      logic signed [ScaleProdW-1:0] product;

      vol_ingest_mul #(
          .AW(OpW),
          .BW(MulYW)
      ) u_mul (
          .clk_i(clk_i),
          .a_i  (scale_x_q[t][part]),
          .b_i  ({1'b0, scale_y_q[t]}),
          .p_o  (product)
      );

      always_ff @(posedge clk_i) begin
        scale_round_q[t][part] <= round_shift(product, scale_shift_q[t][2]);
      end
    end
  end

  for (genvar t = 0; t < Lanes; t++) begin : g_out
    assign valid_o[t] = scale_pipe_q[t][2];
    assign dst_o[t]   = scale_dst_q[t][3];
  end

  assign value_o = scale_round_q;

endmodule
