// Front-end Gram-Schmidt sample path, one group of samples

module zr_fe_gs_scale #(
    parameter integer SMPS = 8
) (
    clk,
    scale_a_s7,
    scale_b_s7,
    scale_sel_s7,
    scale_gi,
    scale_gq,
    scale_cross,
    scale_i_s9,
    scale_q_s9,
    scale_yi_s9,
    scale_yq_s9
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer BUS_W = SMPS * ZR_SMP_W;
  localparam integer COEF_FRAC = ZR_GAIN_FRAC;
  localparam integer CROSS_W = 18;
  localparam integer PI_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer PA_W = ZR_SMP_W + CROSS_W;
  localparam integer PQ_W = PA_W + 1;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));

  input wire clk;
  input wire [BUS_W-1:0] scale_a_s7;
  input wire [BUS_W-1:0] scale_b_s7;
  input wire [SMPS-1:0] scale_sel_s7;
  input wire [ZR_GAIN_W-1:0] scale_gi;
  input wire [ZR_GAIN_W-1:0] scale_gq;
  input wire [CROSS_W-1:0] scale_cross;
  output wire [BUS_W-1:0] scale_i_s9;
  output wire [BUS_W-1:0] scale_q_s9;
  output wire [BUS_W-1:0] scale_yi_s9;
  output wire [BUS_W-1:0] scale_yq_s9;

  reg signed [PI_W-1:0] pi_s8[0:SMPS-1];
  reg signed [PI_W-1:0] pqb_s8[0:SMPS-1];
  reg signed [PA_W-1:0] pqa_s8[0:SMPS-1];
  reg signed [ZR_SMP_W-1:0] a_s8[0:SMPS-1];
  reg signed [ZR_SMP_W-1:0] b_s8[0:SMPS-1];
  reg [SMPS-1:0] sel_s8;
  reg signed [ZR_SMP_W-1:0] yi_s9[0:SMPS-1];
  reg signed [ZR_SMP_W-1:0] yq_s9[0:SMPS-1];
  reg signed [ZR_SMP_W-1:0] out_i_s9[0:SMPS-1];
  reg signed [ZR_SMP_W-1:0] out_q_s9[0:SMPS-1];

  reg signed [PQ_W-1:0] pq_diff;
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PQ_W-1:0] pq_half;
  reg signed [PI_W-1:0] pi_half;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [PQ_W-COEF_FRAC-1:0] yq_round;
  reg signed [PI_W-COEF_FRAC-1:0] yi_round;
  reg signed [ZR_SMP_W-1:0] yi_next[0:SMPS-1];
  reg signed [ZR_SMP_W-1:0] yq_next[0:SMPS-1];


  // multiply by the coefficients in use
  always @(posedge clk) begin : multiply_seq
    integer s;
    for (s = 0; s < SMPS; s = s + 1) begin
      pi_s8[s]  <= $signed({1'b0, scale_gi}) * $signed(scale_a_s7[ZR_SMP_W*s+:ZR_SMP_W]);
      pqb_s8[s] <= $signed({1'b0, scale_gq}) * $signed(scale_b_s7[ZR_SMP_W*s+:ZR_SMP_W]);
      pqa_s8[s] <= $signed(scale_cross) * $signed(scale_a_s7[ZR_SMP_W*s+:ZR_SMP_W]);
      a_s8[s]   <= scale_a_s7[ZR_SMP_W*s+:ZR_SMP_W];
      b_s8[s]   <= scale_b_s7[ZR_SMP_W*s+:ZR_SMP_W];
    end
    sel_s8 <= scale_sel_s7;
  end

  // round and saturate both outputs
  always @* begin : round_comb
    integer s;
    for (s = 0; s < SMPS; s = s + 1) begin
      pi_half  = pi_s8[s] + $signed({{(PI_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
      yi_round = pi_half[PI_W-1:COEF_FRAC];
      if (yi_round > $signed(SMP_MAX[PI_W-COEF_FRAC-1:0])) begin
        yi_next[s] = SMP_MAX[ZR_SMP_W-1:0];
      end else if (yi_round < $signed(SMP_MIN[PI_W-COEF_FRAC-1:0])) begin
        yi_next[s] = SMP_MIN[ZR_SMP_W-1:0];
      end else begin
        yi_next[s] = yi_round[ZR_SMP_W-1:0];
      end

      pq_diff = {{(PQ_W - PI_W) {pqb_s8[s][PI_W-1]}}, pqb_s8[s]}
          - {{(PQ_W - PA_W) {pqa_s8[s][PA_W-1]}}, pqa_s8[s]};
      pq_half = pq_diff + $signed({{(PQ_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
      yq_round = pq_half[PQ_W-1:COEF_FRAC];
      if (yq_round > $signed(SMP_MAX[PQ_W-COEF_FRAC-1:0])) begin
        yq_next[s] = SMP_MAX[ZR_SMP_W-1:0];
      end else if (yq_round < $signed(SMP_MIN[PQ_W-COEF_FRAC-1:0])) begin
        yq_next[s] = SMP_MIN[ZR_SMP_W-1:0];
      end else begin
        yq_next[s] = yq_round[ZR_SMP_W-1:0];
      end
    end
  end

  // select the output of each sample
  always @(posedge clk) begin : select_seq
    integer s;
    for (s = 0; s < SMPS; s = s + 1) begin
      yi_s9[s] <= yi_next[s];
      yq_s9[s] <= yq_next[s];
      out_i_s9[s] <= sel_s8[s] ? yi_next[s] : a_s8[s];
      out_q_s9[s] <= sel_s8[s] ? yq_next[s] : b_s8[s];
    end
  end

  genvar k;
  generate
    for (k = 0; k < SMPS; k = k + 1) begin : g_out
      assign scale_i_s9[ZR_SMP_W*k+:ZR_SMP_W]  = out_i_s9[k];
      assign scale_q_s9[ZR_SMP_W*k+:ZR_SMP_W]  = out_q_s9[k];
      assign scale_yi_s9[ZR_SMP_W*k+:ZR_SMP_W] = yi_s9[k];
      assign scale_yq_s9[ZR_SMP_W*k+:ZR_SMP_W] = yq_s9[k];
    end
  endgenerate

endmodule
