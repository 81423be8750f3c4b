// Equalizer amplitude loop

module zr_err_amp (
    clk,
    rst_n,
    amp_q,
    amp_q_sq,
    amp_vld,
    amp_restart,
    amp_shift,
    amp_target,
    amp_offset
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer Q_W = 16;
  localparam integer Q_SQ_W = 2 * Q_W;
  localparam integer LOG2_U = (ZR_UPD_LANES >= 8) ? 3 : (ZR_UPD_LANES >= 4) ? 2 : 1;
  localparam integer SUM_W = Q_W + 3;
  localparam integer SUM_SQ_W = Q_SQ_W + 3;
  localparam integer M2_W = Q_W + 8;
  localparam integer M2_TOP_W = M2_W - 8;
  localparam integer ERR_W = SUM_SQ_W + 3;
  localparam integer ACC_W = 40;
  localparam integer STEP_W = ERR_W + 20;
  localparam integer AVG_SHIFT = 4;
  localparam integer OFFSET_FRAC = 22;
  localparam integer OFFSET_W = ACC_W - OFFSET_FRAC;
  localparam signed [STEP_W-1:0] ACC_MAX = {{(STEP_W - ACC_W + 1) {1'b0}}, {(ACC_W - 1) {1'b1}}};
  localparam signed [STEP_W-1:0] ACC_MIN = {{(STEP_W - ACC_W + 1) {1'b1}}, {(ACC_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [ZR_UPD_LANES*Q_W-1:0] amp_q;
  input wire [ZR_UPD_LANES*Q_SQ_W-1:0] amp_q_sq;
  input wire amp_vld;
  input wire amp_restart;
  input wire [ZR_AMP_SHIFT_W-1:0] amp_shift;
  input wire [ZR_AMP_TGT_W-1:0] amp_target;
  output wire [OFFSET_W-1:0] amp_offset;

  // Beat control of stages 4 and 5
  reg                             s4_vld;
  reg                             s4_restart;
  reg        [ZR_AMP_SHIFT_W-1:0] s4_shift;
  reg        [  ZR_AMP_TGT_W-1:0] s4_target;
  reg                             s5_vld;
  reg                             s5_restart;
  reg        [ZR_AMP_SHIFT_W-1:0] s5_shift;

  // Moments and loop state
  reg        [         SUM_W-1:0] s4_sum;
  reg        [      SUM_SQ_W-1:0] s4_sum_sq;
  reg        [          M2_W-1:0] m2;
  reg        [    2*M2_TOP_W-1:0] m2_sq;
  reg signed [         ERR_W-1:0] s5_err;
  reg signed [         ACC_W-1:0] alpha;

  // Sum the slot moments
  reg        [         SUM_W-1:0] sum;
  reg        [      SUM_SQ_W-1:0] sum_sq;
  integer                         slot;

  always @* begin
    sum    = {SUM_W{1'b0}};
    sum_sq = {SUM_SQ_W{1'b0}};
    for (slot = 0; slot < ZR_UPD_LANES; slot = slot + 1) begin
      sum    = sum + {{(SUM_W - Q_W) {1'b0}}, amp_q[Q_W*slot+:Q_W]};
      sum_sq = sum_sq + {{(SUM_SQ_W - Q_SQ_W) {1'b0}}, amp_q_sq[Q_SQ_W*slot+:Q_SQ_W]};
    end
  end

  // Average the power
  // The top bits of the mean and the step are zero or sign by range.
  // verilator lint_off UNUSEDSIGNAL
  wire [M2_W+8-1:0] mean_wide = {{(M2_W - SUM_W) {1'b0}}, s4_sum, 8'd0} >> LOG2_U;
  wire [M2_W-1:0] mean = mean_wide[M2_W-1:0];
  wire signed [M2_W:0] m2_diff = $signed({1'b0, mean}) - $signed({1'b0, m2});
  wire signed [M2_W:0] m2_step = m2_diff >>> AVG_SHIFT;
  // verilator lint_on UNUSEDSIGNAL
  wire [M2_W-1:0] m2_avg = m2 + m2_step[M2_W-1:0];
  wire [M2_TOP_W-1:0] m2_top = m2[M2_W-1:8];

  // Compare the fourth-order moment with the target
  wire signed [ERR_W-1:0] target = $signed({{(ERR_W - ZR_AMP_TGT_W - 6) {1'b0}}, s4_target, 6'd0});
  wire signed [ERR_W-1:0] twice_sq = $signed({{(ERR_W - 2 * M2_TOP_W - 1) {1'b0}}, m2_sq, 1'b0});
  wire [SUM_SQ_W-1:0] mean_sq = s4_sum_sq >> LOG2_U;
  wire signed [ERR_W-1:0] moment = $signed({{(ERR_W - SUM_SQ_W) {1'b0}}, mean_sq});
  wire signed [ERR_W-1:0] amp_err = target - twice_sq + moment;

  // Integrate with saturation
  wire [4:0] err_shift = 5'd20 - {1'b0, s5_shift};
  wire signed [STEP_W-1:0] err_wide = {{(STEP_W - ERR_W) {s5_err[ERR_W-1]}}, s5_err};
  wire signed [STEP_W-1:0] alpha_wide = {{(STEP_W - ACC_W) {alpha[ACC_W-1]}}, alpha};
  wire signed [STEP_W-1:0] alpha_sum = alpha_wide + (err_wide <<< err_shift);
  wire signed [         ACC_W-1:0] alpha_sat = (alpha_sum > ACC_MAX) ? ACC_MAX[ACC_W-1:0] :
      (alpha_sum < ACC_MIN) ? ACC_MIN[ACC_W-1:0] : alpha_sum[ACC_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_vld     <= 1'b0;
      s4_restart <= 1'b0;
      s4_shift   <= {ZR_AMP_SHIFT_W{1'b0}};
      s4_target  <= {ZR_AMP_TGT_W{1'b0}};
      s4_sum     <= {SUM_W{1'b0}};
      s4_sum_sq  <= {SUM_SQ_W{1'b0}};
      s5_vld     <= 1'b0;
      s5_restart <= 1'b0;
      s5_shift   <= {ZR_AMP_SHIFT_W{1'b0}};
      s5_err     <= {ERR_W{1'b0}};
      m2         <= {M2_W{1'b0}};
      m2_sq      <= {(2 * M2_TOP_W) {1'b0}};
      alpha      <= {ACC_W{1'b0}};
    end else begin
      s4_vld     <= amp_vld;
      s4_restart <= amp_restart;
      s4_shift   <= amp_shift;
      s4_target  <= amp_target;
      s4_sum     <= sum;
      s4_sum_sq  <= sum_sq;
      s5_vld     <= s4_vld;
      s5_restart <= s4_restart;
      s5_shift   <= s4_shift;
      s5_err     <= amp_err;
      m2_sq      <= m2_top * m2_top;

      // Restart the average on a ladder restart
      if (s4_vld) begin
        m2 <= s4_restart ? mean : m2_avg;
      end

      // Clear the offset on a restart and while the loop is off
      if (s5_vld) begin
        alpha <= (s5_restart || s5_shift == {ZR_AMP_SHIFT_W{1'b0}}) ? {ACC_W{1'b0}} : alpha_sat;
      end
    end
  end

  assign amp_offset = alpha[ACC_W-1:OFFSET_FRAC];

endmodule
