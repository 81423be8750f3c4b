// Fourth-power frequency estimator

module zr_foe_est (
    clk,
    rst_n,
    est_re,
    est_im,
    est_fmt,
    est_vld,
    est_restart,
    est_flush,
    est_clear,
    est_avg,
    est_alpha,
    est_en,
    est_freq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMPS = 2 * ZR_LANES;
  localparam integer POL_PAIRS = ZR_LANES - 1;
  localparam integer PAIRS = 2 * POL_PAIRS;
  localparam integer PROD_W = 2 * ZR_SMP_W;
  localparam integer POW_W = 16;
  localparam integer POW_PROD_W = 2 * POW_W;
  localparam integer TERM_W = 20;
  localparam integer SUM_W = 27;
  localparam integer GROUP = 4;
  localparam integer GROUPS_1 = (PAIRS + GROUP - 1) / GROUP;
  localparam integer GROUPS_2 = (GROUPS_1 + GROUP - 1) / GROUP;
  localparam integer AVG_MAX = (1 << ZR_FOE_AVG_W) - 1;
  localparam integer ACC_W = SUM_W + AVG_MAX;
  localparam integer CNT_W = AVG_MAX + 1;
  localparam integer ANGLE_W = 16;
  localparam integer FREQ_W = 32;
  localparam integer TAG_W = ZR_FOE_ALPHA_W + 1;
  localparam integer CTL_STAGES = 9;
  localparam integer SET_W = ZR_FOE_AVG_W + ZR_FOE_ALPHA_W + 1;
  localparam integer GEAR_MAX = (1 << ZR_FOE_ALPHA_W) - 1;
  localparam integer GEAR_CNT_W = GEAR_MAX;
  localparam signed [POW_PROD_W:0] SQ_HALF = 32;
  localparam signed [POW_PROD_W:0] POW_HALF = 2048;
  localparam signed [POW_PROD_W:0] TERM_HALF = 512;
  localparam integer RING_W = PROD_W + 1;
  localparam signed [RING_W-1:0] RING_INNER_MAX = 98304;
  localparam signed [RING_W-1:0] RING_OUTER_MIN = 229376;

  input wire clk;
  input wire rst_n;
  input wire [SMPS*ZR_SMP_W-1:0] est_re;
  input wire [SMPS*ZR_SMP_W-1:0] est_im;
  input wire [SMPS-1:0] est_fmt;
  input wire est_vld;
  input wire est_restart;
  input wire est_flush;
  input wire est_clear;
  input wire [ZR_FOE_AVG_W-1:0] est_avg;
  input wire [ZR_FOE_ALPHA_W-1:0] est_alpha;
  input wire est_en;
  output wire [FREQ_W-1:0] est_freq;

  // saturate a rounded power to 16 bits
  function automatic signed [POW_W-1:0] sat_pow;
    input signed [POW_PROD_W:0] value;
    begin
      if (value > 33'sd32767) begin
        sat_pow = 16'sh7fff;
      end else if (value < -33'sd32768) begin
        sat_pow = 16'sh8000;
      end else begin
        sat_pow = value[POW_W-1:0];
      end
    end
  endfunction

  // first sample of pair r, which takes neighbouring lanes of one polarization
  function automatic integer pair_first;
    input integer pair;
    begin
      pair_first = (pair / POL_PAIRS) * ZR_LANES + pair % POL_PAIRS;
    end
  endfunction

  // saturate a rounded pair term to 20 bits
  function automatic signed [TERM_W-1:0] sat_term;
    input signed [POW_PROD_W:0] value;
    begin
      if (value > 33'sd524287) begin
        sat_term = 20'sh7ffff;
      end else if (value < -33'sd524288) begin
        sat_term = 20'sh80000;
      end else begin
        sat_term = value[TERM_W-1:0];
      end
    end
  endfunction

  reg signed [PROD_W-1:0] aa_q[0:SMPS-1];
  reg signed [PROD_W-1:0] bb_q[0:SMPS-1];
  reg signed [PROD_W-1:0] ab_q[0:SMPS-1];
  reg [SMPS-1:0] fmt_q;
  reg [SMPS-1:0] keep_sq_q;
  reg [SMPS-1:0] keep_pow_q;
  reg [SMPS-1:0] keep_quad_q;
  reg [PAIRS-1:0] keep_pair_q;
  wire [SMPS-1:0] keep;
  reg signed [POW_W-1:0] sq_re_q[0:SMPS-1];
  reg signed [POW_W-1:0] sq_im_q[0:SMPS-1];
  reg signed [POW_PROD_W-1:0] pp_q[0:SMPS-1];
  reg signed [POW_PROD_W-1:0] qq_q[0:SMPS-1];
  reg signed [POW_PROD_W-1:0] pq_q[0:SMPS-1];
  reg signed [POW_W-1:0] quad_re_q[0:SMPS-1];
  reg signed [POW_W-1:0] quad_im_q[0:SMPS-1];
  reg signed [POW_PROD_W-1:0] ac_q[0:PAIRS-1];
  reg signed [POW_PROD_W-1:0] bd_q[0:PAIRS-1];
  reg signed [POW_PROD_W-1:0] bc_q[0:PAIRS-1];
  reg signed [POW_PROD_W-1:0] ad_q[0:PAIRS-1];
  reg signed [TERM_W-1:0] term_re_q[0:PAIRS-1];
  reg signed [TERM_W-1:0] term_im_q[0:PAIRS-1];
  reg signed [SUM_W-1:0] part1_re_q[0:GROUPS_1-1];
  reg signed [SUM_W-1:0] part1_im_q[0:GROUPS_1-1];
  reg signed [SUM_W-1:0] part2_re_q[0:GROUPS_2-1];
  reg signed [SUM_W-1:0] part2_im_q[0:GROUPS_2-1];
  reg signed [SUM_W-1:0] beat_re_q;
  reg signed [SUM_W-1:0] beat_im_q;
  reg signed [SUM_W-1:0] part1_re[0:GROUPS_1-1];
  reg signed [SUM_W-1:0] part1_im[0:GROUPS_1-1];
  reg signed [SUM_W-1:0] part2_re[0:GROUPS_2-1];
  reg signed [SUM_W-1:0] part2_im[0:GROUPS_2-1];
  reg signed [SUM_W-1:0] part3_re;
  reg signed [SUM_W-1:0] part3_im;

  reg [CTL_STAGES-1:0] vld_q;
  reg [CTL_STAGES-1:0] restart_q;
  reg [SET_W-1:0] set_q[0:CTL_STAGES-1];

  reg signed [ACC_W-1:0] acc_re_q;
  reg signed [ACC_W-1:0] acc_im_q;
  reg [CNT_W-1:0] count_q;
  reg done_q;
  reg [ZR_FOE_AVG_W-1:0] done_avg_q;
  reg [TAG_W-1:0] done_tag_q;

  wire [ZR_FOE_AVG_W-1:0] beat_avg;
  wire [ZR_FOE_ALPHA_W-1:0] beat_alpha;
  wire beat_en;
  wire block_new;
  wire [CNT_W-1:0] count_next;
  wire [CNT_W-1:0] block_len;
  wire signed [ACC_W-1:0] acc_base_re;
  wire signed [ACC_W-1:0] acc_base_im;
  wire signed [ACC_W-1:0] acc_next_re;
  wire signed [ACC_W-1:0] acc_next_im;
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ACC_W-1:0] mean_re;
  wire signed [ACC_W-1:0] mean_im;
  /* verilator lint_on UNUSEDSIGNAL */

  wire cordic_vld;
  wire [TAG_W-1:0] cordic_tag;
  wire [ANGLE_W-1:0] cordic_angle;
  reg step_vld_q;
  reg [ZR_FOE_ALPHA_W-1:0] step_alpha_q;
  reg signed [FREQ_W-1:0] step_q;
  reg signed [FREQ_W-1:0] freq_q;
  wire [ZR_FOE_ALPHA_W-1:0] cordic_alpha;
  wire cordic_en;
  reg [ZR_FOE_ALPHA_W-1:0] gear_q;
  reg [GEAR_CNT_W-1:0] gear_count_q;
  wire [ZR_FOE_ALPHA_W-1:0] smooth_alpha;
  wire signed [FREQ_W-1:0] freq_diff;
  wire gear_last;

  integer s;
  genvar gs;
  integer r;
  integer g;
  integer k;

  // square each sample
  always @(posedge clk) begin
    for (s = 0; s < SMPS; s = s + 1) begin
      aa_q[s] <= $signed(est_re[s*ZR_SMP_W+:ZR_SMP_W]) * $signed(est_re[s*ZR_SMP_W+:ZR_SMP_W]);
      bb_q[s] <= $signed(est_im[s*ZR_SMP_W+:ZR_SMP_W]) * $signed(est_im[s*ZR_SMP_W+:ZR_SMP_W]);
      ab_q[s] <= $signed(est_re[s*ZR_SMP_W+:ZR_SMP_W]) * $signed(est_im[s*ZR_SMP_W+:ZR_SMP_W]);
    end
  end

  generate
    for (gs = 0; gs < SMPS; gs = gs + 1) begin : g_square
      wire signed [POW_PROD_W:0] sum_re;
      wire signed [POW_PROD_W:0] sum_im;
      assign sum_re = $signed(
          {{(POW_PROD_W - PROD_W + 1) {aa_q[gs][PROD_W-1]}}, aa_q[gs]}
      ) - $signed(
          {{(POW_PROD_W - PROD_W + 1) {bb_q[gs][PROD_W-1]}}, bb_q[gs]}
      ) + SQ_HALF;
      assign sum_im = $signed(
          {{(POW_PROD_W - PROD_W) {ab_q[gs][PROD_W-1]}}, ab_q[gs], 1'b0}
      ) + SQ_HALF;
      always @(posedge clk) begin
        sq_re_q[gs] <= sat_pow(sum_re >>> 6);
        sq_im_q[gs] <= sat_pow(sum_im >>> 6);
      end
    end
  endgenerate

  // Leave the middle ring of 16QAM out of the pairs. Its points sit off the
  // diagonals, so their fourth power carries most of the self-noise.
  generate
    for (gs = 0; gs < SMPS; gs = gs + 1) begin : g_ring
      wire signed [RING_W-1:0] power;
      assign power = {aa_q[gs][PROD_W-1], aa_q[gs]} + {bb_q[gs][PROD_W-1], bb_q[gs]};
      assign keep[gs] = (fmt_q[gs] != ZR_FMT_16QAM[0]) || (power < RING_INNER_MAX)
          || (power >= RING_OUTER_MIN);
    end
  endgenerate

  always @(posedge clk) begin
    fmt_q <= est_fmt;
    keep_sq_q <= keep;
    keep_pow_q <= keep_sq_q;
    keep_quad_q <= keep_pow_q;
  end

  // square again for the fourth power
  always @(posedge clk) begin
    for (s = 0; s < SMPS; s = s + 1) begin
      pp_q[s] <= sq_re_q[s] * sq_re_q[s];
      qq_q[s] <= sq_im_q[s] * sq_im_q[s];
      pq_q[s] <= sq_re_q[s] * sq_im_q[s];
    end
  end

  generate
    for (gs = 0; gs < SMPS; gs = gs + 1) begin : g_quad
      wire signed [POW_PROD_W:0] sum_re;
      wire signed [POW_PROD_W:0] sum_im;
      assign sum_re = $signed(
          {pp_q[gs][POW_PROD_W-1], pp_q[gs]}
      ) - $signed(
          {qq_q[gs][POW_PROD_W-1], qq_q[gs]}
      ) + POW_HALF;
      assign sum_im = $signed({pq_q[gs], 1'b0}) + POW_HALF;
      always @(posedge clk) begin
        quad_re_q[gs] <= sat_pow(sum_re >>> 12);
        quad_im_q[gs] <= sat_pow(sum_im >>> 12);
      end
    end
  endgenerate

  // multiply each pair by the conjugate of its first symbol
  always @(posedge clk) begin
    for (r = 0; r < PAIRS; r = r + 1) begin
      ac_q[r] <= quad_re_q[pair_first(r)+1] * quad_re_q[pair_first(r)];
      bd_q[r] <= quad_im_q[pair_first(r)+1] * quad_im_q[pair_first(r)];
      bc_q[r] <= quad_im_q[pair_first(r)+1] * quad_re_q[pair_first(r)];
      ad_q[r] <= quad_re_q[pair_first(r)+1] * quad_im_q[pair_first(r)];
      keep_pair_q[r] <= keep_quad_q[pair_first(r)+1] && keep_quad_q[pair_first(r)];
    end
  end

  generate
    for (gs = 0; gs < PAIRS; gs = gs + 1) begin : g_term
      wire signed [POW_PROD_W:0] sum_re;
      wire signed [POW_PROD_W:0] sum_im;
      assign sum_re = $signed(
          {ac_q[gs][POW_PROD_W-1], ac_q[gs]}
      ) + $signed(
          {bd_q[gs][POW_PROD_W-1], bd_q[gs]}
      ) + TERM_HALF;
      assign sum_im = $signed(
          {bc_q[gs][POW_PROD_W-1], bc_q[gs]}
      ) - $signed(
          {ad_q[gs][POW_PROD_W-1], ad_q[gs]}
      ) + TERM_HALF;
      always @(posedge clk) begin
        if (keep_pair_q[gs]) begin
          term_re_q[gs] <= sat_term(sum_re >>> 10);
          term_im_q[gs] <= sat_term(sum_im >>> 10);
        end else begin
          term_re_q[gs] <= {TERM_W{1'b0}};
          term_im_q[gs] <= {TERM_W{1'b0}};
        end
      end
    end
  endgenerate

  // add up the beat in three levels
  always @(*) begin
    for (g = 0; g < GROUPS_1; g = g + 1) begin
      part1_re[g] = {SUM_W{1'b0}};
      part1_im[g] = {SUM_W{1'b0}};
      for (k = g * GROUP; k < (g + 1) * GROUP && k < PAIRS; k = k + 1) begin
        part1_re[g] = part1_re[g] + {{(SUM_W - TERM_W) {term_re_q[k][TERM_W-1]}}, term_re_q[k]};
        part1_im[g] = part1_im[g] + {{(SUM_W - TERM_W) {term_im_q[k][TERM_W-1]}}, term_im_q[k]};
      end
    end
  end

  always @(*) begin
    for (g = 0; g < GROUPS_2; g = g + 1) begin
      part2_re[g] = {SUM_W{1'b0}};
      part2_im[g] = {SUM_W{1'b0}};
      for (k = g * GROUP; k < (g + 1) * GROUP && k < GROUPS_1; k = k + 1) begin
        part2_re[g] = part2_re[g] + part1_re_q[k];
        part2_im[g] = part2_im[g] + part1_im_q[k];
      end
    end
  end

  always @(*) begin
    part3_re = {SUM_W{1'b0}};
    part3_im = {SUM_W{1'b0}};
    for (g = 0; g < GROUPS_2; g = g + 1) begin
      part3_re = part3_re + part2_re_q[g];
      part3_im = part3_im + part2_im_q[g];
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < GROUPS_1; g = g + 1) begin
      part1_re_q[g] <= part1_re[g];
      part1_im_q[g] <= part1_im[g];
    end
    for (g = 0; g < GROUPS_2; g = g + 1) begin
      part2_re_q[g] <= part2_re[g];
      part2_im_q[g] <= part2_im[g];
    end
    beat_re_q <= part3_re;
    beat_im_q <= part3_im;
  end

  // carry valid, restart and settings with the beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= {CTL_STAGES{1'b0}};
      restart_q <= {CTL_STAGES{1'b1}};
      for (k = 0; k < CTL_STAGES; k = k + 1) begin
        set_q[k] <= {
          ZR_RST_FOE_AVG[ZR_FOE_AVG_W-1:0], ZR_RST_FOE_ALPHA[ZR_FOE_ALPHA_W-1:0], ZR_RST_FOE_EN[0]
        };
      end
    end else begin
      if (est_flush) begin
        vld_q <= {{(CTL_STAGES - 1) {1'b0}}, est_vld};
      end else begin
        vld_q <= {vld_q[CTL_STAGES-2:0], est_vld};
      end
      restart_q <= {restart_q[CTL_STAGES-2:0], est_restart};
      set_q[0]  <= {est_avg, est_alpha, est_en};
      for (k = 1; k < CTL_STAGES; k = k + 1) begin
        set_q[k] <= set_q[k-1];
      end
    end
  end

  // accumulate the block
  assign beat_avg = set_q[CTL_STAGES-1][SET_W-1-:ZR_FOE_AVG_W];
  assign beat_alpha = set_q[CTL_STAGES-1][ZR_FOE_ALPHA_W:1];
  assign beat_en = set_q[CTL_STAGES-1][0];
  assign block_new = restart_q[CTL_STAGES-1] || (count_q == {CNT_W{1'b0}});
  assign block_len = {{(CNT_W - 1) {1'b0}}, 1'b1} << beat_avg;
  assign count_next = (block_new ? {CNT_W{1'b0}} : count_q) + {{(CNT_W - 1) {1'b0}}, 1'b1};
  assign acc_base_re = block_new ? {ACC_W{1'b0}} : acc_re_q;
  assign acc_base_im = block_new ? {ACC_W{1'b0}} : acc_im_q;
  assign acc_next_re = acc_base_re + {{(ACC_W - SUM_W) {beat_re_q[SUM_W-1]}}, beat_re_q};
  assign acc_next_im = acc_base_im + {{(ACC_W - SUM_W) {beat_im_q[SUM_W-1]}}, beat_im_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {CNT_W{1'b0}};
      done_q <= 1'b0;
      done_avg_q <= ZR_RST_FOE_AVG[ZR_FOE_AVG_W-1:0];
      done_tag_q <= {ZR_RST_FOE_ALPHA[ZR_FOE_ALPHA_W-1:0], ZR_RST_FOE_EN[0]};
    end else if (est_flush) begin
      count_q <= {CNT_W{1'b0}};
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (vld_q[CTL_STAGES-1]) begin
        done_avg_q <= beat_avg;
        done_tag_q <= {beat_alpha, beat_en};
        if (count_next == block_len) begin
          count_q <= {CNT_W{1'b0}};
          done_q  <= 1'b1;
        end else begin
          count_q <= count_next;
        end
      end else if (restart_q[CTL_STAGES-1]) begin
        count_q <= {CNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (vld_q[CTL_STAGES-1]) begin
      acc_re_q <= acc_next_re;
      acc_im_q <= acc_next_im;
    end
  end

  // average the block and take its angle
  assign mean_re = acc_re_q >>> done_avg_q;
  assign mean_im = acc_im_q >>> done_avg_q;

  zr_cordic u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_flush    (est_flush),
      .cordic_in_vld   (done_q),
      .cordic_in_x     (mean_re[SUM_W-1:0]),
      .cordic_in_y     (mean_im[SUM_W-1:0]),
      .cordic_in_tag   (done_tag_q),
      .cordic_out_vld  (cordic_vld),
      .cordic_out_tag  (cordic_tag),
      .cordic_out_angle(cordic_angle)
  );

  // place the new step on the scale of the smoothed one
  assign cordic_alpha = cordic_tag[TAG_W-1:1];
  assign cordic_en = cordic_tag[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_vld_q   <= 1'b0;
      step_alpha_q <= {ZR_FOE_ALPHA_W{1'b0}};
    end else begin
      step_vld_q   <= cordic_vld && cordic_en && !est_flush;
      step_alpha_q <= cordic_alpha;
    end
  end

  always @(posedge clk) begin
    step_q <= {cordic_angle, {(FREQ_W - ANGLE_W) {1'b0}}};
  end

  // shorten the smoothing over the first updates after a restart
  assign smooth_alpha = (step_alpha_q < gear_q) ? step_alpha_q : gear_q;
  assign gear_last = gear_count_q == ({{(GEAR_CNT_W - 1) {1'b0}}, 1'b1} << gear_q) - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_q <= {ZR_FOE_ALPHA_W{1'b0}};
      gear_count_q <= {GEAR_CNT_W{1'b0}};
    end else if (est_flush) begin
      gear_q <= {ZR_FOE_ALPHA_W{1'b0}};
      gear_count_q <= {GEAR_CNT_W{1'b0}};
    end else if (step_vld_q && gear_q != GEAR_MAX[ZR_FOE_ALPHA_W-1:0]) begin
      if (gear_last) begin
        gear_q <= gear_q + 1'b1;
        gear_count_q <= {GEAR_CNT_W{1'b0}};
      end else begin
        gear_count_q <= gear_count_q + 1'b1;
      end
    end
  end

  // smooth the step around the circle, so that the estimate wraps like the angle
  assign freq_diff = step_q - freq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= {FREQ_W{1'b0}};
    end else if (est_clear) begin
      freq_q <= {FREQ_W{1'b0}};
    end else if (step_vld_q && !est_flush) begin
      freq_q <= freq_q + (freq_diff >>> smooth_alpha);
    end
  end

  assign est_freq = freq_q;

endmodule
