// Lockstep scenarios against the reference model, included in zr_tb_top

// Stored tap from a Q0.15 host value, as zr_upd keeps it
function automatic int tap_store(int value, int bw, int d);
  int shift = 15 - bw;
  int width = 1 + bw - d;
  int rounded;
  int top;
  if (shift == 0) rounded = value;
  else rounded = (value + (1 << (shift - 1)) - ((value < 0) ? 1 : 0)) >>> shift;
  top = (1 << (width - 1)) - 1;
  if (rounded > top) rounded = top;
  if (rounded < -top - 1) rounded = -top - 1;
  return rounded;
endfunction

// Print the output SNR over the last beats, after resolving the quadrant
task automatic measure_snr(input string tag, input int beats, output bit ok, output real snr_x,
                           output real snr_y);
  int delay;
  int swap;
  int slips_x;
  int slips_y;
  ok = 1'b0;
  snr_x = -99.0;
  snr_y = -99.0;
  if (src_kind != SRC_CHAN) return;
  if (tb_score_snr(beats * L, L, snr_x, snr_y, delay, swap, slips_x, slips_y) != 0) begin
    $display("snr: %s, no symbols to score yet", tag);
    return;
  end
  ok = 1'b1;
  $display(
      "snr: %s, X %.2f dB, Y %.2f dB over %0d symbols (delay %0d, swap %0d, quadrant changes %0d %0d)",
      tag, snr_x, snr_y, beats * L, delay, swap, slips_x, slips_y);
endtask

task automatic report_snr(string tag, int beats = 256);
  bit  ok;
  real snr_x;
  real snr_y;
  measure_snr(tag, beats, ok, snr_x, snr_y);
endtask

// Run with progress lines and the SNR now and then
task automatic run_report(int cycles, string tag);
  for (int done = 0; done < cycles; done += 1000) begin
    run((cycles - done < 1000) ? cycles - done : 1000);
    $display("%s: cycle %0d, %0d FEC beats, %0d lockstep cycles", tag, now(), sink_beats,
             lock_cycles);
    if ((done / 1000) % 4 == 3) report_snr(tag);
  end
endtask

// Start the block with the synthesizer delay that the testbench applies
task automatic lock_start();
  score_on = 1'b1;
  apply_reset(4);
  if (syn_delay != ZR_RST_TR_DLY || syn_ivl != ZR_RST_TR_IVL) begin
    host.write(12'(ZR_TR_SYN), (32'(syn_ivl) << ZR_TR_SYN_IVL_SHIFT) | 32'(syn_delay));
    arm_next_and_wait("synthesizer delay and interval");
  end
  host.write(12'(ZR_INT_ENABLE), ZR_INT_ALL);
endtask

// Arm a commit at the next allowed beat and wait until it completes
task automatic arm_next_and_wait(string what);
  longint symbol;
  arm_commit(0, 0, 1'b0, 1'b0, symbol, 0, 1'b1);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 8 * L, what);
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
endtask

// Arm a commit at a symbol inside a beat and wait until it completes
task automatic commit_at(int beats_ahead, int off, bit pre, string what, output longint symbol);
  arm_commit(beats_ahead, off, pre, 1'b0, symbol);
  $display("%s: armed at symbol %0d (beat %0d lane %0d)", what, symbol, symbol / L, symbol % L);
  wait_done(done_count + 1, ZR_LAT_TOTAL + (beats_ahead + 12) * L, what);
  if (cmt_symbol != symbol)
    fail($sformatf("%s: marker at %0d, armed at %0d", what, cmt_symbol, symbol));
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
endtask

// Bit-exact run of random samples
task automatic test_lock_noise();
  lock_start();
  wait_fec();
  run_report(run_cycles, "lock-noise");
endtask

// Cold start through the channel, with the SNR along the way
task automatic test_lock_cold();
  lock_start();
  run_report(run_cycles, "lock-cold");
  report_snr("lock-cold final", 1024);
  check_outcome("lock-cold");
endtask

// QPSK first, then a 16QAM commit on the transmitter's switch symbol. The
// QPSK part runs with a fixed LLR scale of 13, under which the sign LLR of a
// QPSK axis saturates only above |x| = 1.06, so the outcome checker can
// rebuild it. The 16QAM commit restores the reset scale selection.
localparam int FORMAT_QPSK_SCALE = 13;
localparam int FORMAT_LEAD = 256;

task automatic test_lock_format();
  longint symbol;
  longint switch_symbol;
  longint qpsk_cycle;
  longint arm_cycle;
  longint write_symbol;
  lock_start();
  host.write(12'(ZR_MODE), 0);
  host.write(12'(ZR_DMAP_CTRL), 32'(FORMAT_QPSK_SCALE));
  arm_next_and_wait("QPSK");
  qpsk_cycle = done_cycle;

  // run QPSK until the window that ends at the switch starts late enough
  arm_cycle = qpsk_cycle + OUTCOME_SETTLE + OUTCOME_SYMBOLS / L - FORMAT_LEAD;
  if (arm_cycle < now() + run_cycles / 2) arm_cycle = now() + run_cycles / 2;
  run_report(int'(arm_cycle - now()), "lock-format qpsk");
  report_snr("lock-format before the switch");

  // the transmitter switches at the commit symbol, in the middle of a beat
  // arm far enough ahead that the channel has not yet made the symbol
  host.write(12'(ZR_MODE), 1);
  host.write(12'(ZR_DMAP_CTRL), ZR_DMAP_CTRL_RESET);
  write_symbol = in_beats * L;
  arm_commit(FORMAT_LEAD, L / 2 + 1, 1'b0, 1'b0, symbol);
  switch_symbol = symbol;
  if (tb_chan_set_switch(1, switch_symbol) != 0)
    fail($sformatf("lock-format: channel could not switch at symbol %0d", switch_symbol));
  $display("lock-format: 16QAM from symbol %0d (lane %0d of its beat)", switch_symbol,
           switch_symbol % L);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 300, "16QAM commit");
  if (cmt_symbol != switch_symbol) fail("lock-format: commit marker on the wrong symbol");

  // score the QPSK symbols up to the switch, the last ones after the scale write
  $display("lock-format: %0d QPSK symbols from the DMAP_CTRL write at symbol %0d to the commit keep LLR_SCALE %0d",
           switch_symbol - write_symbol, write_symbol, FORMAT_QPSK_SCALE);
  check_outcome("lock-format QPSK part", qpsk_cycle, -1.0, OUTCOME_CHANGES, 1'b1);
  run_report(run_cycles / 2, "lock-format 16qam");
  report_snr("lock-format after the switch");
  check_outcome("lock-format", done_cycle);
endtask

// Preload commit at a symbol inside a beat, checked lane by lane
bit [ZR_TAPBUS_W-1:0] taps_hist[3];
bit [ZR_TAPBUS_W-1:0] preload_taps;
bit preload_watch = 1'b0;
longint preload_checked = 0;
int preload_ep = -1;
int preload_off = 0;
longint preload_cycle = -1;

always @(negedge clk) begin : preload_monitor
  int lane_ep;
  taps_hist[2] = taps_hist[1];
  taps_hist[1] = taps_hist[0];
  taps_hist[0] = dut.upd_taps;
  if (preload_watch && rst_n && dut.win_sb[ZR_SB_VLD] && dut.win_sb[ZR_SB_CMT] &&
        dut.win_sb[ZR_SB_PRE]) begin
    preload_off   = int'(dut.win_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]);
    preload_cycle = now();
    if (taps_hist[2] != preload_taps)
      fail("preload: the taps two cycles before the marked beat reached win_* are not the preload");
  end
  if (preload_watch && preload_cycle >= 0 && now() == preload_cycle + ZR_LAT_MIMO) begin
    for (int j = 0; j < L; j++) begin
      lane_ep = int'(dut.mimo_ep[ZR_EPOCH_W*j+:ZR_EPOCH_W]);
      if ((j >= preload_off) != (lane_ep == preload_ep))
        fail($sformatf(
             "preload: lane %0d (offset %0d) ran with epoch %0d, preload epoch %0d",
             j,
             preload_off,
             lane_ep,
             preload_ep
             ));
    end
    preload_checked++;
    preload_watch = 1'b0;
  end
end

// Fill the preload buffer with a spike of another height and a small tail
task automatic write_preload(int spike);
  int value;
  int bw;
  int d;
  int stored;
  preload_taps = '0;
  for (int c = 0; c < ZR_NCOEF; c++) begin
    bw = int'(ZR_TAP_BW[4*c+:4]);
    d = int'(ZR_TAP_D[4*c+:4]);
    value = (c == 10 || c == 73) ? spike : ((c % ZR_NTAPS == 9) ? 410 : 0);
    host.write(12'(ZR_TAP_BASE + 4 * c), 32'(value) & 32'hffff, 1'b0, 4'hf, 0);
    stored = tap_store(value, bw, d);
    preload_taps[32*c+:16] = 16'(stored);
  end
endtask

task automatic preload_at(int beats_ahead, int off, int spike, string what);
  longint symbol;
  write_preload(spike);
  preload_ep = (int'(dut.upd_taps_ep) + 1) % (1 << ZR_EPOCH_W);
  preload_watch = 1'b1;
  preload_cycle = -1;
  arm_commit(beats_ahead, off, 1'b1, 1'b0, symbol);
  $display("%s: preload armed at symbol %0d (beat %0d lane %0d)", what, symbol, symbol / L,
           symbol % L);
  wait_done(done_count + 1, ZR_LAT_TOTAL + (beats_ahead + 12) * L, what);
  if (cmt_symbol != symbol || !cmt_pre) fail($sformatf("%s: preload marker misplaced", what));
  if (preload_watch) fail($sformatf("%s: the preload never reached the equalizer", what));
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
endtask

// Check that the preload restarted the mode ladder in CMA. Every preload of
// this test lands more than the CMA period after reset.
task automatic preload_ladder_check(string what);
  bit [31:0] status;
  host.read(12'(ZR_STATUS), status);
  if ((status & ZR_STATUS_RDE) != 0)
    fail($sformatf("%s: the ladder is in RDE after the preload", what));
  else $display("%s: the ladder is back in CMA after the preload", what);
endtask

task automatic test_lock_preload();
  lock_start();
  run_report(2000, "lock-preload");
  preload_at(2, 3, 20000, "lock-preload");
  preload_ladder_check("lock-preload");
  run_report(1000, "lock-preload");
  preload_at(0, L - 1, 24576, "lock-preload");
  preload_ladder_check("lock-preload");
  run_report(1000, "lock-preload");
  preload_at(1, 0, 22000, "lock-preload");
  preload_ladder_check("lock-preload");
  run_report(run_cycles, "lock-preload");
  $display("lock-preload: %0d preloads checked lane by lane", preload_checked);
  if (preload_checked != 3) fail("lock-preload: not every preload was checked");
  check_outcome("lock-preload", done_cycle);
endtask

// m, k and freeze commits while the polarization turns fast
task automatic test_lock_mkf();
  longint symbol;
  lock_start();
  run_report(run_cycles / 4, "lock-mkf");
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | 0);
  commit_at(2, 3, 1'b0, "m 8 to 1", symbol);
  run_report(500, "lock-mkf");
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | 3);
  commit_at(1, 5, 1'b0, "m 1 to 8", symbol);
  run_report(500, "lock-mkf");
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP + 2) << ZR_UPD_CTRL_STEP_SHIFT) | 2);
  commit_at(0, 1, 1'b0, "k up by 2, m 4", symbol);
  run_report(500, "lock-mkf");
  host.write(
      12'(ZR_UPD_CTRL),
      (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | (32'h6 << ZR_UPD_CTRL_FREEZE_SHIFT) | 1);
  commit_at(3, L - 1, 1'b0, "freeze xy and yx, m 2", symbol);
  run_report(500, "lock-mkf");
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | 3);
  commit_at(0, 2, 1'b0, "unfreeze, m 8", symbol);
  run_report(run_cycles / 4, "lock-mkf");
  report_snr("lock-mkf final");
  check_outcome("lock-mkf", done_cycle);
endtask

// A reacquisition followed within four beats by a preload commit
task automatic test_lock_reacq();
  longint symbol;
  longint reacqs;
  lock_start();
  run_report(run_cycles / 2, "lock-reacq");
  write_preload(22000);
  preload_ep = (int'(dut.upd_taps_ep) + 2) % (1 << ZR_EPOCH_W);
  preload_watch = 1'b1;
  preload_cycle = -1;
  // The reacquisition lands three beats after the arm's index and the
  // preload two beats after that. A reacquisition on the commit beat itself
  // would be moved to the next beat.
  reacqs = reacq_count;
  arm_commit(2, 2, 1'b1, 1'b0, symbol);
  host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 12 * L, "preload after reacquisition");
  if (reacq_count != reacqs + 1) fail("lock-reacq: no reacquisition marker");
  else if ((cmt_cycle - reacq_cycle) <= 0 || (cmt_cycle - reacq_cycle) > 4)
    fail($sformatf(
         "lock-reacq: preload %0d beats after the reacquisition, wanted 1 to 4",
         cmt_cycle - reacq_cycle
         ));
  $display("lock-reacq: reacquisition, then the preload %0d beats later at symbol %0d",
           cmt_cycle - reacq_cycle, symbol);
  if (preload_watch) fail("lock-reacq: the preload never reached the equalizer");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  run_report(run_cycles / 2, "lock-reacq");
  check_outcome("lock-reacq", done_cycle);
endtask

// Snapshot while the taps move, read back through the window
bit [ZR_TAPBUS_W-1:0] snap_taps;
longint snap_count = 0;

always @(negedge clk) begin
  if (rst_n && dut.csr_snap) begin
    snap_taps = dut.upd_taps;
    snap_count++;
  end
end

task automatic test_lock_snap();
  bit [31:0] seq;
  bit [31:0] seq_after;
  bit [31:0] data;
  int bw;
  int waited;
  int re;
  int im;
  lock_start();
  run_report(run_cycles / 2, "lock-snap");
  for (int round = 0; round < 3; round++) begin
    host.read(12'(ZR_SNAP_SEQ), seq);
    host.write(12'(ZR_CMD), ZR_CMD_SNAP);
    waited = 0;
    do begin
      host.read(12'(ZR_SNAP_SEQ), seq_after);
      waited++;
    end while (seq_after == seq && waited < 16);
    if (seq_after != ((seq + 1) & 32'hffff))
      fail($sformatf("lock-snap: SNAP_SEQ went from %0d to %0d", seq, seq_after));
    for (int c = 0; c < ZR_NCOEF; c++) begin
      host.read(12'(ZR_TAP_BASE + 4 * c), data);
      bw = int'(ZR_TAP_BW[4*c+:4]);
      re = int'($signed(snap_taps[32*c+:16])) <<< (15 - bw);
      im = int'($signed(snap_taps[32*c+16+:16])) <<< (15 - bw);
      if (data != {16'(im), 16'(re)})
        fail($sformatf(
             "lock-snap: %s reads 0x%08h, snapshot held 0x%04h%04h",
             filter_name(
                 c
             ),
             data,
             16'(im),
             16'(re)
             ));
    end
    $display("lock-snap: snapshot %0d read back, taps %s since", seq_after,
             (dut.upd_taps != snap_taps) ? "moved" : "unchanged");
    run(200);
  end
  run_report(run_cycles / 2, "lock-snap");
  check_outcome("lock-snap");
endtask

// Timing recovery across many word wraps at a symbol clock offset
longint fine_jumps = 0;
longint fine_sat_beats = 0;
int fine_last = 0;
int fine_peak = 0;
bit fine_watch = 1'b0;

always @(negedge clk) begin : fine_monitor
  int fine;
  int step;
  if (fine_watch && rst_n && dut.tr_sb[ZR_SB_VLD]) begin
    fine = int'($signed(dut.tr_fine));
    step = fine - fine_last;
    if (step > 4096 || step < -4096) fine_jumps++;
    if (dut.tr_sat) fine_sat_beats++;
    if (fine > fine_peak) fine_peak = fine;
    if (-fine > fine_peak) fine_peak = -fine;
    fine_last = fine;
  end
end

// Whole sampling phase of every beat on tr_*: the coarse phase that the
// synthesizer applied to the beat on adc_* plus its fine phase. The unit
// tests of zr_tr call a step below 0.05 sample continuous.
localparam real PHASE_JUMP = 0.05;
longint tr_beats = 0;
longint phase_jumps = 0;
real phase_step_peak = 0.0;
real phase_last = 0.0;
bit phase_have_last = 1'b0;

always @(negedge clk) begin : phase_monitor
  real phase;
  real step;
  if (!rst_n) begin
    tr_beats = 0;
    phase_have_last = 1'b0;
  end else if (dut.tr_sb[ZR_SB_VLD]) begin
    phase = beat_phase[tr_beats%PHASE_RING] + real'($signed(dut.tr_fine)) / 32768.0;
    step  = phase - phase_last;
    if (step < 0.0) step = -step;
    if (fine_watch && phase_have_last) begin
      if (step > phase_step_peak) phase_step_peak = step;
      if (step > PHASE_JUMP) phase_jumps++;
    end
    phase_last = phase;
    phase_have_last = 1'b1;
    tr_beats++;
  end
end

// Start watching the fine phase of every beat afresh
task automatic fine_watch_start();
  fine_watch = 1'b1;
  fine_jumps = 0;
  fine_sat_beats = 0;
  fine_peak = 0;
  fine_last = int'($signed(dut.tr_fine));
  phase_jumps = 0;
  phase_step_peak = 0.0;
endtask

task automatic test_lock_ppm();
  longint strobes;
  int wraps;
  bit [31:0] count;
  lock_start();
  run_report(3000, "lock-ppm");
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  fine_watch_start();
  strobes = syn.strobes;
  run_report(run_cycles, "lock-ppm");
  wraps = int'((syn.phase < 0 ? -syn.phase : syn.phase) / 256);
  host.read(12'(ZR_CNT_TR_SAT), count);
  $display(
      "lock-ppm: %0d strobes, phase %0d/256 sample, %0d word wraps, %0d fine-phase jumps, %0d saturated beats, CNT_TR_SAT %0d",
      syn.strobes - strobes, syn.phase, wraps, fine_jumps, fine_sat_beats, count);
  $display("lock-ppm: whole sampling phase, largest step %.4f sample, %0d steps above %.2f",
           phase_step_peak, phase_jumps, PHASE_JUMP);
  if (wraps < 10) fail($sformatf("lock-ppm: only %0d word wraps", wraps));

  // Each coarse step moves the fine phase the other way by the same amount,
  // about 0.1 sample at an interval of 64, so only the sum must be continuous.
  if (phase_jumps != 0)
    fail($sformatf("lock-ppm: the whole sampling phase stepped by %.4f sample", phase_step_peak));
  if (fine_sat_beats != 0 || count != 0) fail("lock-ppm: the fine phase saturated");
  report_snr("lock-ppm final");
  check_outcome("lock-ppm");
endtask

// Read the live fine phase over APB
task automatic read_fine(output int fine);
  bit [31:0] data;
  host.read(12'(ZR_TR_FINE), data);
  fine = int'($signed(data[15:0]));
endtask

// A settled fine phase stays within 0.1 sample (3277 at 2^-15). Without a
// clock offset the coarse word follows tau to half a word LSB, so what is
// left is loop jitter, which the zr_tr unit tests keep below 0.022 sample at
// 8 lanes. Their 100 ppm limit leaves room for the noise and dispersion of
// the channel.
localparam int FINE_BOUND = 3277;

// The whole sampling phase, coarse word and fine phase together, must stay
// within 0.1 sample of its mean over the settled window
localparam real PHASE_REST = 0.1;

function automatic bit fine_inside(int fine);
  return fine <= FINE_BOUND && fine >= -FINE_BOUND;
endfunction

// Sampling phase in samples that the loop has reached, coarse and fine
function automatic real sampling_phase(int fine);
  return real'(longint'(syn_start) + longint'(syn_sign) * syn.phase) / 256.0 + real'(fine) / 32768.0;
endfunction

// Acquisition from a sampling phase chosen by the seed
task automatic test_lock_phase();
  int fine;
  int peak;
  int reads;
  int outside;
  longint start;
  longint settled;
  real phase;
  real phase_settled;
  real phase_dev;
  real acquired[$];
  real window[$];
  bit [31:0] count;

  // start anywhere within one symbol unless the phase is given
  if (!$test$plusargs("syn_start=")) syn_start = int'($urandom_range(511)) - 256;
  $display("lock-phase: ADC sampling phase starts at %0d/256 sample (%.3f symbol)", syn_start,
           real'(syn_start) / 512.0);
  lock_start();
  start   = now();

  // follow the fine phase while the loop acquires
  settled = -1;
  reads   = run_cycles / 200;
  for (int i = 1; i <= reads; i++) begin
    run(100);
    read_fine(fine);
    acquired.push_back(sampling_phase(fine));
    if (!fine_inside(fine)) settled = -1;
    else if (settled < 0) settled = now() - start;
    if (i % 5 == 0)
      $display(
          "lock-phase: cycle %0d, TR_FINE %0d (%.4f sample), sampling phase %.3f sample",
          now(),
          fine,
          real'(fine) / 32768.0,
          acquired[$]
      );
  end
  if (settled < 0) begin
    fail($sformatf(
         "lock-phase: TR_FINE still outside +-%0d after %0d cycles", FINE_BOUND, now() - start));
    return;
  end
  $display("lock-phase: TR_FINE inside +-%0d (0.1 sample) from %0d cycles after the start",
           FINE_BOUND, settled);
  report_snr("lock-phase settled");

  // hold the settled loop under watch, saturation counted from here
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  fine_watch_start();
  peak = 0;
  outside = 0;
  phase_settled = 0.0;
  phase_dev = 0.0;
  for (int i = 1; i <= reads; i++) begin
    run(100);
    read_fine(fine);
    phase = sampling_phase(fine);
    window.push_back(phase);
    if (fine > peak) peak = fine;
    if (-fine > peak) peak = -fine;
    if (!fine_inside(fine)) begin
      outside++;
      $display("lock-phase: TR_FINE %0d at cycle %0d is outside the bound", fine, now());
    end
    if (i % 5 == 0)
      $display(
          "lock-phase: cycle %0d, TR_FINE %0d, sampling phase %.3f sample, %0d lockstep cycles",
          now(),
          fine,
          phase,
          lock_cycles
      );
  end
  host.read(12'(ZR_CNT_TR_SAT), count);
  $display(
      "lock-phase: settled window of %0d reads, peak TR_FINE %0d (%.4f sample), CNT_TR_SAT %0d",
      reads, peak, real'(peak) / 32768.0, count);
  $display("lock-phase: every beat of the window, peak tr_fine %0d, %0d saturated, %0d jumps",
           fine_peak, fine_sat_beats, fine_jumps);

  // check that the sampling phase came to rest, not just the fine part
  foreach (window[i]) phase_settled += window[i] / real'(window.size());
  foreach (window[i]) begin
    if (window[i] - phase_settled > phase_dev) phase_dev = window[i] - phase_settled;
    if (phase_settled - window[i] > phase_dev) phase_dev = phase_settled - window[i];
  end
  settled = -1;
  foreach (acquired[i]) begin
    if (acquired[i] - phase_settled > PHASE_REST || phase_settled - acquired[i] > PHASE_REST)
      settled = -1;
    else if (settled < 0) settled = 100 * (i + 1);
  end
  $display("lock-phase: sampling phase moved %.3f to %.3f sample, within %.3f of it in the window",
           real'(syn_start) / 256.0, phase_settled, phase_dev);
  if (settled < 0) $display("lock-phase: the sampling phase was not at rest before the window");
  else
    $display("lock-phase: sampling phase at rest from about %0d cycles after the start", settled);
  if (phase_dev > PHASE_REST)
    fail($sformatf("lock-phase: sampling phase wandered %.3f sample in the window", phase_dev));
  if (outside != 0)
    fail($sformatf("lock-phase: %0d TR_FINE reads outside +-%0d after settling", outside, FINE_BOUND
         ));
  if (count != 0) fail($sformatf("lock-phase: CNT_TR_SAT counted %0d after settling", count));
  report_snr("lock-phase final", 1024);
  check_outcome("lock-phase");
endtask

// Commit new timing loop gains and see COMMIT_DONE over APB
task automatic tr_gain_commit(int kp, int ki, int beats_ahead, int off, string what);
  bit [31:0] value;
  bit [31:0] data;
  longint symbol;
  longint done_before;
  longint start;

  // stage the gains in the shadow bank
  value = (32'(ZR_RST_TR_EN) << ZR_TR_CTRL_TR_EN_SHIFT) | (32'(kp) << ZR_TR_CTRL_KP_SHIFT) |
      (32'(ki) << ZR_TR_CTRL_KI_SHIFT) | (32'(ZR_RST_TR_GEAR_KP) << ZR_TR_CTRL_GEAR_KP_SHIFT) |
      (32'(ZR_RST_TR_GEAR_KI) << ZR_TR_CTRL_GEAR_KI_SHIFT);
  host.write(12'(ZR_TR_CTRL), value);
  host.check(12'(ZR_TR_CTRL), value, 32'hffffffff, $sformatf("TR_CTRL shadow for %s", what));

  // arm and poll INT_STATUS until the commit is done
  done_before = done_count;
  arm_commit(beats_ahead, off, 1'b0, 1'b0, symbol);
  start = now();
  $display("%s: KP %0d KI %0d armed at symbol %0d (beat %0d lane %0d)", what, kp, ki, symbol,
           symbol / L, symbol % L);
  do
    host.read(12'(ZR_INT_STATUS), data);
  while ((data & ZR_INT_CMT_DONE) == 0 && now() - start < ZR_LAT_TOTAL + 16 * (beats_ahead + 12));
  if ((data & ZR_INT_CMT_DONE) == 0) begin
    fail($sformatf("%s: COMMIT_DONE not seen within %0d cycles", what, now() - start));
    return;
  end
  $display("%s: COMMIT_DONE read at cycle %0d, marker on symbol %0d left zr_dmap at cycle %0d",
           what, now(), cmt_symbol, done_cycle);
  if (done_count != done_before + 1)
    fail($sformatf("%s: %0d markers left zr_dmap, expected 1", what, done_count - done_before));
  if (cmt_symbol != symbol)
    fail($sformatf("%s: marker on symbol %0d, armed at %0d", what, cmt_symbol, symbol));
  if (!irq) fail($sformatf("%s: irq low with COMMIT_DONE set and enabled", what));
  expect_status(ZR_STATUS_DONE, ZR_STATUS_DONE | ZR_STATUS_LOCKED, $sformatf("after %s", what));
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
  host.check(12'(ZR_INT_STATUS), 0, ZR_INT_CMT_DONE, $sformatf("CMT_DONE cleared after %s", what));
  host.check(12'(ZR_TR_CTRL), value, 32'hffffffff, $sformatf("TR_CTRL after %s", what));
endtask

// Watch the fine phase for a while and print what it did
task automatic fine_report(int cycles, string tag);
  bit [31:0] count;
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  fine_watch_start();
  run_report(cycles, tag);
  host.read(12'(ZR_CNT_TR_SAT), count);
  $display("%s: peak tr_fine %0d (%.4f sample), %0d saturated beats, CNT_TR_SAT %0d", tag,
           fine_peak, real'(fine_peak) / 32768.0, fine_sat_beats, count);
endtask

// Timing loop gains widened in the middle of a beat, then narrowed back on a beat boundary
task automatic test_lock_trgain();
  lock_start();
  run_report(run_cycles / 2, "lock-trgain");
  fine_report(1000, "lock-trgain reset gains");
  tr_gain_commit(ZR_RST_TR_KP - 1, ZR_RST_TR_KI - 2, 2, L / 2 + 1, "lock-trgain wide");
  fine_report(run_cycles / 4, "lock-trgain wide gains");
  tr_gain_commit(ZR_RST_TR_KP, ZR_RST_TR_KI, 1, 0, "lock-trgain reset");
  fine_report(run_cycles / 4, "lock-trgain reset gains again");
  report_snr("lock-trgain final", 1024);
  check_outcome("lock-trgain", done_cycle);
endtask

// Gear of the timing loop: beats at the loop filter input by the gains
// they were given, and the edges of the timing lock
longint gear_narrow = 0;
longint gear_wide = 0;
int gear_rises = 0;
int gear_falls = 0;
longint gear_rise_cycle = -1;
longint gear_first_narrow = -1;
bit gear_last_lock = 1'b0;

always @(negedge clk) begin
  if (!rst_n) begin
    gear_last_lock = 1'b0;
  end else begin
    if (dut.mon_tim_lock && !gear_last_lock) begin
      gear_rises++;
      gear_rise_cycle   = now();
      gear_first_narrow = -1;
    end
    if (!dut.mon_tim_lock && gear_last_lock) gear_falls++;
    gear_last_lock = dut.mon_tim_lock;
    if (dut.u_tr.u_loop.loop_sb_s8[ZR_SB_VLD]) begin
      if (dut.u_tr.u_loop.tr_kp_gear != dut.u_tr.u_loop.tr_kp_s8) begin
        gear_narrow++;
        if (gear_first_narrow < 0) gear_first_narrow = now();
      end else begin
        gear_wide++;
      end
    end
  end
end

task automatic gear_reset_counts();
  gear_narrow = 0;
  gear_wide   = 0;
endtask

// Commit the gear offsets with the reset gains at the next allowed beat
task automatic tr_gear_commit(int gkp, int gki, string what);
  host.write(12'(ZR_TR_CTRL),
             (32'(ZR_RST_TR_EN) << ZR_TR_CTRL_TR_EN_SHIFT) |
             (32'(ZR_RST_TR_KP) << ZR_TR_CTRL_KP_SHIFT) | (32'(ZR_RST_TR_KI) << ZR_TR_CTRL_KI_SHIFT) |
             (32'(gkp) << ZR_TR_CTRL_GEAR_KP_SHIFT) | (32'(gki) << ZR_TR_CTRL_GEAR_KI_SHIFT));
  arm_next_and_wait(what);
  $display("%s: gear offsets %0d and %0d committed at cycle %0d", what, gkp, gki, now());
endtask

// Run a window and report the gains used, the timing activity and the fine phase
task automatic gear_window(int cycles, string tag, output longint narrow, output longint wide,
                           output int activity);
  bit [31:0] data;
  gear_reset_counts();
  fine_report(cycles, tag);
  narrow = gear_narrow;
  wide   = gear_wide;
  host.read(12'(ZR_MON_ACT), data);
  activity = int'(data[15:0]);
  $display("%s: %0d beats on the narrow gains, %0d on the wide gains, MON_ACT %0d", tag, narrow,
           wide, activity);
endtask

// Timing lock narrows the loop, a reacquisition widens it until lock
// returns, and a commit turns the gear off and on again at 100 ppm
localparam int GEAR_LOCK_CYCLES = 3000;

task automatic test_lock_gear();
  bit [31:0] status;
  longint narrow;
  longint wide;
  int act_narrow;
  int act_wide;
  longint reacq_at;
  int rises;

  lock_start();
  run_report(GEAR_LOCK_CYCLES, "lock-gear");
  host.read(12'(ZR_STATUS), status);
  if ((status & ZR_STATUS_TIM_LOCK) == 0) fail("lock-gear: no timing lock after the acquisition");
  if (gear_rises == 0 || gear_first_narrow < 0)
    fail("lock-gear: the loop never ran on the narrow gains");
  else
    $display(
        "lock-gear: timing lock at cycle %0d, first narrow beat at the loop filter at cycle %0d",
        gear_rise_cycle,
        gear_first_narrow
    );
  gear_window(1000, "lock-gear narrow", narrow, wide, act_narrow);
  if (wide != 0 || narrow == 0) fail("lock-gear: wide gains while timing lock was held");
  if (fine_peak > FINE_BOUND || fine_sat_beats != 0)
    fail("lock-gear: the fine phase left its bound on the narrow gains");

  // reacquire, which clears the timing lock
  rises = gear_rises;
  gear_reset_counts();
  host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  reacq_at = now();
  run_report(GEAR_LOCK_CYCLES, "lock-gear after the reacquisition");
  $display(
      "lock-gear: after the reacquisition %0d beats on the wide gains, %0d on the narrow, %0d lock falls",
      gear_wide, gear_narrow, gear_falls);
  if (gear_falls == 0 || gear_wide == 0) fail("lock-gear: the reacquisition kept the narrow gains");
  if (gear_rises == rises) fail("lock-gear: no timing lock after the reacquisition");

  // turn the gear off and on by commits
  tr_gear_commit(0, 0, "lock-gear off");
  gear_window(1000, "lock-gear off", narrow, wide, act_wide);
  if (narrow != 0) fail("lock-gear: narrow gains with the gear offsets at 0");
  tr_gear_commit(ZR_RST_TR_GEAR_KP, ZR_RST_TR_GEAR_KI, "lock-gear on");
  gear_window(1000, "lock-gear on", narrow, wide, act_narrow);
  if (narrow == 0) fail("lock-gear: the gear did not return with its offsets");
  $display("lock-gear: timing activity %0d with the gear, %0d without", act_narrow, act_wide);
  if (act_narrow >= act_wide) fail("lock-gear: the narrow gains did not lower the timing activity");
  if (fine_peak > FINE_BOUND || fine_sat_beats != 0)
    fail("lock-gear: the fine phase left its bound on the narrow gains");
  report_snr("lock-gear final", 1024);
  check_outcome("lock-gear", reacq_at);
endtask

// Loss of the optical input and its return, then a host reacquisition
localparam real LOS_SNR_BOUND = 14.0;

task automatic test_lock_los();
  int los_beats = 300;
  int fine;
  bit ok;
  real snr_x;
  real snr_y;
  bit [31:0] power;
  longint reacqs;
  longint start;
  longint back;

  void'($value$plusargs("los_beats=%d", los_beats));
  lock_start();
  run_report(run_cycles / 2, "lock-los");
  report_snr("lock-los before the loss", 1024);
  host.read(12'(ZR_FE_POW), power);
  $display("lock-los: FE_POW %0d with the signal present", power);

  // take the light away
  $display("lock-los: the host reacquires once the input is back and zr_mon has released");
  tb_chan_set_los(1);
  start = now();
  $display("lock-los: input lost at cycle %0d for %0d beats", start, los_beats);
  for (int i = 1; 100 * i + 20 < los_beats; i++) begin
    run(int'(start + 100 * i - now()));
    host.read(12'(ZR_FE_POW), power);
    read_fine(fine);
    $display("lock-los: cycle %0d without input, FE_POW %0d, TR_FINE %0d", now(), power, fine);
  end
  run(int'(start + los_beats - now()));
  tb_chan_set_los(0);
  $display("lock-los: input back at cycle %0d after %0d beats", now(), now() - start);

  // check that the loss reached the output
  measure_snr("lock-los during the loss", los_beats / 2, ok, snr_x, snr_y);
  if (!ok) fail("lock-los: no SNR while the input was lost");
  else if (snr_x >= LOS_SNR_BOUND && snr_y >= LOS_SNR_BOUND)
    fail("lock-los: the output SNR did not drop while the input was lost");

  // wait for zr_mon to release its loss of signal, if it declared one
  start = now();
  do begin
    run(16);
    host.read(12'(ZR_STATUS), power);
  end while ((power & ZR_STATUS_LOS) != 0 && now() - start < 4096);
  if ((power & ZR_STATUS_LOS) != 0)
    fail("lock-los: loss of signal not released 4096 cycles after the input came back");
  else $display("lock-los: no loss of signal asserted at cycle %0d", now());

  // reacquire from the host
  reacqs = reacq_count;
  host.write(12'(ZR_CMD), ZR_CMD_REACQ);
  start = now();
  while (reacq_count == reacqs && now() - start < 8) @(negedge clk);
  if (reacq_count != reacqs + 1) fail("lock-los: no reacquisition marker on csr_sb");
  else $display("lock-los: reacquisition marker at cycle %0d", reacq_cycle);
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // wait for the output SNR to come back
  start = now();
  back  = -1;
  for (int done = 0; done < run_cycles; done += 1000) begin
    run(1000);
    $display("lock-los: cycle %0d, %0d FEC beats, %0d lockstep cycles", now(), sink_beats,
             lock_cycles);
    measure_snr("lock-los after the return", 256, ok, snr_x, snr_y);
    if (!ok || snr_x < LOS_SNR_BOUND || snr_y < LOS_SNR_BOUND) back = -1;
    else if (back < 0) back = now() - start;
  end
  if (back >= 0)
    $display(
        "lock-los: SNR at or above %.1f dB from %0d cycles after the reacquisition on",
        LOS_SNR_BOUND,
        back
    );
  if (!ok) fail("lock-los: no SNR after the return");
  else if (snr_x < LOS_SNR_BOUND || snr_y < LOS_SNR_BOUND)
    fail($sformatf(
         "lock-los: SNR %.2f / %.2f dB after the return, below %.1f dB", snr_x, snr_y, LOS_SNR_BOUND
         ));
  else $display("lock-los: SNR back above %.1f dB on both polarizations", LOS_SNR_BOUND);
  check_outcome("lock-los", reacq_cycle);
endtask
