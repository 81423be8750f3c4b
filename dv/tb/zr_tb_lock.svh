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
task automatic report_snr(string tag, int beats = 256);
  real snr_x;
  real snr_y;
  int  delay;
  int  swap;
  int  slips_x;
  int  slips_y;
  if (src_kind != SRC_CHAN) return;
  if (tb_score_snr(beats * L, L, snr_x, snr_y, delay, swap, slips_x, slips_y) != 0) begin
    $display("snr: %s, no symbols to score yet", tag);
    return;
  end
  $display(
      "snr: %s, X %.2f dB, Y %.2f dB over %0d symbols (delay %0d, swap %0d, quadrant changes %0d %0d)",
      tag, snr_x, snr_y, beats * L, delay, swap, slips_x, slips_y);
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
  if (syn_delay != ZR_RST_TR_DLY) begin
    host.write(12'(ZR_TR_SYN), (ZR_TR_SYN_RESET & ~ZR_TR_SYN_DLY_MASK) | 32'(syn_delay));
    arm_next_and_wait("synthesizer delay");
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
endtask

// QPSK first, then a 16QAM commit on the transmitter's switch symbol
task automatic test_lock_format();
  longint symbol;
  longint switch_symbol;
  lock_start();
  host.write(12'(ZR_MODE), 0);
  arm_next_and_wait("QPSK");
  run_report(run_cycles / 2, "lock-format qpsk");
  report_snr("lock-format before the switch");

  // the transmitter switches at the commit symbol, in the middle of a beat
  // arm far enough ahead that the channel has not yet made the symbol
  host.write(12'(ZR_MODE), 1);
  arm_commit(256, L / 2 + 1, 1'b0, 1'b0, symbol);
  switch_symbol = symbol;
  if (tb_chan_set_switch(1, switch_symbol) != 0)
    fail($sformatf("lock-format: channel could not switch at symbol %0d", switch_symbol));
  $display("lock-format: 16QAM from symbol %0d (lane %0d of its beat)", switch_symbol,
           switch_symbol % L);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 300, "16QAM commit");
  if (cmt_symbol != switch_symbol) fail("lock-format: commit marker on the wrong symbol");
  run_report(run_cycles / 2, "lock-format 16qam");
  report_snr("lock-format after the switch");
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

task automatic test_lock_preload();
  lock_start();
  run_report(2000, "lock-preload");
  preload_at(2, 3, 20000, "lock-preload");
  run_report(1000, "lock-preload");
  preload_at(0, L - 1, 24576, "lock-preload");
  run_report(1000, "lock-preload");
  preload_at(1, 0, 22000, "lock-preload");
  run_report(run_cycles, "lock-preload");
  $display("lock-preload: %0d preloads checked lane by lane", preload_checked);
  if (preload_checked != 3) fail("lock-preload: not every preload was checked");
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
endtask

// Timing recovery across many word wraps at a symbol clock offset
longint fine_jumps = 0;
longint fine_sat_beats = 0;
int fine_last = 0;
bit fine_watch = 1'b0;

always @(negedge clk) begin : fine_monitor
  int fine;
  int step;
  if (fine_watch && rst_n && dut.tr_sb[ZR_SB_VLD]) begin
    fine = int'($signed(dut.tr_fine));
    step = fine - fine_last;
    if (step > 4096 || step < -4096) fine_jumps++;
    if (dut.tr_sat) fine_sat_beats++;
    fine_last = fine;
  end
end

task automatic test_lock_ppm();
  longint strobes;
  int wraps;
  bit [31:0] count;
  lock_start();
  run_report(3000, "lock-ppm");
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  fine_watch = 1'b1;
  fine_jumps = 0;
  fine_sat_beats = 0;
  fine_last = int'($signed(dut.tr_fine));
  strobes = syn.strobes;
  run_report(run_cycles, "lock-ppm");
  wraps = int'((syn.phase < 0 ? -syn.phase : syn.phase) / 256);
  host.read(12'(ZR_CNT_TR_SAT), count);
  $display(
      "lock-ppm: %0d strobes, phase %0d/256 sample, %0d word wraps, %0d fine-phase jumps, %0d saturated beats, CNT_TR_SAT %0d",
      syn.strobes - strobes, syn.phase, wraps, fine_jumps, fine_sat_beats, count);
  if (wraps < 10) fail($sformatf("lock-ppm: only %0d word wraps", wraps));
  if (fine_jumps != 0) fail("lock-ppm: the fine phase jumped");
  if (fine_sat_beats != 0 || count != 0) fail("lock-ppm: the fine phase saturated");
  report_snr("lock-ppm final");
endtask
