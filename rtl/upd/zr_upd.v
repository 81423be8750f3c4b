// Tap register and update

module zr_upd (
    clk,
    rst_n,
    csr_sb,
    win_xi,
    win_xq,
    win_yi,
    win_yq,
    win_sb,
    win_alt_xi,
    win_alt_xq,
    win_alt_yi,
    win_alt_yq,
    err_xi,
    err_xq,
    err_yi,
    err_yq,
    err_sb,
    err_ep,
    err_rung,
    csr_upd_msel,
    csr_upd_step,
    csr_upd_start,
    csr_upd_freeze,
    csr_upd_leak,
    csr_upd_spike,
    csr_snap,
    csr_tap_addr,
    csr_tap_we,
    csr_tap_wdata,
    upd_taps,
    upd_taps_ep,
    upd_taps_pre,
    upd_taps_off,
    upd_tap_rdata,
    upd_snap_seq,
    upd_epoch,
    upd_sat_cnt,
    mon_sing_req,
    upd_reinit_busy,
    upd_reinit_done,
    upd_reinit_sat
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_slot_fn.vh"
  `include "zr_taps.vh"

  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer ERR_BUS_W = ZR_UPD_LANES * ZR_ERR_W;
  localparam integer EP_BUS_W = ZR_UPD_LANES * ZR_EPOCH_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_COEF_W;
  localparam integer SLOT_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer SLOT_BUS_W = ZR_UPD_LANES * SLOT_W;
  localparam integer EV_DLY = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST - 1;
  localparam integer SHIFT_W = 5;
  localparam integer SHIFT_MAX = 18;
  localparam integer LOG_U = (ZR_UPD_LANES >= 8) ? 3 : 2;
  localparam integer SAT_FLAGS = 2 * ZR_NCOEF + 4;
  localparam integer SAT_CNT_W = 8;
  localparam [SHIFT_W-1:0] SHIFT_TOP = SHIFT_MAX[SHIFT_W-1:0];
  localparam integer REINIT_CNT_W = 7;
  localparam [SHIFT_W-1:0] SHIFT_SUM = SHIFT_TOP - LOG_U[SHIFT_W-1:0];
  localparam integer CENTRE = (ZR_NTAPS - 1) / 2;
  localparam integer CENTRE_XX = ZR_NTAPS * ZR_FILT_XX + CENTRE;
  localparam integer CENTRE_YY = ZR_NTAPS * ZR_FILT_YY + CENTRE;

  input wire clk;
  input wire rst_n;
  input wire [ZR_SB_W-1:0] csr_sb;
  input wire [WIN_BUS_W-1:0] win_xi;
  input wire [WIN_BUS_W-1:0] win_xq;
  input wire [WIN_BUS_W-1:0] win_yi;
  input wire [WIN_BUS_W-1:0] win_yq;
  input wire [ZR_SB_W-1:0] win_sb;
  input wire [WIN_BUS_W-1:0] win_alt_xi;
  input wire [WIN_BUS_W-1:0] win_alt_xq;
  input wire [WIN_BUS_W-1:0] win_alt_yi;
  input wire [WIN_BUS_W-1:0] win_alt_yq;
  input wire [ERR_BUS_W-1:0] err_xi;
  input wire [ERR_BUS_W-1:0] err_xq;
  input wire [ERR_BUS_W-1:0] err_yi;
  input wire [ERR_BUS_W-1:0] err_yq;
  input wire [ZR_SB_W-1:0] err_sb;
  input wire [EP_BUS_W-1:0] err_ep;
  input wire [ZR_RUNG_W-1:0] err_rung;
  input wire [ZR_MSEL_W-1:0] csr_upd_msel;
  input wire [ZR_STEP_W-1:0] csr_upd_step;
  input wire [ZR_STEP_W-1:0] csr_upd_start;
  input wire [ZR_NFILT-1:0] csr_upd_freeze;
  input wire [ZR_LEAK_W-1:0] csr_upd_leak;
  input wire [ZR_TAP_W-1:0] csr_upd_spike;
  input wire csr_snap;
  input wire [6:0] csr_tap_addr;
  input wire csr_tap_we;
  input wire [ZR_COEF_W-1:0] csr_tap_wdata;
  output wire [ZR_TAPBUS_W-1:0] upd_taps;
  output wire [ZR_EPOCH_W-1:0] upd_taps_ep;
  output reg upd_taps_pre;
  output reg [ZR_OFF_W-1:0] upd_taps_off;
  output wire [ZR_COEF_W-1:0] upd_tap_rdata;
  output wire [15:0] upd_snap_seq;
  output wire [ZR_EPOCH_W-1:0] upd_epoch;
  output reg [SAT_CNT_W-1:0] upd_sat_cnt;
  input wire mon_sing_req;
  output wire upd_reinit_busy;
  output reg upd_reinit_done;
  output reg [REINIT_CNT_W-1:0] upd_reinit_sat;

  // Slot i is averaged when it is a multiple of U / m
  function automatic slot_picked;
    input integer slot;
    input [ZR_MSEL_W-1:0] msel;
    integer stride_log;
    begin
      stride_log  = LOG_U - {{(32 - ZR_MSEL_W) {1'b0}}, msel};
      slot_picked = (stride_log <= 0) || ((slot % (1 << stride_log)) == 0);
    end
  endfunction

  reg [ZR_EPOCH_W-1:0] epoch;

  // Delay the tap events from the input beat
  reg [ZR_SB_W*EV_DLY-1:0] ev_line;
  wire [ZR_SB_W-1:0] ev_sb = ev_line[ZR_SB_W*(EV_DLY-1)+:ZR_SB_W];
  wire ev_vld = ev_sb[ZR_SB_VLD];
  wire ev_cmt = ev_vld & ev_sb[ZR_SB_CMT];
  wire ev_reacq = ev_vld & ev_sb[ZR_SB_REACQ];
  wire ev_pre = ev_cmt & ev_sb[ZR_SB_PRE] & !ev_reacq;
  wire event_now = ev_reacq | ev_pre;

  // Decode the event of the next cycle for the reinit cancel
  wire [ZR_SB_W-1:0] ev_next_sb = ev_line[ZR_SB_W*(EV_DLY-2)+:ZR_SB_W];
  wire ev_next_vld = ev_next_sb[ZR_SB_VLD];
  wire ev_next_reacq = ev_next_vld & ev_next_sb[ZR_SB_REACQ];
  wire ev_next_pre = ev_next_vld & ev_next_sb[ZR_SB_CMT] & ev_next_sb[ZR_SB_PRE] & !ev_next_reacq;
  wire event_next = ev_next_reacq | ev_next_pre;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_line <= {(ZR_SB_W * EV_DLY) {1'b0}};
    end else begin
      ev_line <= {ev_line[ZR_SB_W*(EV_DLY-1)-1:0], csr_sb};
    end
  end

  // Delay the window and select the window of each update slot
  wire [SLOT_BUS_W-1:0] slot_xi_q;
  wire [SLOT_BUS_W-1:0] slot_xq_q;
  wire [SLOT_BUS_W-1:0] slot_yi_q;
  wire [SLOT_BUS_W-1:0] slot_yq_q;

  zr_upd_win u_win (
      .clk       (clk),
      .rst_n     (rst_n),
      .win_xi    (win_xi),
      .win_xq    (win_xq),
      .win_yi    (win_yi),
      .win_yq    (win_yq),
      .win_sb    (win_sb),
      .win_alt_xi(win_alt_xi),
      .win_alt_xq(win_alt_xq),
      .win_alt_yi(win_alt_yi),
      .win_alt_yq(win_alt_yq),
      .slot_xi_q (slot_xi_q),
      .slot_xq_q (slot_xq_q),
      .slot_yi_q (slot_yi_q),
      .slot_yq_q (slot_yq_q)
  );

  // Active settings
  reg [ZR_MSEL_W-1:0] act_msel;
  reg [ZR_STEP_W-1:0] act_step;
  reg [ZR_STEP_W-1:0] act_start;
  reg [ZR_NFILT-1:0] act_freeze;
  reg [ZR_LEAK_W-1:0] act_leak;
  reg [ZR_TAP_W-1:0] act_spike;

  wire err_vld = err_sb[ZR_SB_VLD];
  wire err_cmt = err_vld & err_sb[ZR_SB_CMT];
  wire [ZR_OFF_W-1:0] err_off = err_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_msel   <= ZR_RST_MSEL[ZR_MSEL_W-1:0];
      act_step   <= ZR_RST_STEP[ZR_STEP_W-1:0];
      act_start  <= ZR_RST_START_STEP[ZR_STEP_W-1:0];
      act_freeze <= ZR_RST_FREEZE[ZR_NFILT-1:0];
      act_leak   <= ZR_RST_LEAK[ZR_LEAK_W-1:0];
      act_spike  <= ZR_RST_SPIKE[ZR_TAP_W-1:0];
    end else begin
      if (err_cmt) begin
        act_msel   <= csr_upd_msel;
        act_step   <= csr_upd_step;
        act_start  <= csr_upd_start;
        act_freeze <= csr_upd_freeze;
        act_leak   <= csr_upd_leak;
      end
      if (ev_cmt) begin
        act_spike <= csr_upd_spike;
      end
    end
  end

  genvar slot;
  genvar filt;

  // Sort the slots into the old and the new setting group
  wire [ZR_UPD_LANES-1:0] slot_new;
  wire [ZR_UPD_LANES-1:0] slot_live;
  wire [ZR_UPD_LANES*ZR_NFILT-1:0] sum_a_en;
  wire [ZR_UPD_LANES*ZR_NFILT-1:0] sum_b_en;

  generate
    for (slot = 0; slot < ZR_UPD_LANES; slot = slot + 1) begin : g_slot
      localparam integer LANE = slot_lane(slot);
      localparam [ZR_OFF_W-1:0] LANE_OFF = LANE[ZR_OFF_W-1:0];

      wire ep_ok = err_ep[ZR_EPOCH_W*slot+:ZR_EPOCH_W] == epoch;
      wire picked_a = slot_picked(slot, act_msel);
      wire picked_b = slot_picked(slot, csr_upd_msel);

      assign slot_new[slot]  = err_cmt & (LANE_OFF >= err_off);
      assign slot_live[slot] = err_vld & ep_ok;

      for (filt = 0; filt < ZR_NFILT; filt = filt + 1) begin : g_filt
        assign sum_a_en[ZR_UPD_LANES*filt+slot] = slot_live[slot] & !slot_new[slot] & picked_a
            & !act_freeze[filt];
        assign sum_b_en[ZR_UPD_LANES*filt+slot] = slot_live[slot] & slot_new[slot] & picked_b
            & !csr_upd_freeze[filt];
      end
    end
  endgenerate

  // Carry the beat's own scaling, leakage and hold down the pipeline
  wire last_new = slot_new[ZR_UPD_LANES-1];

  // Climb the step ladder from the start step to the final step
  wire [ZR_STEP_W:0] rung_ext = {{(ZR_STEP_W + 1 - ZR_RUNG_W) {1'b0}}, err_rung};
  wire [ZR_STEP_W:0] rung_step_a = {1'b0, act_start} + rung_ext;
  wire [ZR_STEP_W:0] rung_step_b = {1'b0, csr_upd_start} + rung_ext;
  wire rung_low_a = rung_step_a < {1'b0, act_step};
  wire rung_low_b = rung_step_b < {1'b0, csr_upd_step};
  wire [ZR_STEP_W-1:0] step_a = rung_low_a ? rung_step_a[ZR_STEP_W-1:0] : act_step;
  wire [ZR_STEP_W-1:0] step_b = rung_low_b ? rung_step_b[ZR_STEP_W-1:0] : csr_upd_step;
  wire [SHIFT_W-1:0] shift_a = SHIFT_SUM - {{(SHIFT_W - ZR_STEP_W) {1'b0}}, step_a};
  wire [SHIFT_W-1:0] shift_b = SHIFT_SUM - {{(SHIFT_W - ZR_STEP_W) {1'b0}}, step_b};

  reg [SHIFT_W-1:0] s1_shift_a;
  reg [SHIFT_W-1:0] s1_shift_b;
  reg [ZR_LEAK_W-1:0] s1_leak;
  reg [ZR_LEAK_W-1:0] s2_leak;
  reg [ZR_NFILT-1:0] s1_hold;
  reg [ZR_NFILT-1:0] s2_hold;
  reg [ZR_NFILT-1:0] s3_hold;
  reg [ZR_NFILT-1:0] s4_hold;
  reg s1_apply;
  reg s2_apply;
  reg s3_apply;
  reg s4_apply;
  reg [ZR_EPOCH_W-1:0] s1_tag;
  reg [ZR_EPOCH_W-1:0] s2_tag;
  reg [ZR_EPOCH_W-1:0] s3_tag;
  reg [ZR_EPOCH_W-1:0] s4_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_shift_a <= {SHIFT_W{1'b0}};
      s1_shift_b <= {SHIFT_W{1'b0}};
      s1_leak    <= {ZR_LEAK_W{1'b0}};
      s2_leak    <= {ZR_LEAK_W{1'b0}};
      s1_hold    <= {ZR_NFILT{1'b0}};
      s2_hold    <= {ZR_NFILT{1'b0}};
      s3_hold    <= {ZR_NFILT{1'b0}};
      s4_hold    <= {ZR_NFILT{1'b0}};
      s1_apply   <= 1'b0;
      s2_apply   <= 1'b0;
      s3_apply   <= 1'b0;
      s4_apply   <= 1'b0;
      s1_tag     <= {ZR_EPOCH_W{1'b0}};
      s2_tag     <= {ZR_EPOCH_W{1'b0}};
      s3_tag     <= {ZR_EPOCH_W{1'b0}};
      s4_tag     <= {ZR_EPOCH_W{1'b0}};
    end else begin
      s1_shift_a <= shift_a;
      s1_shift_b <= shift_b;
      s1_leak    <= last_new ? csr_upd_leak : act_leak;
      s2_leak    <= s1_leak;
      s1_hold    <= last_new ? csr_upd_freeze : act_freeze;
      s2_hold    <= s1_hold;
      s3_hold    <= s2_hold;
      s4_hold    <= s3_hold;
      s1_apply   <= slot_live[ZR_UPD_LANES-1];
      s2_apply   <= s1_apply;
      s3_apply   <= s2_apply;
      s4_apply   <= s3_apply;
      s1_tag     <= epoch;
      s2_tag     <= s1_tag;
      s3_tag     <= s2_tag;
      s4_tag     <= s3_tag;
    end
  end

  // Y reinit engine
  wire reinit_write;
  wire [2*SLICE_W-1:0] reinit_taps;
  wire [REINIT_CNT_W-1:0] reinit_sat;

  zr_upd_reinit u_reinit (
      .clk        (clk),
      .rst_n      (rst_n),
      .x_taps     (upd_taps[0+:2*SLICE_W]),
      .req        (mon_sing_req),
      .cancel_next(event_next),
      .busy       (upd_reinit_busy),
      .write      (reinit_write),
      .y_taps     (reinit_taps),
      .sat_cnt    (reinit_sat)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_reinit_done <= 1'b0;
      upd_reinit_sat  <= {REINIT_CNT_W{1'b0}};
    end else begin
      upd_reinit_done <= reinit_write;
      upd_reinit_sat  <= reinit_write ? reinit_sat : {REINIT_CNT_W{1'b0}};
    end
  end

  // Discard the update if an event moved the epoch since it was checked
  wire upd_live = s4_apply & (s4_tag == epoch) & !event_now & !reinit_write;

  // Tap events
  wire [ZR_TAPBUS_W-1:0] pre_taps;
  wire [ZR_TAPBUS_W-1:0] start_taps;
  wire [ZR_TAPBUS_W-1:0] event_taps = ev_reacq ? start_taps : pre_taps;
  wire [ZR_TAPBUS_W-1:0] load_taps = event_now ? event_taps
      : {reinit_taps, event_taps[0+:2*SLICE_W]};
  wire [1:0] start_sat;
  wire [1:0] host_sat;
  reg [1:0] spike_sat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch        <= {ZR_EPOCH_W{1'b0}};
      upd_taps_pre <= 1'b0;
      upd_taps_off <= {ZR_OFF_W{1'b0}};
      spike_sat    <= 2'b00;
    end else begin
      if (event_now | reinit_write) begin
        epoch <= epoch + 1'b1;
      end
      upd_taps_pre <= ev_pre;
      upd_taps_off <= ev_pre ? ev_sb[ZR_SB_OFF_LSB+:ZR_OFF_W] : {ZR_OFF_W{1'b0}};
      spike_sat    <= ev_reacq ? start_sat : 2'b00;
    end
  end

  assign upd_epoch   = epoch;
  assign upd_taps_ep = epoch;

  // Filter slices
  wire [2*ZR_NCOEF-1:0] tap_sat;

  generate
    for (filt = 0; filt < ZR_NFILT; filt = filt + 1) begin : g_slice
      localparam integer OUT_Y = (filt >= ZR_FILT_YX) ? 1 : 0;
      localparam integer IN_Y = (filt == ZR_FILT_XY) || (filt == ZR_FILT_YY) ? 1 : 0;

      zr_upd_slice #(
          .FILT(filt)
      ) u_slice (
          .clk      (clk),
          .rst_n    (rst_n),
          .err_re   ((OUT_Y != 0) ? err_yi : err_xi),
          .err_im   ((OUT_Y != 0) ? err_yq : err_xq),
          .slot_re  ((IN_Y != 0) ? slot_yi_q : slot_xi_q),
          .slot_im  ((IN_Y != 0) ? slot_yq_q : slot_xq_q),
          .sum_a_en (sum_a_en[ZR_UPD_LANES*filt+:ZR_UPD_LANES]),
          .sum_b_en (sum_b_en[ZR_UPD_LANES*filt+:ZR_UPD_LANES]),
          .shift_a  (s1_shift_a),
          .shift_b  (s1_shift_b),
          .leak     (s2_leak),
          .upd_en   (upd_live & !s4_hold[filt]),
          .load_en  (event_now | (reinit_write & (OUT_Y != 0))),
          .load_taps(load_taps[SLICE_W*filt+:SLICE_W]),
          .taps     (upd_taps[SLICE_W*filt+:SLICE_W]),
          .sat      (tap_sat[2*ZR_NTAPS*filt+:2*ZR_NTAPS])
      );
    end
  endgenerate

  // Preload buffer and snapshot
  zr_upd_host u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_snap     (csr_snap),
      .csr_tap_addr (csr_tap_addr),
      .csr_tap_we   (csr_tap_we),
      .csr_tap_wdata(csr_tap_wdata),
      .taps         (upd_taps),
      .pre_taps     (pre_taps),
      .host_sat     (host_sat),
      .upd_tap_rdata(upd_tap_rdata),
      .upd_snap_seq (upd_snap_seq)
  );

  // Start set
  // The start set stays outside the host tile, because its centre spike is
  // combinational from the active spike and would pass through a tile port
  // into the tap load.
  reg started;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (ev_pre) begin
      started <= 1'b1;
    end
  end

  genvar coef;

  generate
    for (coef = 0; coef < ZR_NCOEF; coef = coef + 1) begin : g_start
      localparam integer BW = {28'd0, ZR_TAP_BW[4*coef+:4]};
      localparam integer D = {28'd0, ZR_TAP_D[4*coef+:4]};
      localparam integer TAP_W = 1 + BW - D;
      localparam integer CENTRE_TAP = ((coef == CENTRE_XX) || (coef == CENTRE_YY)) ? 1 : 0;

      reg  [TAP_W-1:0] start_re;
      reg  [TAP_W-1:0] start_im;
      wire [TAP_W-1:0] spike_re;

      // Centre spike of the default start set
      if (CENTRE_TAP != 0) begin : g_spike
        localparam integer TAP_MAX = (1 << (TAP_W - 1)) - 1;
        localparam integer TAP_MIN = -(1 << (TAP_W - 1));
        localparam signed [ZR_TAP_W-1:0] SPIKE_MAX = TAP_MAX[ZR_TAP_W-1:0];
        localparam signed [ZR_TAP_W-1:0] SPIKE_MIN = TAP_MIN[ZR_TAP_W-1:0];
        localparam integer SHIFT = ZR_TAP_FRAC - BW;

        wire signed [ZR_TAP_W-1:0] spike_rnd;
        wire spike_hi = spike_rnd > SPIKE_MAX;
        wire spike_lo = spike_rnd < SPIKE_MIN;

        zr_upd_rsym #(
            .VALUE_W(ZR_TAP_W),
            .SHIFT_W(4)
        ) u_spike (
            .value (act_spike),
            .shift (SHIFT[3:0]),
            .result(spike_rnd)
        );

        assign spike_re = spike_hi ? SPIKE_MAX[TAP_W-1:0] :
            spike_lo ? SPIKE_MIN[TAP_W-1:0] : spike_rnd[TAP_W-1:0];
        assign start_sat[(coef==CENTRE_XX)?0 : 1] = (spike_hi | spike_lo) & !started;
      end else begin : g_zero
        assign spike_re = {TAP_W{1'b0}};
      end

      // Load the preload, read only once started is set
      always @(posedge clk) begin
        if (ev_pre) begin
          start_re <= pre_taps[ZR_COEF_W*coef+:TAP_W];
          start_im <= pre_taps[ZR_COEF_W*coef+ZR_TAP_W+:TAP_W];
        end
      end

      assign start_taps[ZR_COEF_W*coef+:ZR_COEF_W] = started ? {
        {(ZR_TAP_W - TAP_W) {start_im[TAP_W-1]}},
        start_im,
        {(ZR_TAP_W - TAP_W) {start_re[TAP_W-1]}},
        start_re
      } : {{ZR_TAP_W{1'b0}}, {(ZR_TAP_W - TAP_W) {spike_re[TAP_W-1]}}, spike_re};
    end
  endgenerate

  // Count the saturated parts of the last write
  wire [SAT_FLAGS-1:0] sat_flags = {spike_sat, host_sat, tap_sat};
  reg [SAT_CNT_W-1:0] sat_sum;
  integer flag;

  always @* begin
    sat_sum = {1'b0, upd_reinit_sat};
    for (flag = 0; flag < SAT_FLAGS; flag = flag + 1) begin
      sat_sum = sat_sum + {{(SAT_CNT_W - 1) {1'b0}}, sat_flags[flag]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_sat_cnt <= {SAT_CNT_W{1'b0}};
    end else begin
      upd_sat_cnt <= sat_sum;
    end
  end

endmodule
