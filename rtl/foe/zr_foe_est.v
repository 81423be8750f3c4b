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
  localparam integer POW_W = 16;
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
  localparam integer TAG_W = ZR_FOE_ALPHA_W + 2;
  localparam integer CTL_STAGES = 11;
  localparam integer SEL_STAGE = 4;
  localparam integer SET_W = ZR_FOE_AVG_W + ZR_FOE_ALPHA_W + 1;
  localparam integer GEAR_MAX = (1 << ZR_FOE_ALPHA_W) - 1;
  localparam integer GEAR_CNT_W = GEAR_MAX;
  localparam integer SHIFT_W = ZR_FOE_ALPHA_W + 1;
  localparam integer LAG_SHIFT = (ZR_LANES >= 8) ? 2 : 1;
  localparam integer LAG = 1 << LAG_SHIFT;
  localparam integer FINE_GEAR = 3;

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

  // first sample of pair r, which takes neighbouring lanes of one polarization
  function automatic integer pair_first;
    input integer pair;
    begin
      pair_first = (pair / POL_PAIRS) * ZR_LANES + pair % POL_PAIRS;
    end
  endfunction

  // second sample of pair r in the fine set, lag LAG, or of the coarse set where no fine pair fits
  function automatic integer pair_far;
    input integer pair;
    begin
      if (pair % POL_PAIRS + LAG < ZR_LANES) begin
        pair_far = pair_first(pair) + LAG;
      end else begin
        pair_far = pair_first(pair) + 1;
      end
    end
  endfunction

  wire signed [POW_W-1:0] quad_re[0:SMPS-1];
  wire signed [POW_W-1:0] quad_im[0:SMPS-1];
  wire [SMPS-1:0] keep_quad;
  reg signed [POW_W-1:0] far_re_q[0:PAIRS-1];
  reg signed [POW_W-1:0] far_im_q[0:PAIRS-1];
  reg [PAIRS-1:0] keep_far_q;
  reg signed [POW_W-1:0] first_re_q[0:PAIRS-1];
  reg signed [POW_W-1:0] first_im_q[0:PAIRS-1];
  reg [PAIRS-1:0] keep_first_q;
  wire signed [TERM_W-1:0] term_re[0:PAIRS-1];
  wire signed [TERM_W-1:0] term_im[0:PAIRS-1];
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
  reg [CTL_STAGES-1:0] fine_pipe_q;
  wire in_fine;
  reg [SET_W-1:0] set_q[0:CTL_STAGES-1];

  reg signed [ACC_W-1:0] acc_re_q;
  reg signed [ACC_W-1:0] acc_im_q;
  reg [CNT_W-1:0] count_q;
  reg block_fine_q;
  reg done_q;
  reg [ZR_FOE_AVG_W-1:0] done_avg_q;
  reg [TAG_W-1:0] done_tag_q;

  wire [ZR_FOE_AVG_W-1:0] beat_avg;
  wire [ZR_FOE_ALPHA_W-1:0] beat_alpha;
  wire beat_en;
  wire beat_fine;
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
  reg mean_vld_q;
  reg [TAG_W-1:0] mean_tag_q;
  reg signed [SUM_W-1:0] mean_re_q;
  reg signed [SUM_W-1:0] mean_im_q;

  wire cordic_vld;
  wire [TAG_W-1:0] cordic_tag;
  wire [ANGLE_W-1:0] cordic_angle;
  reg step_vld_q;
  reg [ZR_FOE_ALPHA_W-1:0] step_alpha_q;
  reg step_fine_q;
  reg signed [FREQ_W-1:0] step_q;
  reg signed [FREQ_W-1:0] freq_q;
  wire [ZR_FOE_ALPHA_W-1:0] cordic_alpha;
  wire cordic_en;
  wire cordic_fine;
  reg fine_q;
  reg [ZR_FOE_ALPHA_W-1:0] gear_q;
  reg [GEAR_CNT_W-1:0] gear_count_q;
  wire [ZR_FOE_ALPHA_W-1:0] smooth_alpha;
  wire [SHIFT_W-1:0] lag_shift;
  wire [SHIFT_W-1:0] smooth_shift;
  wire signed [FREQ_W-1:0] freq_ref;
  wire signed [FREQ_W-1:0] freq_diff;
  wire gear_last;

  genvar gs;

  // raise each sample to the fourth power
  generate
    for (gs = 0; gs < SMPS; gs = gs + 1) begin : g_smp
      zr_foe_est_smp u_smp (
          .clk          (clk),
          .smp_re       (est_re[gs*ZR_SMP_W+:ZR_SMP_W]),
          .smp_im       (est_im[gs*ZR_SMP_W+:ZR_SMP_W]),
          .smp_fmt      (est_fmt[gs]),
          .smp_quad_re  (quad_re[gs]),
          .smp_quad_im  (quad_im[gs]),
          .smp_keep_quad(keep_quad[gs])
      );
    end
  endgenerate

  // Select the second symbol of each pair from the registered powers, and
  // delay the first symbol with it. Both pair inputs then come straight from
  // a register of the parent, and the pair set costs no logic in the
  // multiplier stage.
  generate
    for (gs = 0; gs < PAIRS; gs = gs + 1) begin : g_far
      localparam integer FIRST = pair_first(gs);
      localparam integer NEAR = pair_first(gs) + 1;
      localparam integer FAR = pair_far(gs);
      localparam FAR_USED = (gs % POL_PAIRS + LAG < ZR_LANES) ? 1'b1 : 1'b0;
      always @(posedge clk) begin
        if (fine_pipe_q[SEL_STAGE]) begin
          far_re_q[gs]   <= quad_re[FAR];
          far_im_q[gs]   <= quad_im[FAR];
          keep_far_q[gs] <= FAR_USED && keep_quad[FAR];
        end else begin
          far_re_q[gs]   <= quad_re[NEAR];
          far_im_q[gs]   <= quad_im[NEAR];
          keep_far_q[gs] <= keep_quad[NEAR];
        end
        first_re_q[gs]   <= quad_re[FIRST];
        first_im_q[gs]   <= quad_im[FIRST];
        keep_first_q[gs] <= keep_quad[FIRST];
      end
    end
  endgenerate

  // multiply each pair by the conjugate of its first symbol
  generate
    for (gs = 0; gs < PAIRS; gs = gs + 1) begin : g_pair
      zr_foe_est_pair u_pair (
          .clk            (clk),
          .pair_far_re    (far_re_q[gs]),
          .pair_far_im    (far_im_q[gs]),
          .pair_keep_far  (keep_far_q[gs]),
          .pair_first_re  (first_re_q[gs]),
          .pair_first_im  (first_im_q[gs]),
          .pair_keep_first(keep_first_q[gs]),
          .pair_term_re   (term_re[gs]),
          .pair_term_im   (term_im[gs])
      );
    end
  endgenerate

  // add up the beat in three levels
  always @(*) begin : part1_re_comb
    integer g;
    integer k;
    for (g = 0; g < GROUPS_1; g = g + 1) begin
      part1_re[g] = {SUM_W{1'b0}};
      part1_im[g] = {SUM_W{1'b0}};
      for (k = g * GROUP; k < (g + 1) * GROUP && k < PAIRS; k = k + 1) begin
        part1_re[g] = part1_re[g] + {{(SUM_W - TERM_W) {term_re[k][TERM_W-1]}}, term_re[k]};
        part1_im[g] = part1_im[g] + {{(SUM_W - TERM_W) {term_im[k][TERM_W-1]}}, term_im[k]};
      end
    end
  end

  always @(*) begin : part2_re_comb
    integer g;
    integer k;
    for (g = 0; g < GROUPS_2; g = g + 1) begin
      part2_re[g] = {SUM_W{1'b0}};
      part2_im[g] = {SUM_W{1'b0}};
      for (k = g * GROUP; k < (g + 1) * GROUP && k < GROUPS_1; k = k + 1) begin
        part2_re[g] = part2_re[g] + part1_re_q[k];
        part2_im[g] = part2_im[g] + part1_im_q[k];
      end
    end
  end

  always @(*) begin : part3_re_comb
    integer g;
    part3_re = {SUM_W{1'b0}};
    part3_im = {SUM_W{1'b0}};
    for (g = 0; g < GROUPS_2; g = g + 1) begin
      part3_re = part3_re + part2_re_q[g];
      part3_im = part3_im + part2_im_q[g];
    end
  end

  always @(posedge clk) begin : part1_re_seq
    integer g;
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

  // carry valid, restart, pair set and settings with the beat
  assign in_fine = fine_q && !est_flush;

  always @(posedge clk or negedge rst_n) begin : vld_seq
    integer k;
    if (!rst_n) begin
      vld_q <= {CTL_STAGES{1'b0}};
      restart_q <= {CTL_STAGES{1'b1}};
      fine_pipe_q <= {CTL_STAGES{1'b0}};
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
      fine_pipe_q <= {fine_pipe_q[CTL_STAGES-2:0], in_fine};
      set_q[0] <= {est_avg, est_alpha, est_en};
      for (k = 1; k < CTL_STAGES; k = k + 1) begin
        set_q[k] <= set_q[k-1];
      end
    end
  end

  // accumulate the block
  assign beat_avg = set_q[CTL_STAGES-1][SET_W-1-:ZR_FOE_AVG_W];
  assign beat_alpha = set_q[CTL_STAGES-1][ZR_FOE_ALPHA_W:1];
  assign beat_en = set_q[CTL_STAGES-1][0];
  assign beat_fine = fine_pipe_q[CTL_STAGES-1];
  assign block_new = restart_q[CTL_STAGES-1] || (count_q == {CNT_W{1'b0}})
      || (beat_fine != block_fine_q);
  assign block_len = {{(CNT_W - 1) {1'b0}}, 1'b1} << beat_avg;
  assign count_next = (block_new ? {CNT_W{1'b0}} : count_q) + {{(CNT_W - 1) {1'b0}}, 1'b1};
  assign acc_base_re = block_new ? {ACC_W{1'b0}} : acc_re_q;
  assign acc_base_im = block_new ? {ACC_W{1'b0}} : acc_im_q;
  assign acc_next_re = acc_base_re + {{(ACC_W - SUM_W) {beat_re_q[SUM_W-1]}}, beat_re_q};
  assign acc_next_im = acc_base_im + {{(ACC_W - SUM_W) {beat_im_q[SUM_W-1]}}, beat_im_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {CNT_W{1'b0}};
      block_fine_q <= 1'b0;
      done_q <= 1'b0;
      done_avg_q <= ZR_RST_FOE_AVG[ZR_FOE_AVG_W-1:0];
      done_tag_q <= {1'b0, ZR_RST_FOE_ALPHA[ZR_FOE_ALPHA_W-1:0], ZR_RST_FOE_EN[0]};
    end else if (est_flush) begin
      count_q <= {CNT_W{1'b0}};
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (vld_q[CTL_STAGES-1]) begin
        block_fine_q <= beat_fine;
        done_avg_q   <= beat_avg;
        done_tag_q   <= {beat_fine, beat_alpha, beat_en};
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

  // Average the block into a register, so that the shift does not share a
  // cycle with the first CORDIC stage.
  assign mean_re = acc_re_q >>> done_avg_q;
  assign mean_im = acc_im_q >>> done_avg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mean_vld_q <= 1'b0;
      mean_tag_q <= {1'b0, ZR_RST_FOE_ALPHA[ZR_FOE_ALPHA_W-1:0], ZR_RST_FOE_EN[0]};
    end else begin
      mean_vld_q <= done_q && !est_flush;
      mean_tag_q <= done_tag_q;
    end
  end

  always @(posedge clk) begin
    mean_re_q <= mean_re[SUM_W-1:0];
    mean_im_q <= mean_im[SUM_W-1:0];
  end

  // take the angle of the block
  zr_cordic u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_flush    (est_flush),
      .cordic_in_vld   (mean_vld_q),
      .cordic_in_x     (mean_re_q),
      .cordic_in_y     (mean_im_q),
      .cordic_in_tag   (mean_tag_q),
      .cordic_out_vld  (cordic_vld),
      .cordic_out_tag  (cordic_tag),
      .cordic_out_angle(cordic_angle)
  );

  // place the new step on the scale of the smoothed one
  assign cordic_fine = cordic_tag[TAG_W-1];
  assign cordic_alpha = cordic_tag[ZR_FOE_ALPHA_W:1];
  assign cordic_en = cordic_tag[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_vld_q   <= 1'b0;
      step_alpha_q <= {ZR_FOE_ALPHA_W{1'b0}};
      step_fine_q  <= 1'b0;
    end else begin
      step_vld_q   <= cordic_vld && cordic_en && !est_flush;
      step_alpha_q <= cordic_alpha;
      step_fine_q  <= cordic_fine;
    end
  end

  always @(posedge clk) begin
    step_q <= {cordic_angle, {(FREQ_W - ANGLE_W) {1'b0}}};
  end

  // shorten the smoothing over the first updates after a restart
  assign smooth_alpha = (step_alpha_q < gear_q) ? step_alpha_q : gear_q;
  assign gear_last = gear_count_q == ({{(GEAR_CNT_W - 1) {1'b0}}, 1'b1} << gear_q) - 1'b1;

  // Switch to the fine pairs with the update that raises the gear to FINE_GEAR,
  // when the smoothed step is close enough to unwrap the fine angle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gear_q <= {ZR_FOE_ALPHA_W{1'b0}};
      gear_count_q <= {GEAR_CNT_W{1'b0}};
      fine_q <= 1'b0;
    end else if (est_flush) begin
      gear_q <= {ZR_FOE_ALPHA_W{1'b0}};
      gear_count_q <= {GEAR_CNT_W{1'b0}};
      fine_q <= 1'b0;
    end else if (step_vld_q && gear_q != GEAR_MAX[ZR_FOE_ALPHA_W-1:0]) begin
      if (gear_last) begin
        gear_q <= gear_q + 1'b1;
        gear_count_q <= {GEAR_CNT_W{1'b0}};
        if (gear_q == FINE_GEAR[ZR_FOE_ALPHA_W-1:0] - 1'b1) begin
          fine_q <= 1'b1;
        end
      end else begin
        gear_count_q <= gear_count_q + 1'b1;
      end
    end
  end

  // Smooth the step around the circle, so that the estimate wraps like the angle.
  // A fine angle is LAG times the step, so it is compared with LAG F and its
  // difference is divided by LAG.
  assign freq_ref = step_fine_q ? (freq_q <<< LAG_SHIFT) : freq_q;
  assign freq_diff = step_q - freq_ref;
  assign lag_shift = step_fine_q ? LAG_SHIFT[SHIFT_W-1:0] : {SHIFT_W{1'b0}};
  assign smooth_shift = {1'b0, smooth_alpha} + lag_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= {FREQ_W{1'b0}};
    end else if (est_clear) begin
      freq_q <= {FREQ_W{1'b0}};
    end else if (step_vld_q && !est_flush) begin
      freq_q <= freq_q + (freq_diff >>> smooth_shift);
    end
  end

  assign est_freq = freq_q;

endmodule
