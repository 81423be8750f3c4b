// Front-end Gram-Schmidt sample path, one sample

module zr_fe_gs_scale (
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

  localparam integer COEF_FRAC = ZR_GAIN_FRAC;
  localparam integer CROSS_W = 18;
  localparam integer PI_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer PA_W = ZR_SMP_W + CROSS_W;
  localparam integer PQ_W = PA_W + 1;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));

  input wire clk;
  input wire [ZR_SMP_W-1:0] scale_a_s7;
  input wire [ZR_SMP_W-1:0] scale_b_s7;
  input wire scale_sel_s7;
  input wire [ZR_GAIN_W-1:0] scale_gi;
  input wire [ZR_GAIN_W-1:0] scale_gq;
  input wire [CROSS_W-1:0] scale_cross;
  output reg [ZR_SMP_W-1:0] scale_i_s9;
  output reg [ZR_SMP_W-1:0] scale_q_s9;
  output reg [ZR_SMP_W-1:0] scale_yi_s9;
  output reg [ZR_SMP_W-1:0] scale_yq_s9;

  reg signed [PI_W-1:0] pi_s8;
  reg signed [PI_W-1:0] pqb_s8;
  reg signed [PA_W-1:0] pqa_s8;
  reg signed [ZR_SMP_W-1:0] a_s8;
  reg signed [ZR_SMP_W-1:0] b_s8;
  reg sel_s8;

  reg signed [PQ_W-1:0] pq_diff;
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PQ_W-1:0] pq_half;
  reg signed [PI_W-1:0] pi_half;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [PQ_W-COEF_FRAC-1:0] yq_round;
  reg signed [PI_W-COEF_FRAC-1:0] yi_round;
  reg signed [ZR_SMP_W-1:0] yi_next;
  reg signed [ZR_SMP_W-1:0] yq_next;


  // multiply by the coefficients in use
  always @(posedge clk) begin
    pi_s8  <= $signed({1'b0, scale_gi}) * $signed(scale_a_s7);
    pqb_s8 <= $signed({1'b0, scale_gq}) * $signed(scale_b_s7);
    pqa_s8 <= $signed(scale_cross) * $signed(scale_a_s7);
    a_s8   <= scale_a_s7;
    b_s8   <= scale_b_s7;
    sel_s8 <= scale_sel_s7;
  end

  // round and saturate both outputs
  always @* begin
    pi_half  = pi_s8 + $signed({{(PI_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
    yi_round = pi_half[PI_W-1:COEF_FRAC];
    if (yi_round > $signed(SMP_MAX[PI_W-COEF_FRAC-1:0])) begin
      yi_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if (yi_round < $signed(SMP_MIN[PI_W-COEF_FRAC-1:0])) begin
      yi_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      yi_next = yi_round[ZR_SMP_W-1:0];
    end

    pq_diff = {{(PQ_W - PI_W) {pqb_s8[PI_W-1]}}, pqb_s8}
        - {{(PQ_W - PA_W) {pqa_s8[PA_W-1]}}, pqa_s8};
    pq_half = pq_diff + $signed({{(PQ_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
    yq_round = pq_half[PQ_W-1:COEF_FRAC];
    if (yq_round > $signed(SMP_MAX[PQ_W-COEF_FRAC-1:0])) begin
      yq_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if (yq_round < $signed(SMP_MIN[PQ_W-COEF_FRAC-1:0])) begin
      yq_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      yq_next = yq_round[ZR_SMP_W-1:0];
    end
  end

  // select the output
  always @(posedge clk) begin
    scale_yi_s9 <= yi_next;
    scale_yq_s9 <= yq_next;
    scale_i_s9  <= sel_s8 ? yi_next : a_s8;
    scale_q_s9  <= sel_s8 ? yq_next : b_s8;
  end

endmodule
