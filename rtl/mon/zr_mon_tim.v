// Timing lock from the fine-phase activity

module zr_mon_tim (
    clk,
    rst_n,
    tr_fine,
    tr_sat,
    tr_sb,
    blk,
    tr_thr,
    lock_n,
    unlock_n,
    mon_tr_act,
    mon_tim_lock
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer FINE_W = 16;
  localparam integer DIFF_W = FINE_W + 3;
  localparam integer TERM_W = FINE_W + 2;
  localparam integer SUM_W = 36;
  localparam integer ACT_W = 16;

  input wire clk;
  input wire rst_n;
  input wire [FINE_W-1:0] tr_fine;
  input wire tr_sat;
  input wire [ZR_SB_W-1:0] tr_sb;
  input wire [ZR_MON_BLK_W-1:0] blk;
  input wire [ZR_MON_THR_W-1:0] tr_thr;
  input wire [ZR_MON_CNT_W-1:0] lock_n;
  input wire [ZR_MON_CNT_W-1:0] unlock_n;
  output wire [ACT_W-1:0] mon_tr_act;
  output wire mon_tim_lock;

  // Fine-phase history since the last restart
  reg signed  [      FINE_W-1:0] mu1_q;
  reg signed  [      FINE_W-1:0] mu2_q;
  reg         [             1:0] hist_q;
  wire                           beat_vld;
  wire                           beat_restart;
  wire signed [      DIFF_W-1:0] second;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      DIFF_W-1:0] second_abs;
  /* verilator lint_on UNUSEDSIGNAL */

  // Term stage
  reg         [      TERM_W-1:0] term1_q;
  reg                            vld1_q;
  reg                            restart1_q;
  reg                            sat1_q;

  // Block stage
  wire                           first;
  wire                           last;
  wire        [ZR_MON_BLK_W-1:0] shift;
  reg         [       SUM_W-1:0] sum_q;
  reg                            sat_seen_q;
  reg         [ZR_MON_THR_W-1:0] block_thr_q;
  wire        [       SUM_W-1:0] sum_next;
  wire                           sat_next;

  // Result stage
  reg                            done2_q;
  reg         [       SUM_W-1:0] total2_q;
  reg                            sat2_q;
  reg         [ZR_MON_BLK_W-1:0] shift2_q;
  reg         [ZR_MON_THR_W-1:0] thr2_q;
  wire        [       SUM_W-1:0] mean;
  wire        [       ACT_W-1:0] act;
  reg         [       ACT_W-1:0] act_q;

  assign beat_vld = tr_sb[ZR_SB_VLD];
  assign beat_restart = beat_vld && tr_sb[ZR_SB_REACQ];

  // Form the second difference of the fine phase
  assign second = $signed(
      {{(DIFF_W - FINE_W) {tr_fine[FINE_W-1]}}, tr_fine}
  ) - ($signed(
      {{(DIFF_W - FINE_W) {mu1_q[FINE_W-1]}}, mu1_q}
  ) <<< 1) + $signed(
      {{(DIFF_W - FINE_W) {mu2_q[FINE_W-1]}}, mu2_q}
  );
  assign second_abs = second[DIFF_W-1] ? -second : second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mu1_q      <= {FINE_W{1'b0}};
      mu2_q      <= {FINE_W{1'b0}};
      hist_q     <= 2'd0;
      term1_q    <= {TERM_W{1'b0}};
      vld1_q     <= 1'b0;
      restart1_q <= 1'b0;
      sat1_q     <= 1'b0;
    end else begin
      vld1_q     <= beat_vld;
      restart1_q <= beat_restart;
      sat1_q     <= beat_vld && tr_sat;
      if (beat_vld) begin
        mu1_q <= tr_fine;
        mu2_q <= beat_restart ? tr_fine : mu1_q;
        if (beat_restart) begin
          hist_q <= 2'd1;
        end else if (hist_q != 2'd2) begin
          hist_q <= hist_q + 2'd1;
        end
        term1_q <= (!beat_restart && (hist_q == 2'd2)) ? second_abs[TERM_W-1:0] : {TERM_W{1'b0}};
      end else begin
        term1_q <= {TERM_W{1'b0}};
      end
    end
  end

  // Sum the terms over the block
  zr_mon_block u_block (
      .clk    (clk),
      .rst_n  (rst_n),
      .take   (vld1_q),
      .restart(restart1_q),
      .discard(1'b0),
      .blk    (blk),
      .first  (first),
      .last   (last),
      .shift  (shift)
  );

  assign sum_next = (first ? {SUM_W{1'b0}} : sum_q) + {{(SUM_W - TERM_W) {1'b0}}, term1_q};
  assign sat_next = (first ? 1'b0 : sat_seen_q) || sat1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_q       <= {SUM_W{1'b0}};
      sat_seen_q  <= 1'b0;
      block_thr_q <= ZR_RST_MON_TR_THR[ZR_MON_THR_W-1:0];
      done2_q     <= 1'b0;
      total2_q    <= {SUM_W{1'b0}};
      sat2_q      <= 1'b0;
      shift2_q    <= {ZR_MON_BLK_W{1'b0}};
      thr2_q      <= {ZR_MON_THR_W{1'b0}};
    end else begin
      done2_q <= last && !restart1_q;
      if (vld1_q) begin
        sum_q      <= sum_next;
        sat_seen_q <= sat_next;
        if (first) begin
          block_thr_q <= tr_thr;
        end
      end
      if (last) begin
        total2_q <= sum_next;
        sat2_q   <= sat_next;
        shift2_q <= shift;
        thr2_q   <= first ? tr_thr : block_thr_q;
      end
    end
  end

  // Scale the activity to one beat and judge the block
  assign mean = total2_q >> shift2_q;
  assign act  = (mean[SUM_W-1:ACT_W] != {(SUM_W - ACT_W) {1'b0}}) ? {ACT_W{1'b1}} : mean[ACT_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_q <= {ACT_W{1'b0}};
    end else if (done2_q) begin
      act_q <= act;
    end
  end

  zr_mon_lock u_lock (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (restart1_q),
      .eval    (done2_q),
      .good    ((act <= thr2_q) && !sat2_q),
      .lock_n  (lock_n),
      .unlock_n(unlock_n),
      .lock    (mon_tim_lock)
  );

  assign mon_tr_act = act_q;

endmodule
