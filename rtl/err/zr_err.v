// Equalizer error

module zr_err (
    clk,
    rst_n,
    mimo_xi,
    mimo_xq,
    mimo_yi,
    mimo_yq,
    mimo_sb,
    mimo_ep,
    csr_fmt,
    csr_cma_beats,
    csr_cma_r2,
    csr_qpsk_r2,
    csr_qam_r2a,
    csr_qam_r2b,
    csr_qam_r2c,
    csr_qam_thr_lo,
    csr_qam_thr_hi,
    csr_amp_shift,
    csr_amp_qam,
    csr_amp_qpsk,
    csr_rung_beats,
    err_xi,
    err_xq,
    err_yi,
    err_yq,
    err_sb,
    err_ep,
    err_rde,
    upd_reinit_done,
    err_rung
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_slot_fn.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer ERR_BUS_W = ZR_UPD_LANES * ZR_ERR_W;
  localparam integer EP_BUS_W = ZR_UPD_LANES * ZR_EPOCH_W;
  localparam [ZR_CMA_BEATS_W-1:0] CMA_CNT_MAX = {ZR_CMA_BEATS_W{1'b1}};
  localparam [ZR_RUNG_W-1:0] RUNG_MAX = {ZR_RUNG_W{1'b1}};
  localparam integer Q_W = 16;
  localparam integer Q_SQ_W = 2 * Q_W;
  localparam integer OFFSET_W = 18;
  localparam RST_RDE = ZR_RST_CMA_BEATS == 0;

  input wire clk;
  input wire rst_n;
  // Lanes between the update slots are not used above eight lanes.
  // verilator lint_off UNUSEDSIGNAL
  input wire [SYM_BUS_W-1:0] mimo_xi;
  input wire [SYM_BUS_W-1:0] mimo_xq;
  input wire [SYM_BUS_W-1:0] mimo_yi;
  input wire [SYM_BUS_W-1:0] mimo_yq;
  input wire [ZR_LANES*ZR_EPOCH_W-1:0] mimo_ep;
  // verilator lint_on UNUSEDSIGNAL
  input wire [ZR_SB_W-1:0] mimo_sb;
  input wire csr_fmt;
  input wire [ZR_CMA_BEATS_W-1:0] csr_cma_beats;
  input wire [ZR_R2_W-1:0] csr_cma_r2;
  input wire [ZR_R2_W-1:0] csr_qpsk_r2;
  input wire [ZR_R2_W-1:0] csr_qam_r2a;
  input wire [ZR_R2_W-1:0] csr_qam_r2b;
  input wire [ZR_R2_W-1:0] csr_qam_r2c;
  input wire [ZR_R2_W-1:0] csr_qam_thr_lo;
  input wire [ZR_R2_W-1:0] csr_qam_thr_hi;
  input wire [ZR_AMP_SHIFT_W-1:0] csr_amp_shift;
  input wire [ZR_AMP_TGT_W-1:0] csr_amp_qam;
  input wire [ZR_AMP_TGT_W-1:0] csr_amp_qpsk;
  input wire [ZR_RUNG_BEATS_W-1:0] csr_rung_beats;
  output wire [ERR_BUS_W-1:0] err_xi;
  output wire [ERR_BUS_W-1:0] err_xq;
  output wire [ERR_BUS_W-1:0] err_yi;
  output wire [ERR_BUS_W-1:0] err_yq;
  output reg [ZR_SB_W-1:0] err_sb;
  output reg [EP_BUS_W-1:0] err_ep;
  output reg err_rde;
  input wire upd_reinit_done;
  output reg [ZR_RUNG_W-1:0] err_rung;

  // Active settings
  reg act_fmt;
  reg [ZR_CMA_BEATS_W-1:0] act_cma_beats;
  reg [ZR_R2_W-1:0] act_cma_r2;
  reg [ZR_R2_W-1:0] act_qpsk_r2;
  reg [ZR_R2_W-1:0] act_qam_r2a;
  reg [ZR_R2_W-1:0] act_qam_r2b;
  reg [ZR_R2_W-1:0] act_qam_r2c;
  reg [ZR_R2_W-1:0] act_qam_thr_lo;
  reg [ZR_R2_W-1:0] act_qam_thr_hi;
  reg [ZR_AMP_SHIFT_W-1:0] act_amp_shift;
  reg [ZR_AMP_TGT_W-1:0] act_amp_qam;
  reg [ZR_AMP_TGT_W-1:0] act_amp_qpsk;
  reg [ZR_RUNG_BEATS_W-1:0] act_rung_beats;

  // Sideband and epochs per stage
  reg [ZR_SB_W-1:0] s1_sb;
  reg [ZR_SB_W-1:0] s2_sb;
  reg [ZR_SB_W-1:0] s3_sb;
  reg [ZR_SB_W-1:0] s4_sb;
  reg [EP_BUS_W-1:0] s1_ep;
  reg [EP_BUS_W-1:0] s2_ep;
  reg [EP_BUS_W-1:0] s3_ep;
  reg [EP_BUS_W-1:0] s4_ep;
  reg s3_rde;
  reg s4_rde;
  reg [ZR_RUNG_W-1:0] s3_rung;
  reg [ZR_RUNG_W-1:0] s4_rung;

  // Amplitude loop inputs of stage 3
  wire [ZR_UPD_LANES*Q_W-1:0] s3_xq;
  wire [ZR_UPD_LANES*Q_SQ_W-1:0] s3_xq_sq;
  wire [ZR_UPD_LANES*Q_W-1:0] s3_yq;
  wire [ZR_UPD_LANES*Q_SQ_W-1:0] s3_yq_sq;
  reg s3_amp_vld;
  reg s3_amp_restart;
  reg [ZR_AMP_SHIFT_W-1:0] s3_amp_shift;
  reg [ZR_AMP_TGT_W-1:0] s3_amp_target;
  wire signed [OFFSET_W-1:0] x_offset;
  wire signed [OFFSET_W-1:0] y_offset;

  // Mode ladder, decided in stage 3
  reg [ZR_CMA_BEATS_W-1:0] cma_cnt;

  // Step ladder, decided in stage 3
  reg [ZR_RUNG_W-1:0] rung;
  reg [ZR_RUNG_BEATS_W-1:0] rung_cnt;

  // Settings of the beat in stage 2, selected in stage 1
  reg s2_fmt_change;
  reg [ZR_RUNG_BEATS_W-1:0] s2_rung_len;
  reg [ZR_AMP_SHIFT_W-1:0] s2_amp_shift;
  reg [ZR_AMP_TGT_W-1:0] s2_amp_target;
  reg s2_rde;
  reg s2_rde_reinit;

  // Select the beat's settings in stage 1
  wire s1_cmt = s1_sb[ZR_SB_VLD] & s1_sb[ZR_SB_CMT];
  wire [ZR_OFF_W-1:0] s1_off = s1_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];
  wire beat_fmt = s1_cmt ? csr_fmt : act_fmt;
  wire [ZR_AMP_SHIFT_W-1:0] beat_amp_shift = s1_cmt ? csr_amp_shift : act_amp_shift;
  wire [ZR_AMP_TGT_W-1:0] beat_amp_qam = s1_cmt ? csr_amp_qam : act_amp_qam;
  wire [ZR_AMP_TGT_W-1:0] beat_amp_qpsk = s1_cmt ? csr_amp_qpsk : act_amp_qpsk;
  wire beat_qpsk = beat_fmt == ZR_FMT_QPSK[0];
  wire [ZR_AMP_TGT_W-1:0] beat_amp_target = beat_qpsk ? beat_amp_qpsk : beat_amp_qam;

  // Decide the mode and the rung in stage 2
  wire s2_vld = s2_sb[ZR_SB_VLD];
  wire s2_cmt = s2_vld & s2_sb[ZR_SB_CMT];
  wire preload = s2_cmt & s2_sb[ZR_SB_PRE];
  wire restart = s2_vld & (s2_sb[ZR_SB_REACQ] | s2_fmt_change | preload | upd_reinit_done);
  wire [ZR_CMA_BEATS_W-1:0] cnt_beat = restart ? {ZR_CMA_BEATS_W{1'b0}} : cma_cnt;
  wire rde_beat = upd_reinit_done ? s2_rde_reinit : s2_rde;
  wire [ZR_RUNG_W-1:0] rung_beat = restart ? {ZR_RUNG_W{1'b0}} : rung;
  wire [ZR_RUNG_BEATS_W-1:0] rung_cnt_beat = restart ? {ZR_RUNG_BEATS_W{1'b0}} : rung_cnt;
  wire rung_end = {1'b0, rung_cnt_beat} + 1'b1 >= {1'b0, s2_rung_len};
  wire [ZR_RUNG_W-1:0] rung_out = (s2_rung_len == {ZR_RUNG_BEATS_W{1'b0}}) ? RUNG_MAX : rung_beat;

  // Decide the mode of the beat one stage early
  wire s1_vld = s1_sb[ZR_SB_VLD];
  wire s1_fmt_change = s1_cmt & (csr_fmt != act_fmt);
  wire s1_restart = s1_vld & (s1_sb[ZR_SB_REACQ] | s1_fmt_change | (s1_cmt & s1_sb[ZR_SB_PRE]));
  wire [ZR_CMA_BEATS_W-1:0] cma_len = s1_cmt ? csr_cma_beats : act_cma_beats;
  wire len_zero = cma_len == {ZR_CMA_BEATS_W{1'b0}};
  wire len_one = cma_len <= {{(ZR_CMA_BEATS_W - 1) {1'b0}}, 1'b1};
  wire cnt_hold_rde = cma_cnt >= cma_len;
  wire cnt_inc_rde = {1'b0, cma_cnt} + 1'b1 >= {1'b0, cma_len};
  wire cnt_next_rde = s2_vld ? (restart ? len_one : cnt_inc_rde)
      : (upd_reinit_done ? len_zero : cnt_hold_rde);

  genvar slot;

  generate
    for (slot = 0; slot < ZR_UPD_LANES; slot = slot + 1) begin : g_slot
      localparam integer LANE = slot_lane(slot);
      localparam [ZR_OFF_W-1:0] LANE_OFF = LANE[ZR_OFF_W-1:0];

      // Pick a commit beat's new settings from its offset
      wire use_new = s1_cmt & (LANE_OFF >= s1_off);

      zr_err_slot u_slot (
          .clk               (clk),
          .rst_n             (rst_n),
          .slot_zxi          (mimo_xi[ZR_SMP_W*LANE+:ZR_SMP_W]),
          .slot_zxq          (mimo_xq[ZR_SMP_W*LANE+:ZR_SMP_W]),
          .slot_zyi          (mimo_yi[ZR_SMP_W*LANE+:ZR_SMP_W]),
          .slot_zyq          (mimo_yq[ZR_SMP_W*LANE+:ZR_SMP_W]),
          .slot_new_s1       (use_new),
          .csr_fmt           (csr_fmt),
          .csr_cma_r2        (csr_cma_r2),
          .csr_qpsk_r2       (csr_qpsk_r2),
          .csr_qam_r2a       (csr_qam_r2a),
          .csr_qam_r2b       (csr_qam_r2b),
          .csr_qam_r2c       (csr_qam_r2c),
          .csr_qam_thr_lo    (csr_qam_thr_lo),
          .csr_qam_thr_hi    (csr_qam_thr_hi),
          .act_fmt           (act_fmt),
          .act_cma_r2        (act_cma_r2),
          .act_qpsk_r2       (act_qpsk_r2),
          .act_qam_r2a       (act_qam_r2a),
          .act_qam_r2b       (act_qam_r2b),
          .act_qam_r2c       (act_qam_r2c),
          .act_qam_thr_lo    (act_qam_thr_lo),
          .act_qam_thr_hi    (act_qam_thr_hi),
          .slot_rde_s2       (s2_rde),
          .slot_rde_reinit_s2(s2_rde_reinit),
          .slot_reinit_done  (upd_reinit_done),
          .slot_x_offset     (x_offset),
          .slot_y_offset     (y_offset),
          .slot_exi          (err_xi[ZR_ERR_W*slot+:ZR_ERR_W]),
          .slot_exq          (err_xq[ZR_ERR_W*slot+:ZR_ERR_W]),
          .slot_eyi          (err_yi[ZR_ERR_W*slot+:ZR_ERR_W]),
          .slot_eyq          (err_yq[ZR_ERR_W*slot+:ZR_ERR_W]),
          .slot_xq_s3        (s3_xq[Q_W*slot+:Q_W]),
          .slot_xq_sq_s3     (s3_xq_sq[Q_SQ_W*slot+:Q_SQ_W]),
          .slot_yq_s3        (s3_yq[Q_W*slot+:Q_W]),
          .slot_yq_sq_s3     (s3_yq_sq[Q_SQ_W*slot+:Q_SQ_W])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_ep[ZR_EPOCH_W*slot+:ZR_EPOCH_W] <= {ZR_EPOCH_W{1'b0}};
        end else begin
          s1_ep[ZR_EPOCH_W*slot+:ZR_EPOCH_W] <= mimo_ep[ZR_EPOCH_W*LANE+:ZR_EPOCH_W];
        end
      end
    end
  endgenerate

  // Delay sideband, epochs and mode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_sb <= {ZR_SB_W{1'b0}};
      s2_sb <= {ZR_SB_W{1'b0}};
      s3_sb <= {ZR_SB_W{1'b0}};
      s4_sb <= {ZR_SB_W{1'b0}};
      err_sb <= {ZR_SB_W{1'b0}};
      s2_ep <= {EP_BUS_W{1'b0}};
      s3_ep <= {EP_BUS_W{1'b0}};
      s4_ep <= {EP_BUS_W{1'b0}};
      err_ep <= {EP_BUS_W{1'b0}};
      s3_rde <= 1'b0;
      s4_rde <= 1'b0;
      err_rde <= 1'b0;
      s3_rung <= {ZR_RUNG_W{1'b0}};
      s4_rung <= {ZR_RUNG_W{1'b0}};
      err_rung <= {ZR_RUNG_W{1'b0}};
      s3_amp_vld <= 1'b0;
      s3_amp_restart <= 1'b0;
      s3_amp_shift <= {ZR_AMP_SHIFT_W{1'b0}};
      s3_amp_target <= {ZR_AMP_TGT_W{1'b0}};
      s2_fmt_change <= 1'b0;
      s2_rde <= RST_RDE;
      s2_rde_reinit <= RST_RDE;
      s2_rung_len <= ZR_RST_RUNG_BEATS[ZR_RUNG_BEATS_W-1:0];
      s2_amp_shift <= ZR_RST_AMP_SHIFT[ZR_AMP_SHIFT_W-1:0];
      s2_amp_target <= ZR_RST_AMP_QAM[ZR_AMP_TGT_W-1:0];
    end else begin
      s1_sb <= mimo_sb;
      s2_sb <= s1_sb;
      s3_sb <= s2_sb;
      s4_sb <= s3_sb;
      err_sb <= s4_sb;
      s2_ep <= s1_ep;
      s3_ep <= s2_ep;
      s4_ep <= s3_ep;
      err_ep <= s4_ep;
      s3_rde <= rde_beat;
      s4_rde <= s3_rde;
      err_rde <= s4_rde;
      s3_rung <= rung_out;
      s4_rung <= s3_rung;
      err_rung <= s4_rung;
      s3_amp_vld <= s2_vld;
      s3_amp_restart <= restart;
      s3_amp_shift <= s2_amp_shift;
      s3_amp_target <= s2_amp_target;
      s2_fmt_change <= s1_fmt_change;
      s2_rde <= s1_restart ? len_zero : cnt_next_rde;
      s2_rde_reinit <= s1_vld ? len_zero : cnt_next_rde;
      s2_rung_len <= s1_cmt ? csr_rung_beats : act_rung_beats;
      s2_amp_shift <= beat_amp_shift;
      s2_amp_target <= beat_amp_target;
    end
  end

  // Count the beats of each rung since the last restart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rung     <= {ZR_RUNG_W{1'b0}};
      rung_cnt <= {ZR_RUNG_BEATS_W{1'b0}};
    end else if (s2_vld) begin
      if (rung_beat == RUNG_MAX || s2_rung_len == {ZR_RUNG_BEATS_W{1'b0}}) begin
        rung     <= rung_beat;
        rung_cnt <= rung_cnt_beat;
      end else if (rung_end) begin
        rung     <= rung_beat + 1'b1;
        rung_cnt <= {ZR_RUNG_BEATS_W{1'b0}};
      end else begin
        rung     <= rung_beat;
        rung_cnt <= rung_cnt_beat + 1'b1;
      end
    end
  end

  // Amplitude loop of each output
  zr_err_amp u_amp_x (
      .clk        (clk),
      .rst_n      (rst_n),
      .amp_q      (s3_xq),
      .amp_q_sq   (s3_xq_sq),
      .amp_vld    (s3_amp_vld),
      .amp_restart(s3_amp_restart),
      .amp_shift  (s3_amp_shift),
      .amp_target (s3_amp_target),
      .amp_offset (x_offset)
  );

  zr_err_amp u_amp_y (
      .clk        (clk),
      .rst_n      (rst_n),
      .amp_q      (s3_yq),
      .amp_q_sq   (s3_yq_sq),
      .amp_vld    (s3_amp_vld),
      .amp_restart(s3_amp_restart),
      .amp_shift  (s3_amp_shift),
      .amp_target (s3_amp_target),
      .amp_offset (y_offset)
  );

  // Count valid beats since the last restart
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cma_cnt <= {ZR_CMA_BEATS_W{1'b0}};
    end else if (s2_vld) begin
      cma_cnt <= (cnt_beat == CMA_CNT_MAX) ? cnt_beat : cnt_beat + 1'b1;
    end else if (upd_reinit_done) begin
      cma_cnt <= {ZR_CMA_BEATS_W{1'b0}};
    end
  end

  // Load the active settings as the commit beat leaves stage 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_fmt        <= ZR_RST_FMT[0];
      act_cma_beats  <= ZR_RST_CMA_BEATS[ZR_CMA_BEATS_W-1:0];
      act_cma_r2     <= ZR_RST_CMA_R2[ZR_R2_W-1:0];
      act_qpsk_r2    <= ZR_RST_QPSK_R2[ZR_R2_W-1:0];
      act_qam_r2a    <= ZR_RST_QAM_R2A[ZR_R2_W-1:0];
      act_qam_r2b    <= ZR_RST_QAM_R2B[ZR_R2_W-1:0];
      act_qam_r2c    <= ZR_RST_QAM_R2C[ZR_R2_W-1:0];
      act_qam_thr_lo <= ZR_RST_QAM_THR_LO[ZR_R2_W-1:0];
      act_qam_thr_hi <= ZR_RST_QAM_THR_HI[ZR_R2_W-1:0];
      act_amp_shift  <= ZR_RST_AMP_SHIFT[ZR_AMP_SHIFT_W-1:0];
      act_amp_qam    <= ZR_RST_AMP_QAM[ZR_AMP_TGT_W-1:0];
      act_amp_qpsk   <= ZR_RST_AMP_QPSK[ZR_AMP_TGT_W-1:0];
      act_rung_beats <= ZR_RST_RUNG_BEATS[ZR_RUNG_BEATS_W-1:0];
    end else if (s1_cmt) begin
      act_fmt        <= csr_fmt;
      act_cma_beats  <= csr_cma_beats;
      act_cma_r2     <= csr_cma_r2;
      act_qpsk_r2    <= csr_qpsk_r2;
      act_qam_r2a    <= csr_qam_r2a;
      act_qam_r2b    <= csr_qam_r2b;
      act_qam_r2c    <= csr_qam_r2c;
      act_qam_thr_lo <= csr_qam_thr_lo;
      act_qam_thr_hi <= csr_qam_thr_hi;
      act_amp_shift  <= csr_amp_shift;
      act_amp_qam    <= csr_amp_qam;
      act_amp_qpsk   <= csr_amp_qpsk;
      act_rung_beats <= csr_rung_beats;
    end
  end

endmodule
