// Update slots of the equalizer, included in zr_tb_top

localparam int SLOT_U = ZR_UPD_LANES;
localparam int SLOT_LOG2U = $clog2(ZR_UPD_LANES);
localparam int SLOT_WIN_W = (2 * L + 19) * 12;
localparam int SLOT_RING = 16;
localparam int SLOT_DELAY = ZR_LAT_MIMO + ZR_LAT_ERR;

// Lane of update slot i, from the zr_err chapter
function automatic int slot_lane(int i);
  if (SLOT_U == 1) return 0;
  return (2 * i * (L - 1) + (SLOT_U - 1)) / (2 * (SLOT_U - 1));
endfunction

// Slot i is in the gradient sum of a beat with log2 m = msel
function automatic bit slot_in_set(int i, int msel);
  int stride = (msel > SLOT_LOG2U) ? 1 : (SLOT_U >> msel);
  return (i % stride) == 0;
endfunction

// Windows of the last beats on win_*, by cycle
typedef struct packed {
  bit vld;
  bit cmt;
  bit [ZR_OFF_W-1:0] off;
  bit [SLOT_WIN_W-1:0] xi;
  bit [SLOT_WIN_W-1:0] xq;
  bit [SLOT_WIN_W-1:0] yi;
  bit [SLOT_WIN_W-1:0] yq;
  bit [SLOT_WIN_W-1:0] alt_xi;
  bit [SLOT_WIN_W-1:0] alt_xq;
  bit [SLOT_WIN_W-1:0] alt_yi;
  bit [SLOT_WIN_W-1:0] alt_yq;
} slot_win_t;
slot_win_t slot_win_ring[SLOT_RING];

// Equalizer outputs of the last beats on mimo_*, by cycle
typedef struct packed {
  bit vld;
  bit [L*12-1:0] xi;
  bit [L*12-1:0] xq;
  bit [L*12-1:0] yi;
  bit [L*12-1:0] yq;
} slot_out_t;
slot_out_t slot_out_ring[SLOT_RING];

// One beat on err_* with its window and the settings of each slot
typedef struct packed {
  longint cycle;
  bit vld;
  bit cmt;
  bit [ZR_OFF_W-1:0] off;
  bit [SLOT_U*ZR_ERR_W-1:0] exi;
  bit [SLOT_U*ZR_ERR_W-1:0] exq;
  bit [SLOT_U*ZR_ERR_W-1:0] eyi;
  bit [SLOT_U*ZR_ERR_W-1:0] eyq;
  bit [SLOT_U*ZR_EPOCH_W-1:0] ep;
  bit [3:0] rung;
  bit [SLOT_U*2-1:0] msel;
  bit [SLOT_U*4-1:0] step;
  bit [SLOT_U*4-1:0] start;
  bit [SLOT_U*4-1:0] freeze;
  bit [3:0] leak;
  slot_win_t win;
} slot_beat_t;
slot_beat_t slot_beats[$];

// Active and committed update settings as the testbench wrote them
int slot_msel_active = ZR_RST_MSEL;
int slot_step_active = ZR_RST_STEP;
int slot_start_active = ZR_RST_START_STEP;
int slot_freeze_active = ZR_RST_FREEZE;
int slot_leak_active = ZR_RST_LEAK;
int slot_msel_shadow = ZR_RST_MSEL;
int slot_step_shadow = ZR_RST_STEP;
int slot_start_shadow = ZR_RST_START_STEP;
int slot_freeze_shadow = ZR_RST_FREEZE;
int slot_leak_shadow = ZR_RST_LEAK;

// Results
bit slot_watch = 1'b0;
longint slot_checked[4];
longint slot_telling[4][4];
longint slot_commit_beats = 0;
longint slot_events = 0;
longint slot_mismatches = 0;
longint slot_align_bad = 0;
longint slot_err_checked = 0;
longint slot_err_bad = 0;
longint slot_err_telling = 0;
bit [ZR_TAPBUS_W-1:0] slot_prev_taps;
int slot_prev_ep = 0;

// Rounding helpers of the zr_upd chapter
function automatic longint slot_rsym(longint x, int s);
  if (s <= 0) return x;
  return (x + (longint'(1) <<< (s - 1)) - ((x < 0) ? 1 : 0)) >>> s;
endfunction

function automatic longint slot_sat(longint x, int width);
  longint top = (longint'(1) <<< (width - 1)) - 1;
  if (x > top) return top;
  if (x < -top - 1) return -top - 1;
  return x;
endfunction

// Signed 12-bit window sample w of one window component
function automatic int slot_sample(bit [SLOT_WIN_W-1:0] win, int w);
  return int'($signed(win[12*w+:12]));
endfunction

// Term of each slot for one part of coefficient c, shifted by the slot's
// step, and whether the slot's epoch and freeze let it into a sum
function automatic void slot_terms(slot_beat_t b, int c, bit im, int epoch,
                                   output longint terms[SLOT_U], output bit usable[SLOT_U]);
  int f = c / ZR_NTAPS;
  int n = c % ZR_NTAPS;
  int k;
  int w;
  int ei;
  int eq;
  int ri;
  int rq;
  bit alt;
  for (int i = 0; i < SLOT_U; i++) begin
    usable[i] = int'(b.ep[ZR_EPOCH_W*i+:ZR_EPOCH_W]) == epoch && !b.freeze[4*i+f];
    k = int'(b.start[4*i+:4]) + int'(b.rung);
    if (k > int'(b.step[4*i+:4])) k = int'(b.step[4*i+:4]);
    ei = int'($signed((f < 2) ? b.exi[ZR_ERR_W*i+:ZR_ERR_W] : b.eyi[ZR_ERR_W*i+:ZR_ERR_W]));
    eq = int'($signed((f < 2) ? b.exq[ZR_ERR_W*i+:ZR_ERR_W] : b.eyq[ZR_ERR_W*i+:ZR_ERR_W]));
    w = 2 * slot_lane(i) + 20 - n;
    alt = b.cmt && slot_lane(i) >= int'(b.off);
    if (f % 2 == 0) begin
      ri = slot_sample(alt ? b.win.alt_xi : b.win.xi, w);
      rq = slot_sample(alt ? b.win.alt_xq : b.win.xq, w);
    end else begin
      ri = slot_sample(alt ? b.win.alt_yi : b.win.yi, w);
      rq = slot_sample(alt ? b.win.alt_yq : b.win.yq, w);
    end
    terms[i] = (im ? longint'(eq) * ri - longint'(ei) * rq : longint'(ei) * ri + longint'(eq) * rq)
        <<< (18 - SLOT_LOG2U - k);
  end
endfunction

// Part of coefficient c after the write of a gradient sum: one rounding to
// Q0.15, then the tap's own grid, leakage and width
function automatic int slot_finish(slot_beat_t b, int c, longint held, longint sum);
  int bw = int'(ZR_TAP_BW[4*c+:4]);
  int d = int'(ZR_TAP_D[4*c+:4]);
  longint delta = slot_sat((sum + (longint'(1) <<< 21)) >>> 22, 16);
  longint change = slot_rsym(delta, 15 - bw);
  longint leak = (b.leak != 0) ? slot_rsym(held, int'(b.leak)) : 0;
  return int'(slot_sat(held + change - leak, 1 + bw - d));
endfunction

// Filter f is written by the beat, as the last slot decides
function automatic bit slot_writes(slot_beat_t b, int f, int epoch);
  return b.vld && int'(b.ep[ZR_EPOCH_W*(SLOT_U-1)+:ZR_EPOCH_W]) == epoch &&
      !b.freeze[4*(SLOT_U-1)+f];
endfunction

// Logs of m used by a beat, for the report
function automatic string slot_set_text(slot_beat_t b);
  string text = "";
  for (int i = 0; i < SLOT_U; i++) text = {text, $sformatf("%0d", 1 << b.msel[2*i+:2])};
  return text;
endfunction

// The error of a slot is its output times a real distance, rounded per
// part, so its cross product with that output is at most half the sum of
// the output's magnitudes
function automatic bit slot_err_fits(int ei, int eq, int zi, int zq);
  longint product = longint'(ei) * zq - longint'(eq) * zi;
  if (product < 0) product = -product;
  return 2 * product <= longint'((zi < 0) ? -zi : zi) + longint'((zq < 0) ? -zq : zq);
endfunction

// Check that each slot's error on err_* belongs to the output lane of its slot
task automatic slot_check_errors(slot_beat_t b, slot_out_t out);
  int ei;
  int eq;
  int zi;
  int zq;
  int top = (1 << (ZR_ERR_W - 1)) - 1;
  bit others;
  for (int i = 0; i < SLOT_U; i++) begin
    for (int p = 0; p < 2; p++) begin
      ei = int'($signed(p ? b.eyi[ZR_ERR_W*i+:ZR_ERR_W] : b.exi[ZR_ERR_W*i+:ZR_ERR_W]));
      eq = int'($signed(p ? b.eyq[ZR_ERR_W*i+:ZR_ERR_W] : b.exq[ZR_ERR_W*i+:ZR_ERR_W]));
      if (ei >= top || ei <= -top - 1 || eq >= top || eq <= -top - 1) continue;
      zi = int'($signed(p ? out.yi[12*slot_lane(i)+:12] : out.xi[12*slot_lane(i)+:12]));
      zq = int'($signed(p ? out.yq[12*slot_lane(i)+:12] : out.xq[12*slot_lane(i)+:12]));
      slot_err_checked++;
      if (!slot_err_fits(ei, eq, zi, zq)) begin
        slot_err_bad++;
        if (slot_err_bad <= 3)
          fail($sformatf(
               "slots: beat on err_* in cycle %0d, slot %0d %s error (%0d, %0d) is not along lane %0d of mimo_* (%0d, %0d)",
               b.cycle,
               i,
               p ? "Y" : "X",
               ei,
               eq,
               slot_lane(i),
               zi,
               zq
               ));
        continue;
      end

      // count the errors that no other lane of the beat would give
      others = 1'b0;
      for (int j = 0; j < L; j++) begin
        if (j == slot_lane(i)) continue;
        zi = int'($signed(p ? out.yi[12*j+:12] : out.xi[12*j+:12]));
        zq = int'($signed(p ? out.yq[12*j+:12] : out.xq[12*j+:12]));
        if (slot_err_fits(ei, eq, zi, zq)) others = 1'b1;
      end
      if (!others) slot_err_telling++;
    end
  end
endtask

// Compare the tap register with the write of one beat. Each part is also
// worked out with every slot on one m, to count the parts that tell the
// beat's slot set from the others and to name the sets that fit a mismatch.
task automatic slot_compare(slot_beat_t b);
  int epoch = slot_prev_ep;
  int m_last = int'(b.msel[2*(SLOT_U-1)+:2]);
  int want;
  int seen;
  int bad = 0;
  int misfit[4] = '{0, 0, 0, 0};
  int uniform[4];
  longint held;
  longint sum;
  longint sums[4];
  longint terms[SLOT_U];
  bit usable[SLOT_U];
  string first = "";
  string fits;

  // a tap event in the write cycle takes the register
  if (int'(dut.upd_taps_ep) != slot_prev_ep) begin
    slot_events++;
    return;
  end
  if (b.vld) slot_checked[m_last]++;
  if (b.vld && b.cmt) slot_commit_beats++;
  for (int c = 0; c < ZR_NCOEF; c++) begin
    for (int part = 0; part < 2; part++) begin
      held = longint'($signed(slot_prev_taps[32*c+16*part+:16]));
      seen = int'($signed(dut.upd_taps[32*c+16*part+:16]));
      if (!slot_writes(b, c / ZR_NTAPS, epoch)) begin
        want = int'(held);
        for (int m = 0; m < 4; m++) uniform[m] = want;
      end else begin
        slot_terms(b, c, part[0], epoch, terms, usable);
        sum = 0;
        sums = '{0, 0, 0, 0};
        for (int i = 0; i < SLOT_U; i++) begin
          if (!usable[i]) continue;
          if (slot_in_set(i, int'(b.msel[2*i+:2]))) sum += terms[i];
          for (int m = 0; m < 4; m++) if (slot_in_set(i, m)) sums[m] += terms[i];
        end
        want = slot_finish(b, c, held, sum);
        for (int m = 0; m < 4; m++) uniform[m] = slot_finish(b, c, held, sums[m]);
      end
      for (int m = 0; m < 4; m++) if (uniform[m] != seen) misfit[m]++;
      if (seen != want) begin
        bad++;
        if (first == "")
          first = $sformatf("%s %s expected %0d, seen %0d, held %0d", filter_name(c),
                            (part != 0) ? "im" : "re", want, seen, held);
      end

      // count the parts that no other m would give
      if (b.vld && !b.cmt)
        for (int m = 0; m < 4; m++) if (m != m_last && uniform[m] != want) slot_telling[m_last][m]++;
    end
  end
  if (bad == 0) return;

  // name the uniform slot sets that give what the tap register shows
  fits = "";
  for (int m = 0; m < 4; m++) if (misfit[m] == 0) fits = {fits, $sformatf(" m=%0d", 1 << m)};
  slot_mismatches++;
  if (slot_mismatches <= 5)
    fail($sformatf(
         "slots: cycle %0d, beat on err_* in cycle %0d (cmt %0d off %0d, m per slot %s, rung %0d): %0d parts differ, first %s; the register fits%s",
         now(),
         b.cycle,
         b.cmt,
         b.off,
         slot_set_text(
             b
         ),
         b.rung,
         bad,
         first,
         (fits == "") ? " no uniform slot set" : fits
         ));
endtask

always @(negedge clk) begin : slot_monitor
  slot_win_t win;
  slot_out_t out;
  slot_beat_t beat;
  bit marked;
  if (!rst_n) begin
    slot_beats.delete();
    slot_msel_active   = ZR_RST_MSEL;
    slot_step_active   = ZR_RST_STEP;
    slot_start_active  = ZR_RST_START_STEP;
    slot_freeze_active = ZR_RST_FREEZE;
    slot_leak_active   = ZR_RST_LEAK;
    for (int i = 0; i < SLOT_RING; i++) begin
      slot_win_ring[i].vld = 1'b0;
      slot_out_ring[i].vld = 1'b0;
    end
  end else begin
    // keep the window of the beat now on win_*
    win.vld = dut.win_sb[ZR_SB_VLD];
    win.cmt = dut.win_sb[ZR_SB_CMT];
    win.off = dut.win_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];
    win.xi = dut.win_xi;
    win.xq = dut.win_xq;
    win.yi = dut.win_yi;
    win.yq = dut.win_yq;
`ifdef ZR_TB_WIN_ALT
    win.alt_xi = dut.win_alt_xi;
    win.alt_xq = dut.win_alt_xq;
    win.alt_yi = dut.win_alt_yi;
    win.alt_yq = dut.win_alt_yq;
`else
    win.alt_xi = dut.win_xi;
    win.alt_xq = dut.win_xq;
    win.alt_yi = dut.win_yi;
    win.alt_yq = dut.win_yq;
`endif
    slot_win_ring[now()%SLOT_RING] = win;
    out.vld = dut.mimo_sb[ZR_SB_VLD];
    out.xi = dut.mimo_xi;
    out.xq = dut.mimo_xq;
    out.yi = dut.mimo_yi;
    out.yq = dut.mimo_yq;
    slot_out_ring[now()%SLOT_RING] = out;

    // check the write that the beat on err_* five cycles ago makes visible
    if (slot_beats.size() != 0 && slot_beats[0].cycle + ZR_LAT_UPD == now()) begin
      beat = slot_beats.pop_front();
      if (slot_watch) slot_compare(beat);
    end

    // take the beat now on err_* with the window of its beat on win_*
    beat.cycle = now();
    beat.vld = dut.err_sb[ZR_SB_VLD];
    beat.cmt = dut.err_sb[ZR_SB_CMT];
    beat.off = dut.err_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];
    beat.exi = dut.err_xi;
    beat.exq = dut.err_xq;
    beat.eyi = dut.err_yi;
    beat.eyq = dut.err_yq;
    beat.ep = dut.err_ep;
    beat.rung = dut.u_err.err_rung;
    beat.win = slot_win_ring[(now()-SLOT_DELAY)%SLOT_RING];
    if (slot_watch && beat.vld && slot_out_ring[(now()-ZR_LAT_ERR)%SLOT_RING].vld)
      slot_check_errors(beat, slot_out_ring[(now()-ZR_LAT_ERR)%SLOT_RING]);
    if (slot_watch && beat.vld && (!beat.win.vld || beat.win.cmt != beat.cmt ||
                                   (beat.cmt && beat.win.off != beat.off))) begin
      slot_align_bad++;
      if (slot_align_bad <= 3)
        fail($sformatf("slots: the beat on err_* in cycle %0d is not the beat on win_* %0d cycles before",
                       now(), SLOT_DELAY));
    end

    // each slot takes the committed settings from the commit offset on
    for (int i = 0; i < SLOT_U; i++) begin
      marked = beat.vld && beat.cmt && slot_lane(i) >= int'(beat.off);
      beat.msel[2*i+:2] = 2'(marked ? slot_msel_shadow : slot_msel_active);
      beat.step[4*i+:4] = 4'(marked ? slot_step_shadow : slot_step_active);
      beat.start[4*i+:4] = 4'(marked ? slot_start_shadow : slot_start_active);
      beat.freeze[4*i+:4] = 4'(marked ? slot_freeze_shadow : slot_freeze_active);
    end
    beat.leak = 4'((beat.vld && beat.cmt) ? slot_leak_shadow : slot_leak_active);
    if (beat.vld && beat.cmt) begin
      slot_msel_active   = slot_msel_shadow;
      slot_step_active   = slot_step_shadow;
      slot_start_active  = slot_start_shadow;
      slot_freeze_active = slot_freeze_shadow;
      slot_leak_active   = slot_leak_shadow;
    end
    slot_beats.push_back(beat);
  end
  slot_prev_taps = dut.upd_taps;
  slot_prev_ep   = int'(dut.upd_taps_ep);
end

// Commit m at a lane offset, every other update setting kept
task automatic slot_commit_m(int msel, int beats_ahead, int off);
  longint symbol;
  slot_msel_shadow = msel;
  host.write(12'(ZR_UPD_CTRL),
             (32'(slot_step_shadow) << ZR_UPD_CTRL_STEP_SHIFT) |
             (32'(slot_freeze_shadow) << ZR_UPD_CTRL_FREEZE_SHIFT) |
             (32'(slot_leak_shadow) << ZR_UPD_CTRL_LEAK_SHIFT) | 32'(msel));
  commit_at(beats_ahead, off, 1'b0, $sformatf("upd-slots m %0d to %0d at lane %0d",
                                              1 << slot_msel_active, 1 << msel, off), symbol);
endtask

// Every m and every change between them, committed inside a beat, with each
// update of the tap register checked against the slots of the zr_upd chapter
localparam int SLOT_SETTLE = 1200;
localparam int SLOT_GAP = 250;
localparam int SLOT_MIN_TELLING = 20;

task automatic test_upd_slots();
  int msel_seq[8] = '{0, 1, 2, 3, 1, 0, 2, 3};
  int offsets[8] = '{3, 5, 1, 6, 7, 2, 4, 0};
  longint commits;
  longint total = 0;

  lock_start();
  slot_watch = 1'b1;
  run_report(SLOT_SETTLE, "upd-slots");
  foreach (msel_seq[i]) begin
    slot_commit_m(msel_seq[i], i % 3, offsets[i]);
    run_report(SLOT_GAP, "upd-slots");
  end
  run(ZR_LAT_UPD + 2);
  slot_watch = 1'b0;

  // report what was checked and how much of it told the slot sets apart
  commits = 0;
  for (int m = 0; m < 4; m++) begin
    total += slot_checked[m];
    $display("upd-slots: m %0d, %0d writes checked, parts that no other m gives: %0d vs m 1, %0d vs m 2, %0d vs m 4, %0d vs m 8",
             1 << m, slot_checked[m], slot_telling[m][0], slot_telling[m][1], slot_telling[m][2],
             slot_telling[m][3]);
    if (slot_checked[m] < SLOT_GAP)
      fail($sformatf("upd-slots: only %0d writes checked with m %0d", slot_checked[m], 1 << m));
    for (int other = 0; other < 4; other++)
      if (other != m && slot_telling[m][other] < SLOT_MIN_TELLING)
        fail($sformatf(
             "upd-slots: only %0d parts tell m %0d from m %0d, the check cannot see the slot set",
             slot_telling[m][other],
             1 << m,
             1 << other
             ));
  end
  $display("upd-slots: %0d writes checked, %0d of them on commit beats, %0d cycles taken by tap events, %0d mismatches",
           total, slot_commit_beats, slot_events, slot_mismatches);
  $display("upd-slots: %0d slot errors on err_* along the output of their lane, %0d of them along no other lane, %0d not along their lane",
           slot_err_checked, slot_err_telling, slot_err_bad);
  if (slot_err_telling < slot_err_checked / 2)
    fail($sformatf("upd-slots: only %0d of %0d slot errors tell their lane from the others",
                   slot_err_telling, slot_err_checked));
  if (slot_err_bad != 0)
    fail($sformatf("upd-slots: %0d slot errors do not belong to the lane of their slot", slot_err_bad));
  if (slot_commit_beats != $size(msel_seq))
    fail($sformatf("upd-slots: %0d commit beats checked, %0d commits made", slot_commit_beats,
                   $size(msel_seq)));
  if (slot_mismatches != 0)
    fail($sformatf("upd-slots: %0d writes differ from the slots of the chapter", slot_mismatches));
endtask
