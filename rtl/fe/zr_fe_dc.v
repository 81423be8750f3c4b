// Front-end DC loop, one lane

module zr_fe_dc (
    clk,
    rst_n,
    adc_lane,
    dc_en_s1,
    dc_shift_s4,
    vld_s5,
    dc_y_s2,
    dc_est_s1
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer ADC_BUS_W = ZR_SMPS * ZR_ADC_W;
  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer DIFF_W = ZR_SMP_W + 1;
  localparam integer GROUP_SUM_W = DIFF_W + 4;
  localparam integer ERR_SUM_W = DIFF_W + 7;
  localparam integer INC_W = ERR_SUM_W + 15;
  localparam integer ACC_W = 34;
  localparam integer ACC_FRAC = 22;
  localparam integer ACC_SUM_W = ACC_W + 2;
  localparam integer EST_W = ACC_W + 1 - ACC_FRAC;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));
  localparam integer ADC_SCALE_SHIFT = 3;
  localparam integer SUM_TERMS = ZR_SMPS;
  localparam integer SUM_TERM_W = DIFF_W;
  localparam integer BEAT_SUM_W = ERR_SUM_W;
  localparam integer SAT_ACC_W = ACC_W;
  localparam integer SAT_INC_W = INC_W;
  localparam integer SAT_SUM_W = ACC_SUM_W;

  `include "zr_sum_fn.vh"
  `include "zr_sat_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire [ADC_BUS_W-1:0] adc_lane;
  input wire [ZR_SMPS-1:0] dc_en_s1;
  input wire [ZR_DC_SHIFT_W-1:0] dc_shift_s4;
  input wire vld_s5;
  output wire [SMP_BUS_W-1:0] dc_y_s2;
  output wire [ZR_SMP_W-1:0] dc_est_s1;

  reg signed [ZR_SMP_W-1:0] x_s1[0:ZR_SMPS-1];
  reg [ZR_SMPS*DIFF_W-1:0] diff_s2;
  reg signed [ZR_SMP_W-1:0] y_s2[0:ZR_SMPS-1];
  reg [GROUPS*GROUP_SUM_W-1:0] group_s3;
  reg signed [ERR_SUM_W-1:0] err_s4;
  reg signed [INC_W-1:0] inc_s5;
  reg signed [ACC_W-1:0] acc_q;
  reg signed [ZR_SMP_W-1:0] est_q;

  reg signed [DIFF_W-1:0] diff_s1[0:ZR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] y_s1[0:ZR_SMPS-1];
  reg signed [EST_W-1:0] est_floor;
  reg signed [EST_W-1:0] est_round;
  reg signed [ZR_SMP_W-1:0] est_next;

  integer g;

  // convert to Q2.9
  always @(posedge clk) begin : convert_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      x_s1[s] <= {
        {(ZR_SMP_W - ZR_ADC_W - ADC_SCALE_SHIFT) {adc_lane[ZR_ADC_W*s+ZR_ADC_W-1]}},
        adc_lane[ZR_ADC_W*s+:ZR_ADC_W],
        {ADC_SCALE_SHIFT{1'b0}}
      };
    end
  end

  // subtract the estimate
  always @* begin : subtract_comb
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      diff_s1[s] = x_s1[s] - est_q;
      if (!dc_en_s1[s]) begin
        y_s1[s] = x_s1[s];
      end else if (diff_s1[s] > $signed(SMP_MAX[DIFF_W-1:0])) begin
        y_s1[s] = SMP_MAX[ZR_SMP_W-1:0];
      end else if (diff_s1[s] < $signed(SMP_MIN[DIFF_W-1:0])) begin
        y_s1[s] = SMP_MIN[ZR_SMP_W-1:0];
      end else begin
        y_s1[s] = diff_s1[s][ZR_SMP_W-1:0];
      end
    end
  end

  always @(posedge clk) begin : diff_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      diff_s2[DIFF_W*s+:DIFF_W] <= diff_s1[s];
      y_s2[s] <= y_s1[s];
    end
  end

  // sum the errors in groups
  always @(posedge clk) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_s3[GROUP_SUM_W*g+:GROUP_SUM_W] <= sum_group(diff_s2, g);
    end
  end

  // sum the beat error
  always @(posedge clk) begin
    err_s4 <= sum_beat(group_s3);
  end

  // scale by the loop shift
  always @(posedge clk) begin
    inc_s5 <= $signed({err_s4, 15'd0}) >>> dc_shift_s4;
  end

  // accumulate and saturate
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= {ACC_W{1'b0}};
    end else if (vld_s5) begin
      acc_q <= sat_add(acc_q, inc_s5);
    end
  end

  // round the estimate to the sample LSB
  always @* begin
    est_floor = {acc_q[ACC_W-1], acc_q[ACC_W-1:ACC_FRAC]};
    est_round = est_floor + {{(EST_W - 1) {1'b0}}, acc_q[ACC_FRAC-1]};
    if (est_round > $signed(SMP_MAX[EST_W-1:0])) begin
      est_next = SMP_MAX[ZR_SMP_W-1:0];
    end else if (est_round < $signed(SMP_MIN[EST_W-1:0])) begin
      est_next = SMP_MIN[ZR_SMP_W-1:0];
    end else begin
      est_next = est_round[ZR_SMP_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      est_q <= {ZR_SMP_W{1'b0}};
    end else begin
      est_q <= est_next;
    end
  end

  genvar k;
  generate
    for (k = 0; k < ZR_SMPS; k = k + 1) begin : g_out
      assign dc_y_s2[ZR_SMP_W*k+:ZR_SMP_W] = y_s2[k];
    end
  endgenerate

  assign dc_est_s1 = est_q;

endmodule
