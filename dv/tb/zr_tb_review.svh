// Review tests, included in zr_tb_top

// Wait for the rising edge that starts a cycle
task automatic run_until(longint cycle);
  while (now() < cycle) @(posedge clk);
endtask

// Signed offset as text, with its sign
function automatic string review_sgn(longint value);
  return (value < 0) ? $sformatf("-%0d", -value) : $sformatf("+%0d", value);
endfunction

// One of two texts, as a string so that the shorter one is not padded
function automatic string review_pick(bit first, string yes, string no);
  return first ? yes : no;
endfunction

// Restart the channel and the block, so that every pass sees the same stream
task automatic review_restart(output longint start);
  host.gap_max = 0;
  @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b0;

  // open the channel afresh while the block and the synthesizer are in reset
  if (src_kind == SRC_CHAN && tb_chan_open(chan_lib, chan_set, chan_name, chan_over, L) != 0)
    fail($sformatf("review: channel %s could not be opened again", chan_name));
  repeat (4) @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b1;
  @(posedge clk);
  start = now();
endtask

// Arm a commit at a given symbol, all three writes back to back
task automatic review_arm(longint symbol, bit pre);
  host.write(12'(ZR_CMT_IDX_LO), symbol[31:0], 1'b0, 4'hf, 0);
  host.write(12'(ZR_CMT_IDX_HI), symbol[63:32], 1'b0, 4'hf, 0);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | (pre ? ZR_CMT_CTRL_PRE : 0), 1'b0, 4'hf, 0);
endtask

// Rising edges of irq
longint review_irq_rises[$];
bit review_irq_last = 1'b0;

always @(negedge clk) begin : review_irq_monitor
  if (rst_n && irq && !review_irq_last) review_irq_rises.push_back(now());
  review_irq_last = rst_n && irq;
end

function automatic int review_irq_in(longint first, longint last);
  int count = 0;
  foreach (review_irq_rises[i])
    if (review_irq_rises[i] >= first && review_irq_rises[i] <= last) count++;
  return count;
endfunction

// Tap register against a fixed set over a range of cycles
bit review_tap_watch = 1'b0;
longint review_tap_from;
longint review_tap_to;
bit [ZR_TAPBUS_W-1:0] review_tap_set;
longint review_tap_checked;
longint review_tap_bad;
longint review_tap_first_bad;
string review_tap_first_what;

always @(negedge clk) begin : review_tap_monitor
  bit [ZR_TAPBUS_W-1:0] taps;
  logic signed [15:0] part[4];
  if (review_tap_watch && rst_n && now() >= review_tap_from && now() <= review_tap_to) begin
    review_tap_checked++;
    taps = dut.upd_taps;
    if (taps != review_tap_set) begin
      review_tap_bad++;
      if (review_tap_first_bad < 0) begin
        review_tap_first_bad = now();
        for (int c = ZR_NCOEF - 1; c >= 0; c--) begin
          if (taps[32*c+:32] == review_tap_set[32*c+:32]) continue;
          part[0] = review_tap_set[32*c+:16];
          part[1] = review_tap_set[32*c+16+:16];
          part[2] = taps[32*c+:16];
          part[3] = taps[32*c+16+:16];
          review_tap_first_what = $sformatf("%s expected %0d%sj, seen %0d%sj", filter_name(c),
                                            part[0], review_sgn(part[1]), part[2],
                                            review_sgn(part[3]));
        end
      end
    end
  end
end

task automatic review_tap_start(bit [ZR_TAPBUS_W-1:0] taps, longint first, longint last);
  review_tap_set = taps;
  review_tap_from = first;
  review_tap_to = last;
  review_tap_checked = 0;
  review_tap_bad = 0;
  review_tap_first_bad = -1;
  review_tap_first_what = "";
  review_tap_watch = 1'b1;
endtask

// ---------------------------------------------------------------------------
// Singularity request against a preload commit or a reacquisition

localparam int REVIEW_SING_FREEZE = 3900;
localparam int REVIEW_SING_LIMIT = 12000;
localparam int REVIEW_SING_TAIL = 150;
localparam int REVIEW_SING_SPIKE = 20000;
localparam int REVIEW_SING_OFF = 3;
localparam int REVIEW_SING_LEAD = 120;
localparam int REVIEW_SING_BLK = 6;
localparam int REVIEW_SING_HOLD = 512;
localparam int REVIEW_CSR_TO_MIMO = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN + ZR_LAT_MIMO;

// Requests are dropped for restarts on mimo_* up to 6 cycles after the
// request, which is 19 cycles after the last beat of the singular block
localparam int REVIEW_SING_DROP_LAST = 6;

// Write a tap set to the preload buffer so that the preload gives it back exactly
task automatic review_write_taps(bit [ZR_TAPBUS_W-1:0] taps);
  int shift;
  int re;
  int im;
  for (int c = 0; c < ZR_NCOEF; c++) begin
    shift = 15 - int'(ZR_TAP_BW[4*c+:4]);
    re = int'($signed(taps[32*c+:16])) <<< shift;
    im = int'($signed(taps[32*c+16+:16])) <<< shift;
    host.write(12'(ZR_TAP_BASE + 4 * c), {16'(im), 16'(re)}, 1'b0, 4'hf, 0);
  end
endtask

// Preload the singular set at the next allowed symbol, return the marker cycle on csr_sb
task automatic review_sing_enter(bit [ZR_TAPBUS_W-1:0] taps, output longint marker,
                                 output longint beat);
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL, 1'b0, 4'hf, 0);
  review_write_taps(taps);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_PRE | ZR_CMT_CTRL_NEXT, 1'b0, 4'hf, 0);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 16 * L, "singular preload");
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE, 1'b0, 4'hf, 0);
  marker = cmt_cycle;
  beat = cmt_symbol / L;
endtask

// Scout: the centre-spike start drives both outputs onto one polarization.
// The filters are frozen there, and the frozen set is kept as the singular
// set that every pass preloads. With a short hold-off committed, a pass
// needs about a thousand cycles instead of a run from reset.
task automatic review_sing_scout(output bit [ZR_TAPBUS_W-1:0] singular, output longint lead,
                                 output int reacq_lat);
  longint start;
  longint request;
  longint count;
  longint wrote;
  longint reacqs;
  longint marker;
  longint beat;
  bit [31:0] ctrl;
  int waited = 0;
  lead = -1;
  reacq_lat = -1;
  review_restart(start);
  host.write(12'(ZR_INT_ENABLE), ZR_INT_SING, 1'b0, 4'hf, 0);
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL, 1'b0, 4'hf, 0);

  // freeze every filter, shorten the blocks and the hold-off
  run_until(start + REVIEW_SING_FREEZE);
  host.read(12'(ZR_UPD_CTRL), ctrl, 1'b0, 0);
  host.write(12'(ZR_UPD_CTRL), ctrl | ZR_UPD_CTRL_FREEZE_MASK, 1'b0, 4'hf, 0);
  host.write(12'(ZR_MON_CTRL), (ZR_MON_CTRL_RESET & ~ZR_MON_CTRL_BLK_MASK) | REVIEW_SING_BLK,
             1'b0, 4'hf, 0);
  host.write(12'(ZR_MON_SING), (ZR_MON_SING_RESET & ~ZR_MON_SING_HOLD_MASK) |
             (32'(REVIEW_SING_HOLD) << ZR_MON_SING_HOLD_SHIFT), 1'b0, 4'hf, 0);
  arm_next_and_wait("freeze");
  $display("review-sing scout: filters frozen at cycle %0d", cmt_cycle - start);

  // the first request, out of the reset hold-off
  while (!irq && waited < REVIEW_SING_LIMIT) begin
    @(negedge clk);
    waited++;
    if (waited % 1000 == 0)
      $display("review-sing scout: cycle %0d, %0d lockstep cycles", now() - start, lock_cycles);
  end
  if (!irq) begin
    fail($sformatf("review-sing scout: no singularity request within %0d cycles of the freeze",
                   REVIEW_SING_LIMIT));
    return;
  end
  request = now() - 2;
  singular = dut.upd_taps;
  $display("review-sing scout: singularity request at cycle %0d after reset", request - start);
  run_until(request + REVIEW_SING_TAIL);
  mon_read_cnt64(12'(ZR_CNT_SING_LO), count);
  if (count != 1) fail($sformatf("review-sing scout: CNT_SING %0d after the request", count));
  if (mon_ep_steps_in(request, request + REVIEW_SING_TAIL) != 1)
    fail($sformatf("review-sing scout: %0d epoch steps after the request, the reinit expected",
                   mon_ep_steps_in(request, request + REVIEW_SING_TAIL)));

  // time a host REACQ from the first edge of its write to its beat on csr_sb
  reacqs = reacq_count;
  @(posedge clk);
  wrote = now();
  host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  run(30);
  if (reacq_count != reacqs + 1) fail("review-sing scout: no reacquisition marker for REACQ");
  else reacq_lat = int'(reacq_cycle - wrote);
  $display("review-sing scout: REACQ reaches csr_sb %0d cycles after its write starts", reacq_lat);

  // the singular set preloaded: exact, and the request a fixed time after the marker
  review_sing_enter(singular, marker, beat);
  review_tap_start(singular, marker + REVIEW_CSR_TO_MIMO - 5, marker + REVIEW_CSR_TO_MIMO + 100);
  waited = 0;
  while (!irq && waited < 4 * REVIEW_SING_HOLD) begin
    @(negedge clk);
    waited++;
  end
  review_tap_watch = 1'b0;
  if (review_tap_bad != 0)
    fail($sformatf("review-sing scout: the preloaded singular set reads back differently, first %s",
                   review_tap_first_what));
  if (!irq) begin
    fail("review-sing scout: no request after the singular set was preloaded");
    return;
  end
  lead = now() - 2 - marker;
  $display("review-sing scout: request %0d cycles after the preload marker on csr_sb", lead);
  run(REVIEW_SING_TAIL);
endtask

// One pass: the singular set preloaded, then a restart beat on mimo_* offset cycles after its request
task automatic review_sing_pass(bit pre, int offset, bit [ZR_TAPBUS_W-1:0] singular,
                                longint lead, int reacq_lat, inout int bad);
  string tag = review_pick(pre, "review-sing-pre", "review-sing-reacq");
  longint marker;
  longint beat;
  longint request;
  longint on_mimo;
  longint on_csr;
  longint symbol;
  longint count_before;
  longint count;
  longint reacqs;
  longint marks;
  int steps;
  int rises;
  bit dropped = offset <= REVIEW_SING_DROP_LAST;
  int errors_before = errors;

  mon_read_cnt64(12'(ZR_CNT_SING_LO), count_before);
  review_sing_enter(singular, marker, beat);
  request = marker + lead;
  on_mimo = request + offset;
  on_csr = on_mimo - REVIEW_CSR_TO_MIMO;

  // place the restart beat on csr_sb in cycle on_csr
  if (pre) write_preload(REVIEW_SING_SPIKE);
  marks = cmt_count;
  reacqs = reacq_count;
  if (now() + REVIEW_SING_LEAD > on_csr) begin
    fail($sformatf("%s offset %0d: cycle %0d is too late to place the restart beat", tag, offset,
                   now()));
    return;
  end
  if (pre) begin
    symbol = (beat + on_csr - marker) * L + REVIEW_SING_OFF;
    run_until(on_csr - REVIEW_SING_LEAD);
    review_arm(symbol, 1'b1);
  end else begin
    run_until(on_csr - reacq_lat);
    host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  end

  // the tap register holds the event's set from its write to the end. A
  // reacquisition loads the start set, which is the singular set that the
  // pass preloaded.
  review_tap_start(pre ? preload_taps : singular, on_mimo - 5, request + REVIEW_SING_TAIL);
  run_until(request + REVIEW_SING_TAIL + 1);
  review_tap_watch = 1'b0;
  if (pre ? (cmt_count != marks + 1 || cmt_cycle != on_csr || !cmt_pre) :
      (reacq_count != reacqs + 1 || reacq_cycle != on_csr))
    fail($sformatf("%s offset %0d: restart beat on csr_sb at request %s, expected %s", tag, offset,
                   review_sgn((pre ? cmt_cycle : reacq_cycle) - request),
                   review_sgn(on_csr - request)));
  if (review_tap_bad != 0)
    fail($sformatf(
         "%s offset %0d: from request %s on, the tap register differs from the %s set in %0d of %0d cycles, first %s",
         tag, offset, review_sgn(review_tap_first_bad - request), review_pick(pre, "preload", "singular start"),
         review_tap_bad, review_tap_checked, review_tap_first_what));
  steps = mon_ep_steps_in(request - 40, request + REVIEW_SING_TAIL);
  if (steps != 1 || mon_ep_steps_in(on_mimo - 5, on_mimo - 5) != 1)
    fail($sformatf("%s offset %0d: %0d epoch steps from request -40 to +%0d, expected 1 at request %s",
                   tag, offset, steps, REVIEW_SING_TAIL, review_sgn(on_mimo - 5 - request)));
  rises = review_irq_in(request - 40, request + REVIEW_SING_TAIL);
  if (dropped ? rises != 0 : (rises != 1 || review_irq_in(request + 2, request + 2) != 1))
    fail($sformatf("%s offset %0d: %0d SING interrupts, expected %s", tag, offset, rises,
                   review_pick(dropped, "none", "one at request +2")));
  mon_read_cnt64(12'(ZR_CNT_SING_LO), count);
  if (count - count_before != (dropped ? 0 : 1))
    fail($sformatf("%s offset %0d: CNT_SING went up by %0d, expected %0d", tag, offset,
                   count - count_before, dropped ? 0 : 1));
  $display("%s: offset %s (mimo_* at c%s), request %s: %s", tag, review_sgn(offset),
           review_sgn(offset + 13), review_pick(dropped, "dropped", "counted"),
           review_pick(errors == errors_before, "ok", "FAILED"));
  if (errors != errors_before) bad++;
endtask

task automatic test_review_sing();
  string kinds = "pre,reacq";
  int first = -15;
  int last = 20;
  int bad = 0;
  int reacq_lat;
  longint lead;
  bit [ZR_TAPBUS_W-1:0] singular;
  void'($value$plusargs("sing_from=%d", first));
  void'($value$plusargs("sing_to=%d", last));
  void'($value$plusargs("sing_kinds=%s", kinds));
  max_errors = 400;
  review_sing_scout(singular, lead, reacq_lat);
  if (lead < 0 || reacq_lat < 0) return;
  for (int kind = 0; kind < 2; kind++) begin
    bit pre = kind == 0;
    if (pre && kinds != "pre" && kinds != "pre,reacq") continue;
    if (!pre && kinds != "reacq" && kinds != "pre,reacq") continue;
    for (int offset = first; offset <= last; offset++)
      review_sing_pass(pre, offset, singular, lead, reacq_lat, bad);
  end
  $display("review-sing: %0d of the offsets %0d to %0d failed (%s)", bad, first, last, kinds);
endtask

// ---------------------------------------------------------------------------
// MON_LLR.GAIN commit inside a beat against old-only and new-only runs

localparam int REVIEW_GAIN_AT = 3000;
localparam int REVIEW_GAIN_NEW = 200;
localparam int REVIEW_GAIN_SPAN = 52;
localparam int REVIEW_GAIN_SYMS = 2 * REVIEW_GAIN_SPAN + 1;

bit [27:0] review_gain_sym[3][REVIEW_GAIN_SYMS][2];
bit review_gain_seen[3][REVIEW_GAIN_SYMS];
int review_gain_pass = -1;
longint review_gain_first;

always @(negedge clk) begin : review_gain_capture
  longint index;
  if (review_gain_pass >= 0 && rst_n && fec_vld) begin
    for (int j = 0; j < L; j++) begin
      index = longint'(fec_idx) + j - review_gain_first;
      if (index >= 0 && index < REVIEW_GAIN_SYMS) begin
        review_gain_sym[review_gain_pass][index][0] = {fec_x_llr[24*j+:24], fec_x_hard[4*j+:4]};
        review_gain_sym[review_gain_pass][index][1] = {fec_y_llr[24*j+:24], fec_y_hard[4*j+:4]};
        review_gain_seen[review_gain_pass][index] = 1'b1;
      end
    end
  end
end

// Pass 0 commits the new gain at S, pass 1 keeps the old one, pass 2 holds the new one throughout
task automatic review_gain_run(int pass, inout longint symbol);
  longint start;
  bit [31:0] seq;
  review_restart(start);
  host.write(12'(ZR_INT_ENABLE), 0, 1'b0, 4'hf, 0);
  host.write(12'(ZR_MON_LLR), (pass == 2) ? REVIEW_GAIN_NEW : ZR_RST_MON_LLR_GAIN, 1'b0, 4'hf, 0);
  arm_next_and_wait("early gain");
  run_until(start + REVIEW_GAIN_AT);
  host.read(12'(ZR_MON_SNR_SEQ), seq, 1'b0, 0);
  if (seq == 0) fail("review-gain: no SNR estimate before the commit");
  host.write(12'(ZR_MON_LLR), (pass == 1) ? ZR_RST_MON_LLR_GAIN : REVIEW_GAIN_NEW, 1'b0, 4'hf, 0);
  if (symbol < 0) symbol = (now() - start + cmt_symbol / L - (cmt_cycle - start) + 40) * L + L / 2 + 1;
  review_gain_first = symbol - REVIEW_GAIN_SPAN;
  for (int i = 0; i < REVIEW_GAIN_SYMS; i++) review_gain_seen[pass][i] = 1'b0;
  review_gain_pass = pass;
  review_arm(symbol, 1'b0);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 64 * L, "gain commit");
  if (cmt_symbol != symbol)
    fail($sformatf("review-gain: pass %0d marker at symbol %0d, armed at %0d", pass, cmt_symbol,
                   symbol));
  run(2 * REVIEW_GAIN_SPAN / L + 8);
  review_gain_pass = -1;
  $display("review-gain: pass %0d (%s) done, gain commit at symbol %0d (lane %0d), %0d SNR estimates before it",
           pass, review_pick(pass == 0, "mixed", review_pick(pass == 1, "old only", "new only")), symbol, symbol % L,
           seq);
endtask

task automatic test_review_gain();
  longint symbol = -1;
  int mixed = 0;
  int differ[2] = '{0, 0};
  for (int pass = 0; pass < 3; pass++) review_gain_run(pass, symbol);
  for (int i = 0; i < REVIEW_GAIN_SYMS; i++) begin
    int rel = i - REVIEW_GAIN_SPAN;
    int ref_pass = (rel < 0) ? 1 : 2;
    if (!review_gain_seen[0][i] || !review_gain_seen[1][i] || !review_gain_seen[2][i]) begin
      fail($sformatf("review-gain: symbol S%s was not captured in every pass", review_sgn(rel)));
      continue;
    end
    if (review_gain_sym[1][i][0] != review_gain_sym[2][i][0] ||
        review_gain_sym[1][i][1] != review_gain_sym[2][i][1])
      differ[(rel < 0) ? 0 : 1]++;
    for (int p = 0; p < 2; p++) begin
      if (review_gain_sym[0][i][p] != review_gain_sym[ref_pass][i][p]) begin
        mixed++;
        if (mixed <= 8)
          $display(
              "review-gain: symbol S%s (%0d, lane %0d) %s: hard/LLRs 0x%07h, the %s-only run gives 0x%07h",
              review_sgn(rel), symbol + rel, (symbol + rel) % L, review_pick(p == 1, "Y", "X"), review_gain_sym[0][i][p],
              review_pick(rel < 0, "old", "new"), review_gain_sym[ref_pass][i][p]);
      end
    end
  end
  $display("review-gain: gains %0d and %0d differ on %0d symbols before S and %0d from S on",
           ZR_RST_MON_LLR_GAIN, REVIEW_GAIN_NEW, differ[0], differ[1]);
  if (differ[0] < REVIEW_GAIN_SPAN / 2 || differ[1] < REVIEW_GAIN_SPAN / 2)
    fail("review-gain: the two gains give the same LLRs on too many symbols to tell them apart");
  if (mixed != 0)
    fail($sformatf("review-gain: %0d symbol outputs from S-%0d to S+%0d differ from the run of their side",
                   mixed, REVIEW_GAIN_SPAN, REVIEW_GAIN_SPAN));
endtask

// ---------------------------------------------------------------------------
// Step ladder: a lower RUNG_BEATS mid-rung, and the ladder turned on again

typedef struct {
  longint beat;
  int rung;
  bit cmt;
  bit reacq;
} review_rung_t;

review_rung_t review_rungs[$];
longint review_err_beats = 0;
int review_rung_last = -1;

// Log every rung change and every marked beat on err_*
always @(negedge clk) begin : review_rung_monitor
  review_rung_t entry;
  if (!rst_n) begin
    review_err_beats = 0;
    review_rung_last = -1;
  end else if (dut.err_sb[ZR_SB_VLD]) begin
    entry.beat = review_err_beats;
    entry.rung = int'(dut.u_err.err_rung);
    entry.cmt = dut.err_sb[ZR_SB_CMT];
    entry.reacq = dut.err_sb[ZR_SB_REACQ];
    if (entry.rung != review_rung_last || entry.cmt || entry.reacq) review_rungs.push_back(entry);
    review_rung_last = entry.rung;
    review_err_beats++;
  end
end

function automatic int review_rung_at(longint beat);
  int rung = -1;
  foreach (review_rungs[i]) if (review_rungs[i].beat <= beat) rung = review_rungs[i].rung;
  return rung;
endfunction

// First beat after a given one whose rung differs from that beat's
function automatic longint review_rung_change(longint beat, output int rung);
  int held = review_rung_at(beat);
  rung = -1;
  foreach (review_rungs[i]) begin
    if (review_rungs[i].beat > beat && review_rungs[i].rung != held) begin
      rung = review_rungs[i].rung;
      return review_rungs[i].beat;
    end
  end
  return -1;
endfunction

// Last marked beat on err_* (cmt or reacq)
function automatic longint review_rung_marker(bit reacq);
  for (int i = review_rungs.size() - 1; i >= 0; i--)
    if (reacq ? review_rungs[i].reacq : review_rungs[i].cmt) return review_rungs[i].beat;
  return -1;
endfunction

task automatic review_rung_commit(int rung_beats, string what, output longint beat);
  host.write(12'(ZR_ERR_LADDER), rung_beats, 1'b0, 4'hf, 0);
  arm_next_and_wait(what);
  beat = review_rung_marker(1'b0);
  $display("review-ladder: RUNG_BEATS %0d committed on error beat %0d (%s), rung %0d there",
           rung_beats, beat, what, review_rung_at(beat));
endtask

task automatic review_rung_reacq(output longint beat);
  host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  run(REVIEW_CSR_TO_MIMO + ZR_LAT_ERR + 16);
  beat = review_rung_marker(1'b1);
  $display("review-ladder: reacquisition on error beat %0d", beat);
endtask

task automatic review_wait_beats(longint beat);
  while (review_err_beats < beat) @(posedge clk);
endtask

// Check that the rung after a commit is the expected one and moves on within a rung
task automatic review_rung_next(string what, longint beat, int rung, int rung_beats);
  longint change;
  int next_rung;
  review_wait_beats(beat + rung_beats + 8);
  if (review_rung_at(beat) != rung)
    fail($sformatf("review-ladder: %s, error beat %0d on rung %0d, expected %0d", what, beat,
                   review_rung_at(beat), rung));
  change = review_rung_change(beat, next_rung);
  if (change < 0 || change - beat > rung_beats || next_rung != rung + 1)
    fail($sformatf(
         "review-ladder: %s, rung %0d at error beat %0d, expected within %0d beats of beat %0d, seen %s",
         what, rung + 1, beat, rung_beats, beat,
         review_pick(change < 0, "no change", $sformatf("rung %0d at beat %0d", next_rung, change))));
  else
    $display("review-ladder: %s, rung %0d from error beat %0d, %0d beats after the commit", what,
             next_rung, change, change - beat);
endtask

localparam int REVIEW_RUNG_FIRST = 1500;
localparam int REVIEW_RUNG_LOW = 1024;
localparam int REVIEW_RUNG_INTO = 300;
localparam int REVIEW_RUNG_OFF = 1000;

task automatic test_review_ladder();
  longint start;
  longint beat;
  longint reacq_beat;
  longint off_beat;
  int change_rung;
  review_rungs.delete();
  review_restart(start);
  host.write(12'(ZR_INT_ENABLE), 0, 1'b0, 4'hf, 0);

  // lower RUNG_BEATS at about beat 1,500 of rung 0
  review_wait_beats(REVIEW_RUNG_FIRST - 20);
  review_rung_commit(REVIEW_RUNG_LOW, "lower in the middle of rung 0", beat);
  review_rung_next("lower in the middle of rung 0", beat, 0, REVIEW_RUNG_LOW);

  // restart, then rung 1 after exactly RUNG_BEATS
  review_rung_reacq(reacq_beat);
  review_wait_beats(reacq_beat + REVIEW_RUNG_LOW + 8);
  beat = review_rung_change(reacq_beat, change_rung);
  if (review_rung_at(reacq_beat) != 0 || beat != reacq_beat + REVIEW_RUNG_LOW || change_rung != 1)
    fail($sformatf("review-ladder: after the reacquisition at beat %0d, rung 1 expected at beat %0d, seen rung %0d at beat %0d",
                   reacq_beat, reacq_beat + REVIEW_RUNG_LOW, change_rung, beat));

  // turn the ladder off inside rung 1, then on again after more than a rung
  review_wait_beats(reacq_beat + REVIEW_RUNG_LOW + REVIEW_RUNG_INTO);
  review_rung_commit(0, "off inside rung 1", off_beat);
  review_wait_beats(off_beat + 8);
  if (review_rung_at(off_beat) != 15 || review_rung_change(off_beat, change_rung) >= 0)
    fail($sformatf("review-ladder: rung %0d with the ladder off from beat %0d, expected 15",
                   (review_rung_change(off_beat, change_rung) >= 0) ? change_rung :
                   review_rung_at(off_beat), off_beat));
  review_wait_beats(off_beat + REVIEW_RUNG_OFF);
  review_rung_commit(REVIEW_RUNG_LOW, "on again after rung 1", beat);
  review_rung_next("on again after rung 1", beat, 1, REVIEW_RUNG_LOW);

  // off, a restart while off, then on: the ladder starts at rung 0
  review_rung_commit(0, "off before a restart", off_beat);
  review_wait_beats(off_beat + 200);
  review_rung_reacq(reacq_beat);
  review_wait_beats(reacq_beat + 200);
  if (review_rung_at(reacq_beat) != 15 || review_rung_change(reacq_beat, change_rung) >= 0)
    fail($sformatf("review-ladder: the ladder is off, but the reacquisition at beat %0d does not hold rung 15",
                   reacq_beat));
  review_rung_commit(REVIEW_RUNG_LOW, "on again after a restart while off", beat);
  review_rung_next("on again after a restart while off", beat, 0, REVIEW_RUNG_LOW);
  run(100);
endtask

// ---------------------------------------------------------------------------
// SLIP_THR commit with a slip just before S and just after it

localparam int REVIEW_SLIP_FROM = 2500;
localparam int REVIEW_SLIP_LIMIT = 40000;
localparam int REVIEW_SLIP_QUIET = 40;
localparam int REVIEW_SLIP_LEAD = 30;

// Slips per beat on cpr_*, by the beat's symbol index
bit review_slip_on = 1'b0;
longint review_cpr_beats = 0;
longint review_slip_sym[$];
int review_slip_cnt[$];
longint review_slip_idx[$];
longint review_slip_cycle[$];

always @(negedge clk) begin : review_slip_monitor
  if (!rst_n) review_cpr_beats = 0;
  else if (dut.cpr_sb[ZR_SB_VLD]) begin
    if (review_slip_on && dut.cpr_slip_cnt != 0) begin
      review_slip_sym.push_back(review_cpr_beats * L);
      review_slip_cnt.push_back(int'(dut.cpr_slip_cnt));
      review_slip_idx.push_back(longint'(dut.cpr_slip_idx));
      review_slip_cycle.push_back(now());
    end
    review_cpr_beats++;
  end
end

function automatic void review_slip_clear();
  review_slip_sym.delete();
  review_slip_cnt.delete();
  review_slip_idx.delete();
  review_slip_cycle.delete();
endfunction

// Scout with the reset threshold: a beat with one slipped group and none
// near it, whose slip CNT_SLIP counted. CNT_SLIP and SLIP_IDX are polled back
// to back, because a slip before the carrier is acquired can show on
// cpr_slip_cnt without a count.
task automatic review_slip_scout(output longint slip, output longint prev_slip,
                                 output longint count, output longint slip_cycle);
  longint start;
  longint cand;
  longint read_cycle[$];
  longint read_count[$];
  longint read_index[$];
  longint before_count;
  longint before_index;
  longint after_count;
  bit [31:0] data;
  bit [31:0] index_lo;
  int judged = 0;
  int n;
  slip = -1;
  prev_slip = 0;
  review_slip_clear();
  review_restart(start);
  review_slip_on = 1'b1;
  host.write(12'(ZR_INT_ENABLE), 0, 1'b0, 4'hf, 0);
  while (slip < 0 && now() - start < REVIEW_SLIP_LIMIT) begin
    host.read(12'(ZR_CNT_SLIP), data, 1'b0, 0);
    host.read(12'(ZR_SLIP_IDX_LO), index_lo, 1'b0, 0);
    read_cycle.push_back(now());
    read_count.push_back(longint'(data));
    read_index.push_back(longint'(index_lo));
    if (read_cycle.size() % 400 == 0)
      $display("review-slip scout: cycle %0d, %0d beats with slips, CNT_SLIP %0d", now() - start,
               review_slip_sym.size(), data);

    // judge the last slip once it has been alone for the quiet time
    n = review_slip_sym.size();
    if (n == 0 || judged == n) continue;
    cand = review_slip_cycle[n-1];
    if (now() < cand + REVIEW_SLIP_QUIET) continue;
    judged = n;
    if (cand - start < REVIEW_SLIP_FROM || review_slip_cnt[n-1] != 1) continue;
    if (n > 1 && cand - review_slip_cycle[n-2] < REVIEW_SLIP_QUIET) continue;
    before_count = -1;
    after_count = -1;
    foreach (read_cycle[i]) begin
      if (read_cycle[i] <= cand - 4) begin
        before_count = read_count[i];
        before_index = read_index[i];
      end
      if (read_cycle[i] >= cand + REVIEW_SLIP_QUIET / 2 && after_count < 0)
        after_count = read_count[i];
    end
    if (before_count < 0 || after_count != before_count + 1) continue;
    slip = review_slip_idx[n-1];
    slip_cycle = cand - start;
    prev_slip = before_index;
    count = after_count;
  end
  review_slip_on = 1'b0;
  if (slip < 0) begin
    fail($sformatf("review-slip scout: no isolated counted slip within %0d cycles", REVIEW_SLIP_LIMIT));
    return;
  end
  $display(
      "review-slip scout: CNT_SLIP %0d with the slip at symbol %0d (beat %0d, lane %0d) on cpr_* in cycle %0d, SLIP_IDX %0d before it",
      count, slip, slip / L, slip % L, slip_cycle, prev_slip);
endtask

// One pass: SLIP_THR 255 committed at symbol, checked against the scout's count
task automatic review_slip_pass(string what, longint symbol, longint slip, longint prev_slip,
                                longint count_through, longint slip_cycle, bit counted);
  longint start;
  longint index;
  bit [31:0] data;
  int errors_before = errors;
  review_restart(start);
  host.write(12'(ZR_INT_ENABLE), 0, 1'b0, 4'hf, 0);
  host.write(12'(ZR_CPR_CTRL), (32'(SLIP_THR_NONE) << ZR_CPR_CTRL_SLIP_THR_SHIFT) |
             (32'(ZR_RST_CPR_EN) << ZR_CPR_CTRL_CPR_EN_SHIFT), 1'b0, 4'hf, 0);
  while ((in_beats + REVIEW_SLIP_LEAD) * L < symbol) @(posedge clk);
  review_arm(symbol, 1'b0);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 4 * REVIEW_SLIP_LEAD, what);
  if (cmt_symbol != symbol)
    fail($sformatf("review-slip %s: marker at symbol %0d, armed at %0d", what, cmt_symbol, symbol));
  run_until(start + slip_cycle + REVIEW_SLIP_QUIET);
  host.read(12'(ZR_CNT_SLIP), data, 1'b0, 0);
  read_slip_idx(index);
  run(500);
  if (longint'(data) != count_through - (counted ? 0 : 1) ||
      index != (counted ? slip : prev_slip))
    fail($sformatf(
         "review-slip %s: SLIP_THR %0d to %0d at symbol %0d, slip at %0d: CNT_SLIP %0d and SLIP_IDX %0d expected, seen %0d and %0d",
         what, ZR_RST_SLIP_THR, SLIP_THR_NONE, symbol, slip, count_through - (counted ? 0 : 1),
         counted ? slip : prev_slip, data, index));
  host.check(12'(ZR_CNT_SLIP), data, 32'hffffffff, $sformatf("review-slip %s: CNT_SLIP 500 cycles later", what));
  $display("review-slip %s: commit at symbol %0d (lane %0d), slip group at %0d %s: %s", what, symbol,
           symbol % L, slip, review_pick(counted, "counted", "not counted"),
           review_pick(errors == errors_before, "ok", "FAILED"));
endtask

task automatic test_review_slip();
  longint slip;
  longint prev_slip;
  longint count;
  longint slip_cycle;
  review_slip_scout(slip, prev_slip, count, slip_cycle);
  if (slip < 0) return;

  // the group of the slip starts before S, so it keeps the old threshold
  review_slip_pass("slip before S", slip + 1, slip, prev_slip, count, slip_cycle, 1'b1);
  review_slip_pass("slip before S, group end", slip + 3, slip, prev_slip, count, slip_cycle, 1'b1);

  // the group of the slip starts at or after S, so it takes the new one
  review_slip_pass("slip at S", slip, slip, prev_slip, count, slip_cycle, 1'b0);
  review_slip_pass("slip after S", slip - 1, slip, prev_slip, count, slip_cycle, 1'b0);
endtask

// Dispatch the review tests
task automatic run_review_test(string name);
  case (name)
    "review-sing": test_review_sing();
    "review-gain": test_review_gain();
    "review-ladder": test_review_ladder();
    "review-slip": test_review_slip();
    default: begin
      $display("TEST FAIL: no review test named %s", name);
      $finish;
    end
  endcase
endtask
