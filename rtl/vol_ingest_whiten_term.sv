// Term lanes of the whitening factorization

module vol_ingest_whiten_term
  import vol_pkg::*;
#(
    parameter  int unsigned Lanes  = MaxAnt,
    parameter  int unsigned CountW = 6,
    parameter  int unsigned FacW   = 26,
    parameter  int unsigned InvW   = WhitenCoefW,
    localparam int unsigned TermW  = FacW + InvW - WhitenFrac + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic column_i,
    input logic [CountW-1:0] cyc_i,
    input logic [1:0] col_i,
    input logic signed [1:0][FacW-1:0] fac_i[MaxAnt][MaxAnt],
    input logic signed [1:0][InvW-1:0] inv_i[MaxAnt][MaxAnt],
    output logic [Lanes-1:0] valid_o,
    output logic signed [Lanes-1:0][1:0][TermW-1:0] sum_o
);

  localparam int unsigned TermProdW = FacW + InvW;

  logic [Lanes-1:0] term_issue;
  logic signed [Lanes-1:0][1:0][FacW-1:0] term_p;
  logic signed [Lanes-1:0][1:0][InvW-1:0] term_q;
  logic [Lanes-1:0] term_conj;

  // Pick the terms of column j: lanes t >= j sum L(t,k) conj(L(j,k)), lanes t < j sum L(j,k) V(k,t)
  always_comb begin
    term_issue = '0;
    term_p = '0;
    term_q = '0;
    term_conj = '0;
    if (column_i) begin
      for (int t = 0; t < Lanes; t++) begin
        if (t >= int'(col_i)) begin
          if (int'(cyc_i) < int'(col_i)) begin
            term_issue[t] = 1'b1;
            term_conj[t] = 1'b1;
            term_p[t] = fac_i[t][cyc_i[1:0]];
            for (int part = 0; part < 2; part++) begin
              term_q[t][part] = InvW'($signed(fac_i[col_i][cyc_i[1:0]][part]));
            end
          end
        end else if (int'(cyc_i) < int'(col_i) - t) begin
          term_issue[t] = 1'b1;
          term_p[t] = fac_i[col_i][2'(t)+cyc_i[1:0]];
          term_q[t] = inv_i[2'(t)+cyc_i[1:0]][t];
        end
      end
    end
  end

  logic [Lanes-1:0] term_valid_q;
  logic [Lanes-1:0] term_conj_q;
  logic signed [Lanes-1:0][1:0][FacW-1:0] term_p_q;
  logic signed [Lanes-1:0][1:0][InvW-1:0] term_q_q;
  logic [Lanes-1:0][2:0] term_pipe_q;
  logic [Lanes-1:0][1:0] term_conj_pipe_q;
  logic signed [Lanes-1:0][1:0][TermW-1:0] term_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_valid_q <= '0;
      term_pipe_q  <= '0;
    end else begin
      term_valid_q <= term_issue;
      for (int t = 0; t < Lanes; t++) begin
        term_pipe_q[t] <= {term_pipe_q[t][1:0], term_valid_q[t]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    term_p_q <= term_p;
    term_q_q <= term_q;
    term_conj_q <= term_conj;
    for (int t = 0; t < Lanes; t++) begin
      term_conj_pipe_q[t] <= {term_conj_pipe_q[t][0], term_conj_q[t]};
    end
  end

  for (genvar t = 0; t < Lanes; t++) begin : g_term
    logic signed [TermProdW-1:0] product[2][2];

    // Multiply each part of p by each part of q
    for (genvar p_part = 0; p_part < 2; p_part++) begin : g_p
      for (genvar q_part = 0; q_part < 2; q_part++) begin : g_q
        vol_ingest_mul #(
            .AW(FacW),
            .BW(InvW)
        ) u_mul (
            .clk_i(clk_i),
            .a_i  (term_p_q[t][p_part]),
            .b_i  (term_q_q[t][q_part]),
            .p_o  (product[p_part][q_part])
        );
      end
    end

    // Sum each part exactly and round it once
    always_ff @(posedge clk_i) begin
      logic signed [TermProdW:0] real_sum;
      logic signed [TermProdW:0] imag_sum;
      if (term_conj_pipe_q[t][1]) begin
        real_sum = (TermProdW + 1)'(product[0][0]) + (TermProdW + 1)'(product[1][1]);
        imag_sum = (TermProdW + 1)'(product[1][0]) - (TermProdW + 1)'(product[0][1]);
      end else begin
        real_sum = (TermProdW + 1)'(product[0][0]) - (TermProdW + 1)'(product[1][1]);
        imag_sum = (TermProdW + 1)'(product[0][1]) + (TermProdW + 1)'(product[1][0]);
      end
      term_sum_q[t][0] <= TermW'((real_sum + (TermProdW + 1)'(1 << (WhitenFrac - 1))) >>> WhitenFrac);
      term_sum_q[t][1] <= TermW'((imag_sum + (TermProdW + 1)'(1 << (WhitenFrac - 1))) >>> WhitenFrac);
    end
  end

  for (genvar t = 0; t < Lanes; t++) begin : g_out
    assign valid_o[t] = term_pipe_q[t][2];
  end

  assign sum_o = term_sum_q;

endmodule
