// Frequency offset removal

module zr_foe (
    clk,
    rst_n,
    mimo_xi,
    mimo_xq,
    mimo_yi,
    mimo_yq,
    mimo_sb,
    err_sb,
    err_rde,
    csr_foe_en,
    csr_foe_avg,
    csr_foe_alpha,
    csr_fmt,
    foe_xi,
    foe_xq,
    foe_yi,
    foe_yq,
    foe_sb,
    foe_freq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer PAIR_SMPS = 2 * ZR_LANES;
  localparam integer COEF_W = 16;
  localparam integer FREQ_W = 32;
  localparam integer DATA_STAGES = 3;
  localparam integer POLS = 2;
  localparam integer STALE_W = ZR_LAT_ERR - 1;

  input wire clk;
  input wire rst_n;
  input wire [SYM_BUS_W-1:0] mimo_xi;
  input wire [SYM_BUS_W-1:0] mimo_xq;
  input wire [SYM_BUS_W-1:0] mimo_yi;
  input wire [SYM_BUS_W-1:0] mimo_yq;
  input wire [ZR_SB_W-1:0] mimo_sb;
  input wire [ZR_SB_W-1:0] err_sb;
  input wire err_rde;
  input wire csr_foe_en;
  input wire [ZR_FOE_AVG_W-1:0] csr_foe_avg;
  input wire [ZR_FOE_ALPHA_W-1:0] csr_foe_alpha;
  input wire csr_fmt;
  output wire [SYM_BUS_W-1:0] foe_xi;
  output wire [SYM_BUS_W-1:0] foe_xq;
  output wire [SYM_BUS_W-1:0] foe_yi;
  output wire [SYM_BUS_W-1:0] foe_yq;
  output wire [ZR_SB_W-1:0] foe_sb;
  output wire [ZR_FOE_FREQ_W-1:0] foe_freq;

  reg active_en_q;
  reg [ZR_FOE_AVG_W-1:0] active_avg_q;
  reg [ZR_FOE_ALPHA_W-1:0] active_alpha_q;
  reg load_next_q;
  reg active_fmt_q;
  reg [ZR_LANES-1:0] lane_fmt;
  wire [ZR_OFF_W-1:0] cmt_off;
  wire in_vld;
  wire in_reacq;
  wire switch_here;
  wire switch_later;
  wire load_now;
  wire beat_en;
  wire [ZR_FOE_AVG_W-1:0] beat_avg;
  wire [ZR_FOE_ALPHA_W-1:0] beat_alpha;
  reg armed_q;
  reg [STALE_W-1:0] reacq_seen_q;
  wire err_vld;
  wire err_reacq;
  wire regear;
  wire resume;
  wire restart_gear;

  wire [PAIR_SMPS*ZR_SMP_W-1:0] pair_re;
  wire [PAIR_SMPS*ZR_SMP_W-1:0] pair_im;
  wire [FREQ_W-1:0] freq;
  wire [ZR_LANES*COEF_W-1:0] lane_cos;
  wire [ZR_LANES*COEF_W-1:0] lane_sin;

  reg [ZR_SB_W-1:0] sb_q[0:ZR_LAT_FOE-1];
  reg [SYM_BUS_W-1:0] data_q[0:DATA_STAGES-1][0:2*POLS-1];
  reg [SYM_BUS_W-1:0] out_q[0:2*POLS-1];
  wire [SYM_BUS_W-1:0] derot_out[0:2*POLS-1];
  integer j;
  genvar gp;
  genvar gj;

  assign in_vld = mimo_sb[ZR_SB_VLD];
  assign in_reacq = mimo_sb[ZR_SB_REACQ];

  // load settings at the first beat after the switch point
  assign switch_here = mimo_sb[ZR_SB_SCMT]
      && (mimo_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] == {ZR_SOFF_W{1'b0}});
  assign switch_later = mimo_sb[ZR_SB_SCMT]
      && (mimo_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] != {ZR_SOFF_W{1'b0}});
  assign load_now = switch_here || load_next_q;
  assign beat_en = load_now ? csr_foe_en : active_en_q;
  assign beat_avg = load_now ? csr_foe_avg : active_avg_q;
  assign beat_alpha = load_now ? csr_foe_alpha : active_alpha_q;

  // Restart the gear when a load turns the estimator on again, because the
  // offset may have moved by more than the fine range during the hold.
  assign resume = load_now && csr_foe_en && !active_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_next_q <= 1'b0;
      active_en_q <= ZR_RST_FOE_EN[0];
      active_avg_q <= ZR_RST_FOE_AVG[ZR_FOE_AVG_W-1:0];
      active_alpha_q <= ZR_RST_FOE_ALPHA[ZR_FOE_ALPHA_W-1:0];
    end else begin
      load_next_q <= switch_later;
      active_en_q <= beat_en;
      active_avg_q <= beat_avg;
      active_alpha_q <= beat_alpha;
    end
  end

  // select the format per lane on the commit beat
  assign cmt_off = mimo_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];

  always @(*) begin
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      if (mimo_sb[ZR_SB_CMT] && j >= cmt_off) begin
        lane_fmt[j] = csr_fmt;
      end else begin
        lane_fmt[j] = active_fmt_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_fmt_q <= ZR_RST_FMT[0];
    end else if (mimo_sb[ZR_SB_CMT]) begin
      active_fmt_q <= csr_fmt;
    end
  end

  // Regear on the first valid RDE beat on err_* after a reset or reacquisition
  // restart. A reacquisition on mimo_* in the last cycles overtakes that beat.
  assign err_vld = err_sb[ZR_SB_VLD];
  assign err_reacq = err_sb[ZR_SB_REACQ];
  assign regear = armed_q && err_vld && err_rde && !err_reacq && (reacq_seen_q == {STALE_W{1'b0}});
  assign restart_gear = regear || resume;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
      reacq_seen_q <= {STALE_W{1'b0}};
    end else begin
      if (err_vld) begin
        armed_q <= !err_rde;
      end
      reacq_seen_q <= {reacq_seen_q[STALE_W-2:0], in_reacq};
    end
  end

  // pair every lane with its neighbour, X lanes first
  assign pair_re = {mimo_yi, mimo_xi};
  assign pair_im = {mimo_yq, mimo_xq};

  // estimate the step per symbol
  zr_foe_est u_est (
      .clk        (clk),
      .rst_n      (rst_n),
      .est_re     (pair_re),
      .est_im     (pair_im),
      .est_fmt    ({lane_fmt, lane_fmt}),
      .est_vld    (in_vld),
      .est_restart(load_now || in_reacq || restart_gear),
      .est_flush  (in_reacq || restart_gear),
      .est_clear  (in_reacq),
      .est_avg    (beat_avg),
      .est_alpha  (beat_alpha),
      .est_en     (beat_en),
      .est_freq   (freq)
  );

  assign foe_freq = freq[FREQ_W-1-:ZR_FOE_FREQ_W];

  // run the NCO
  zr_foe_nco u_nco (
      .clk      (clk),
      .rst_n    (rst_n),
      .nco_freq (freq),
      .nco_vld  (in_vld),
      .nco_reacq(in_reacq),
      .nco_cos  (lane_cos),
      .nco_sin  (lane_sin)
  );

  // delay the data to meet its phase
  always @(posedge clk) begin : data_seq
    integer stage;
    integer part;
    data_q[0][0] <= mimo_xi;
    data_q[0][1] <= mimo_xq;
    data_q[0][2] <= mimo_yi;
    data_q[0][3] <= mimo_yq;
    for (stage = 1; stage < DATA_STAGES; stage = stage + 1) begin
      for (part = 0; part < 2 * POLS; part = part + 1) begin
        data_q[stage][part] <= data_q[stage-1][part];
      end
    end
  end

  // derotate both polarizations
  generate
    for (gp = 0; gp < POLS; gp = gp + 1) begin : g_pol
      for (gj = 0; gj < ZR_LANES; gj = gj + 1) begin : g_lane
        zr_derot u_derot (
            .clk         (clk),
            .derot_re    (data_q[DATA_STAGES-1][2*gp][gj*ZR_SMP_W+:ZR_SMP_W]),
            .derot_im    (data_q[DATA_STAGES-1][2*gp+1][gj*ZR_SMP_W+:ZR_SMP_W]),
            .derot_cos   (lane_cos[gj*COEF_W+:COEF_W]),
            .derot_sin   (lane_sin[gj*COEF_W+:COEF_W]),
            .derot_out_re(derot_out[2*gp][gj*ZR_SMP_W+:ZR_SMP_W]),
            .derot_out_im(derot_out[2*gp+1][gj*ZR_SMP_W+:ZR_SMP_W])
        );
      end
    end
  endgenerate

  // register the output
  always @(posedge clk) begin : out_seq
    integer part;
    for (part = 0; part < 2 * POLS; part = part + 1) begin
      out_q[part] <= derot_out[part];
    end
  end

  assign foe_xi = out_q[0];
  assign foe_xq = out_q[1];
  assign foe_yi = out_q[2];
  assign foe_yq = out_q[3];

  // delay the sideband
  always @(posedge clk or negedge rst_n) begin : sb_seq
    integer stage;
    if (!rst_n) begin
      for (stage = 0; stage < ZR_LAT_FOE; stage = stage + 1) begin
        sb_q[stage] <= {ZR_SB_W{1'b0}};
      end
    end else begin
      sb_q[0] <= mimo_sb;
      for (stage = 1; stage < ZR_LAT_FOE; stage = stage + 1) begin
        sb_q[stage] <= sb_q[stage-1];
      end
    end
  end

  assign foe_sb = sb_q[ZR_LAT_FOE-1];

endmodule
