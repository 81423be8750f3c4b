// Register block checker

module zr_csr_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    pslverr,
    irq,
    csr_sb,
    dmap_sb,
    csr_snap,
    csr_tap_we,
    locked,
    settings,
    cmt_idx,
    upd_msel,
    mon_los
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int L = ZR_LANES;
  localparam int SETTINGS_W = 512;

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic pready;
  input logic pslverr;
  input logic irq;
  input logic [ZR_SB_W-1:0] csr_sb;
  input logic [ZR_SB_W-1:0] dmap_sb;
  input logic csr_snap;
  input logic csr_tap_we;
  input logic locked;
  input logic [SETTINGS_W-1:0] settings;
  input logic [ZR_IDX_W-1:0] cmt_idx;
  input logic [ZR_MSEL_W-1:0] upd_msel;
  input logic mon_los;

  logic sb_vld;
  logic sb_cmt;
  logic sb_scmt;
  logic sb_reacq;
  logic sb_pre;
  logic [ZR_OFF_W-1:0] sb_off;
  logic [ZR_SOFF_W-1:0] sb_soff;
  logic drain;

  assign sb_vld = csr_sb[ZR_SB_VLD];
  assign sb_cmt = csr_sb[ZR_SB_CMT];
  assign sb_scmt = csr_sb[ZR_SB_SCMT];
  assign sb_reacq = csr_sb[ZR_SB_REACQ];
  assign sb_pre = csr_sb[ZR_SB_PRE];
  assign sb_off = csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];
  assign sb_soff = csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W];
  assign drain = dmap_sb[ZR_SB_VLD] && dmap_sb[ZR_SB_CMT];

  // Track the markers of the commit in flight
  logic cmt_seen;
  logic scmt_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_seen  <= 1'b0;
      scmt_seen <= 1'b0;
    end else if (!locked) begin
      cmt_seen  <= 1'b0;
      scmt_seen <= 1'b0;
    end else begin
      cmt_seen  <= cmt_seen || sb_cmt;
      scmt_seen <= scmt_seen || sb_scmt;
    end
  end

  // Wait for the first reset
  // Flops hold random values until a clock edge has met rst_n low, because
  // rst_n may be low from time zero without a falling edge.
  bit rst_seen = 1'b0;

  initial begin
    wait (rst_n === 1'b0);
    @(posedge clk);
    @(posedge clk);
    rst_seen = 1'b1;
  end

  // Outputs held in reset
  a_pready_reset :
  assert property (@(posedge clk) (rst_seen && !rst_n) |-> !pready)
  else $error("zr_csr_chk: pready high in reset");

  a_irq_reset :
  assert property (@(posedge clk) (rst_seen && !rst_n) |-> !irq)
  else $error("zr_csr_chk: irq high in reset");

  a_sb_reset :
  assert property (@(posedge clk) (rst_seen && !rst_n) |-> (csr_sb == '0))
  else $error("zr_csr_chk: sideband not cleared in reset");

  // APB handshake
  a_slverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> (psel && penable && pready))
  else $error("zr_csr_chk: pslverr outside a completing access phase");

  a_enable_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("zr_csr_chk: penable without psel");

  a_setup_access :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable) |=> (psel && penable))
  else $error("zr_csr_chk: setup phase not followed by an access phase");

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !penable) |=> ($stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )))
  else $error("zr_csr_chk: transfer changed between setup and access");

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (psel && penable && !pready) |=> (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  )))
  else $error("zr_csr_chk: transfer changed during a wait state");

  // Sideband fields
  a_vld_holds :
  assert property (@(posedge clk) disable iff (!rst_n) sb_vld |=> sb_vld)
  else $error("zr_csr_chk: vld fell while out of reset");

  a_marks_vld :
  assert property (@(posedge clk) disable iff (!rst_n) (sb_cmt || sb_scmt || sb_reacq || sb_pre) |-> sb_vld)
  else $error("zr_csr_chk: sideband flag on a beat without vld");

  a_off_range :
  assert property (@(posedge clk) disable iff (!rst_n) sb_cmt |-> (int'(sb_off) < L))
  else $error("zr_csr_chk: off %0d not below L", sb_off);

  a_soff_range :
  assert property (@(posedge clk) disable iff (!rst_n) sb_scmt |-> (int'(sb_soff) < 2 * L))
  else $error("zr_csr_chk: soff %0d not below 2L", sb_soff);

  a_pre_with_cmt :
  assert property (@(posedge clk) disable iff (!rst_n) sb_pre |-> sb_cmt)
  else $error("zr_csr_chk: pre without cmt");

  a_reacq_apart :
  assert property (@(posedge clk) disable iff (!rst_n) sb_reacq |-> !sb_cmt)
  else $error("zr_csr_chk: reacq on the commit beat");

  // Commit markers and lock
  a_marks_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (sb_cmt || sb_scmt) |-> locked)
  else $error("zr_csr_chk: marker set with the bank unlocked");

  a_one_cmt :
  assert property (@(posedge clk) disable iff (!rst_n) sb_cmt |-> !cmt_seen)
  else $error("zr_csr_chk: second cmt in one commit");

  a_one_scmt :
  assert property (@(posedge clk) disable iff (!rst_n) sb_scmt |-> !scmt_seen)
  else $error("zr_csr_chk: second scmt in one commit");

  a_scmt_first :
  assert property (@(posedge clk) disable iff (!rst_n) sb_cmt |-> (scmt_seen || sb_scmt))
  else $error("zr_csr_chk: cmt before scmt");


  // Count the cycles since the last cmt beat, which are beats once they run
  localparam int SINCE_MAX = 255;
  int since_cmt;
  bit cmt_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_cmt  <= 0;
      cmt_before <= 1'b0;
    end else if (sb_vld && sb_cmt) begin
      since_cmt  <= 1;
      cmt_before <= 1'b1;
    end else if (since_cmt < SINCE_MAX) begin
      since_cmt <= since_cmt + 1;
    end
  end

  // Remember a marker that came back before the flight was over
  logic drained;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained <= 1'b0;
    end else begin
      drained <= locked && (drained || drain);
    end
  end

  a_lock_until_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    (locked && (cmt_seen || scmt_seen) && !(cmt_seen && (drain || drained) && since_cmt >= ZR_LAT_TOTAL))
    |=> locked)
  else $error("zr_csr_chk: bank unlocked with a marker in flight");

  a_flight_lock :
  assert property (@(posedge clk) disable iff (!rst_n) (cmt_before && since_cmt <= ZR_LAT_TOTAL) |-> locked)
  else $error("zr_csr_chk: bank unlocked %0d cycles after the cmt beat", since_cmt);

  // The last slot of a commit lies at most two beats after its cmt beat and
  // zr_tr reads the zr_fe slots until that beat leaves it, so the next scmt
  // may enter from ZR_LAT_TR + 3 beats after the cmt beat.
  a_dual_free :
  assert property (@(posedge clk) disable iff (!rst_n) (sb_scmt && cmt_before) |-> (since_cmt >= ZR_LAT_TR + 3))
  else $error("zr_csr_chk: scmt %0d beats after the last cmt beat", since_cmt);

  a_settings_stable :
  assert property (@(posedge clk) disable iff (!rst_n) locked |=> $stable(settings))
  else $error("zr_csr_chk: setting changed while locked");

  // Loss of signal holds every beat in reacquisition
  logic los_d1;
  logic los_d2;
  logic los_cmt_d1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_d1     <= 1'b0;
      los_d2     <= 1'b0;
      los_cmt_d1 <= 1'b0;
    end else begin
      los_d1     <= mon_los;
      los_d2     <= los_d1;
      los_cmt_d1 <= sb_cmt && (los_d2 || los_cmt_d1);
    end
  end

  a_los_reacq :
  assert property (@(posedge clk) disable iff (!rst_n) (los_d2 || los_cmt_d1) && !sb_cmt |-> sb_reacq)
  else $error("zr_csr_chk: beat without reacq during loss of signal");

  // One-cycle command pulses
  a_snap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_snap |=> !csr_snap)
  else $error("zr_csr_chk: csr_snap longer than one cycle");

  a_tap_we_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tap_we |=> !csr_tap_we)
  else $error("zr_csr_chk: csr_tap_we longer than one cycle");

  // Refusal table of the register chapter
  localparam int CTRL_ARM = 0;
  localparam int CTRL_CANCEL = 1;
  localparam int CTRL_NEXT = 3;
  localparam logic [9:0] WORD_CMT_CTRL = 10'h005;
  localparam logic [9:0] WORD_UPD_CTRL = 10'h058;
  localparam logic [9:0] WORD_TAP_FIRST = 10'h200;
  localparam logic [9:0] WORD_TAP_LAST = 10'h253;
  localparam logic [ZR_IDX_W:0] LEAD = (ZR_IDX_W + 1)'(ZR_CMT_LEAD * ZR_LANES);

  logic [9:0] word;
  logic access;
  logic ro_word;
  logic cmd_word;
  logic int_word;
  logic idx_word;
  logic setting_word;
  logic tap_word;
  logic mapped_word;
  logic [ZR_MSEL_W-1:0] msel_new;
  logic msel_over;
  logic ctrl_any;
  logic ctrl_both;
  logic arm_try;
  logic cancel_try;
  logic marked;
  logic arm_bad;
  logic cancel_bad;
  logic cancel_open;
  logic refuse_expect;
  logic [ZR_IDX_W-1:0] beat_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx <= '0;
    end else if (sb_vld) begin
      beat_idx <= beat_idx + ZR_IDX_W'(L);
    end
  end

  always_comb begin
    word = paddr[11:2];
    access = psel && penable && pready;
    ro_word = (word == 10'h000) || (word == 10'h001) || ((word >= 10'h008) && (word <= 10'h00A))
        || ((word >= 10'h080) && (word <= 10'h082)) || ((word >= 10'h084) && (word <= 10'h094))
        || ((word >= 10'h098) && (word <= 10'h09F));
    cmd_word = (word == 10'h004) || (word == WORD_CMT_CTRL);
    int_word = (word == 10'h00C) || (word == 10'h00D);
    idx_word = (word == 10'h006) || (word == 10'h007);
    setting_word = (word == 10'h040) || ((word >= 10'h044) && (word <= 10'h049))
        || ((word >= 10'h04C) && (word <= 10'h056)) || ((word >= 10'h058) && (word <= 10'h05A))
        || (word == 10'h05C) || (word == 10'h060) || (word == 10'h064)
        || ((word >= 10'h068) && (word <= 10'h06D));
    tap_word = (word >= WORD_TAP_FIRST) && (word <= WORD_TAP_LAST);
    mapped_word = ro_word || cmd_word || int_word || idx_word || setting_word || tap_word;
    msel_new = pstrb[0] ? pwdata[ZR_MSEL_W-1:0] : upd_msel;
    msel_over = (word == WORD_UPD_CTRL) && ((1 << msel_new) > ZR_UPD_LANES);
    ctrl_any = (word == WORD_CMT_CTRL) && pstrb[0];
    ctrl_both = ctrl_any && pwdata[CTRL_ARM] && pwdata[CTRL_CANCEL];
    arm_try = ctrl_any && pwdata[CTRL_ARM] && !pwdata[CTRL_CANCEL];
    cancel_try = ctrl_any && pwdata[CTRL_CANCEL] && !pwdata[CTRL_ARM];
    marked = cmt_seen || scmt_seen || (sb_vld && (sb_cmt || sb_scmt));
    arm_bad = arm_try && (locked
        || (!pwdata[CTRL_NEXT] && ({1'b0, cmt_idx} < {1'b0, beat_idx} + (ZR_IDX_W + 1)'(L) + LEAD)));
    cancel_bad = cancel_try && (!locked || marked);
    cancel_open = pwrite && cancel_try && !cancel_bad;
    refuse_expect = !mapped_word
        || (pwrite && ro_word)
        || (pwrite && (setting_word || idx_word) && locked)
        || (pwrite && tap_word && (locked || (pstrb != 4'hF)))
        || (pwrite && msel_over)
        || (pwrite && (ctrl_both || arm_bad || cancel_bad));
  end

  a_refuse_table :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_n)
    (access && !cancel_open) |-> (pslverr == refuse_expect))
  else
    $error(
        "zr_csr_chk: pslverr %0b at word 0x%03h, the table gives %0b", pslverr, word, refuse_expect
    );

  // A cancel in time is refused only by a marker set at its access edge
  a_cancel_edge :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_n)
    (access && cancel_open) |=> ($past(
      pslverr
  ) == (sb_vld && (sb_cmt || sb_scmt))))
  else $error("zr_csr_chk: cancel refused without a marker at its edge, or taken with one");

endmodule
