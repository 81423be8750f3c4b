// Front-end dual path, Gram-Schmidt of one slot

module zr_fe_dual_gs (
    clk,
    slot_in_s7,
    slot_in_s8,
    slot_gs_en,
    slot_gi_s7,
    slot_gq_s7,
    slot_cross_s7,
    slot_a_s7,
    slot_b_s7,
    slot_i_s9,
    slot_q_s9
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer COEF_FRAC = 14;
  localparam integer CROSS_W = 18;
  localparam integer PI_W = ZR_SMP_W + ZR_GAIN_W + 1;
  localparam integer PA_W = ZR_SMP_W + CROSS_W;
  localparam integer PQ_W = PA_W + 1;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));

  input wire clk;
  input wire slot_in_s7;
  input wire slot_in_s8;
  input wire slot_gs_en;
  input wire [ZR_GAIN_W-1:0] slot_gi_s7;
  input wire [ZR_GAIN_W-1:0] slot_gq_s7;
  input wire [CROSS_W-1:0] slot_cross_s7;
  input wire [ZR_SMP_W-1:0] slot_a_s7;
  input wire [ZR_SMP_W-1:0] slot_b_s7;
  output wire [ZR_SMP_W-1:0] slot_i_s9;
  output wire [ZR_SMP_W-1:0] slot_q_s9;

  reg gs_en_s8;
  reg signed [PI_W-1:0] pi_s8;
  reg signed [PI_W-1:0] pqb_s8;
  reg signed [PA_W-1:0] pqa_s8;
  reg signed [ZR_SMP_W-1:0] a_s8;
  reg signed [ZR_SMP_W-1:0] b_s8;
  reg signed [ZR_SMP_W-1:0] i_s9;
  reg signed [ZR_SMP_W-1:0] q_s9;
  // The bits below the rounding point are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [PI_W-1:0] pi_half;
  reg signed [PQ_W-1:0] pq_half;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [ZR_SMP_W-1:0] i_next;
  reg signed [ZR_SMP_W-1:0] q_next;

  wire signed [ZR_SMP_W-1:0] a = slot_a_s7;
  wire signed [ZR_SMP_W-1:0] b = slot_b_s7;
  wire signed [CROSS_W-1:0] cross_term = slot_cross_s7;

  // multiply when the slot's beat passes
  always @(posedge clk) begin
    if (slot_in_s7) begin
      pi_s8 <= $signed({1'b0, slot_gi_s7}) * a;
      pqb_s8 <= $signed({1'b0, slot_gq_s7}) * b;
      pqa_s8 <= cross_term * a;
      a_s8 <= a;
      b_s8 <= b;
      gs_en_s8 <= slot_gs_en;
    end
  end

  // round, saturate and select
  always @* begin
    pi_half = pi_s8 + $signed({{(PI_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
    if ($signed(pi_half[PI_W-1:COEF_FRAC]) > $signed(SMP_MAX[PI_W-COEF_FRAC-1:0])) begin
      i_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if ($signed(pi_half[PI_W-1:COEF_FRAC]) < $signed(SMP_MIN[PI_W-COEF_FRAC-1:0])) begin
      i_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      i_next = pi_half[COEF_FRAC+:ZR_SMP_W];
    end
    pq_half = {{(PQ_W - PI_W) {pqb_s8[PI_W-1]}}, pqb_s8}
        - {{(PQ_W - PA_W) {pqa_s8[PA_W-1]}}, pqa_s8}
        + $signed({{(PQ_W - COEF_FRAC) {1'b0}}, 1'b1, {(COEF_FRAC - 1) {1'b0}}});
    if ($signed(pq_half[PQ_W-1:COEF_FRAC]) > $signed(SMP_MAX[PQ_W-COEF_FRAC-1:0])) begin
      q_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if ($signed(pq_half[PQ_W-1:COEF_FRAC]) < $signed(SMP_MIN[PQ_W-COEF_FRAC-1:0])) begin
      q_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      q_next = pq_half[COEF_FRAC+:ZR_SMP_W];
    end
  end

  // write the slot once, as its beat leaves, and hold it until the next commit
  always @(posedge clk) begin
    if (slot_in_s8) begin
      i_s9 <= gs_en_s8 ? i_next : a_s8;
      q_s9 <= gs_en_s8 ? q_next : b_s8;
    end
  end

  assign slot_i_s9 = i_s9;
  assign slot_q_s9 = q_s9;

endmodule
