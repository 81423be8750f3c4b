// Top-level tests, included in zr_tb_top

// Wait for the FEC port to come up after reset
task automatic wait_fec(int limit = 200);
  int waited = 0;
  while (!fec_vld && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (!fec_vld) fail($sformatf("fec_vld did not rise within %0d cycles", limit));
endtask

// Check the quiet outputs of a block in reset
task automatic check_quiet(string when);
  if (apb.pready || fec_vld || syn_stb || irq || syn_phase != 0)
    fail($sformatf(
         "reset: outputs not quiet %s (pready %0b fec_vld %0b syn_stb %0b irq %0b phase %0d)",
         when,
         apb.pready,
         fec_vld,
         syn_stb,
         irq,
         syn_phase
         ));
endtask

// Data only, sink and checker watching
task automatic test_smoke();
  apply_reset(4);
  wait_fec();
  $display("smoke: FEC port up at cycle %0d", now());
  for (int i = 0; i < run_cycles; i += 500) begin
    run(500);
    $display("smoke: cycle %0d, %0d FEC beats", now(), sink_beats);
  end
endtask

// Reset alone, in mid-traffic and followed at once by an access
task automatic test_reset();
  bit [31:0] data;
  longint start;
  longint up;

  // hold reset alone with traffic on the ADC port
  $display("reset: reset alone");
  @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b0;
  for (int i = 0; i < 8; i++) begin
    @(negedge clk);
    check_quiet("while rst_n is low");
  end
  @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b1;
  start = now();
  @(negedge clk);
  check_quiet("one edge after release");
  @(negedge clk);
  check_quiet("two edges after release");
  wait_fec();
  up = now() - start;
  $display("reset: FEC port up %0d cycles after release", up);

  // reset while data flows and an access waits
  $display("reset: reset in mid-traffic");
  run(37);
  fork
    host.read(12'h000, data);
    begin
      @(posedge clk);
      #(PERIOD / 8);
      rst_n = 1'b0;
      #1;
      check_quiet("right after rst_n fell");
    end
  join
  run(3);
  @(negedge clk);
  check_quiet("three cycles into reset");
  if (sink_started) fail("reset: sink still running in reset");
  @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b1;
  start = now();
  wait_fec();
  if (now() - start != up)
    fail($sformatf(
         "reset: FEC port up after %0d cycles, %0d after the first reset", now() - start, up));

  // access whose setup phase starts in the first cycle after release
  $display("reset: access in the first cycle after release");
  run(11);
  @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b0;
  run(4);
  #(PERIOD / 4);
  rst_n = 1'b1;
  start = now();
  host.read(12'h000, data, 1'b0, 0);
  if (now() - start != 4)
    fail($sformatf("reset: access completed %0d edges after release, expected 4", now() - start));
  $display("reset: first access done %0d cycles after release, data 0x%08h", now() - start, data);

  // hold an access through reset: nothing is accepted until release
  $display("reset: access held through reset");
  @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b0;
  @(posedge clk);
  apb.psel   <= 1'b1;
  apb.pwrite <= 1'b0;
  apb.paddr  <= 12'h000;
  apb.pstrb  <= 4'h0;
  @(posedge clk);
  apb.penable <= 1'b1;
  repeat (4) begin
    @(negedge clk);
    if (apb.pready) fail("reset: PREADY high while rst_n is low");
  end
  @(posedge clk);
  #(PERIOD / 4);
  rst_n = 1'b1;
  start = now();
  do @(negedge clk); while (!apb.pready && now() - start < 16);
  if (!apb.pready) fail("reset: held access never completed");
  else if (now() - start < 2)
    fail($sformatf("reset: held access accepted %0d edges after release", now() - start));
  @(posedge clk);
  host.idle();
  wait_fec();
  run(run_cycles);
endtask

// Feedback latency from a sample on win_* to the taps that carry its update
task automatic test_latency();
  int lane;
  int smp;
  longint seen_cycle;
  longint change_cycle;
  longint taps_cycle;
  bit [ZR_TAPBUS_W-1:0] taps_before;
  logic [$bits(dut.u_mimo.g_lane[0].u_lane.u_dot_xi.dot_taps_q)-1:0] lane_before;
  bit win_vld_q;
  int latency;

  src_kind = SRC_ZERO;
  apply_reset(4);
  wait_fec();
  run(40);

  // Put the impulse on the centre sample of a late lane. A sample in the
  // first nine of a beat shows up a cycle early as look-ahead of the beat
  // before, whose lanes only see it on an edge tap and make no update.
  lane = L - 2;
  smp = 2 * lane;
  taps_before = dut.upd_taps;
  lane_before = dut.u_mimo.g_lane[0].u_lane.u_dot_xi.dot_taps_q;
  taps_cycle = -1;
  for (int i = 0; i < 20; i++) begin
    @(negedge clk);
    if (dut.upd_taps != taps_before) fail("latency: taps move on a zero input");
  end
  impulse_smp = smp;
  impulse_value = 100;
  impulse_armed = 1'b1;

  // find the impulse on the equalizer input
  seen_cycle = -1;
  for (int i = 0; i < 40 && seen_cycle < 0; i++) begin
    @(negedge clk);
    if (dut.win_sb[ZR_SB_VLD] && (dut.win_xi != '0 || dut.win_xq != '0 || dut.win_yi != '0 ||
                                    dut.win_yq != '0))
      seen_cycle = now();
  end
  if (seen_cycle < 0) begin
    fail("latency: impulse never reached win_*");
    return;
  end
  $display("latency: impulse on win_* at cycle %0d, %0d cycles after the ADC port", seen_cycle,
           seen_cycle - impulse_cycle);
  if (seen_cycle - impulse_cycle != ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN)
    fail($sformatf(
         "latency: ADC port to win_* took %0d cycles, expected %0d",
         seen_cycle - impulse_cycle,
         ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN
         ));

  // find the first beat filtered with the updated taps
  // The components register the beat on win_* and multiply it in the next
  // cycle with their lane distribution register, so the first changed lane
  // register that meets a valid beat of the cycle before marks the first
  // beat whose FIR uses the update.
  change_cycle = -1;
  win_vld_q = 1'b0;
  for (int i = 0; i < 64 && change_cycle < 0; i++) begin
    @(negedge clk);
    if (dut.upd_taps != taps_before && taps_cycle < 0) taps_cycle = now();
    if (win_vld_q && dut.u_mimo.g_lane[0].u_lane.u_dot_xi.dot_taps_q != lane_before)
      change_cycle = now() - 1;
    win_vld_q = dut.win_sb[ZR_SB_VLD];
  end
  if (change_cycle < 0) begin
    fail("latency: no beat was filtered with the impulse's update");
    return;
  end
  latency = int'(change_cycle - seen_cycle);
  $display("latency: upd_taps changed at cycle %0d, first beat filtered with it at cycle %0d",
           taps_cycle, change_cycle);
  if (change_cycle - taps_cycle != ZR_LAT_DIST)
    fail($sformatf(
         "latency: tap distribution took %0d cycles, expected %0d",
         change_cycle - taps_cycle,
         ZR_LAT_DIST
         ));
  $display("feedback latency: %0d cycles (make test-top-latency)", latency);
  if (latency > 16) fail($sformatf("latency: %0d cycles exceeds 16", latency));
  run(20);
endtask

// Dispatch by name
task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "reset": test_reset();
    "latency": test_latency();
    "apb": test_apb();
    "commit": test_commit();
    "lock-noise": test_lock_noise();
    "lock-cold": test_lock_cold();
    "lock-format": test_lock_format();
    "lock-preload": test_lock_preload();
    "lock-mkf": test_lock_mkf();
    "lock-reacq": test_lock_reacq();
    "lock-snap": test_lock_snap();
    "lock-ppm": test_lock_ppm();
    "lock-phase": test_lock_phase();
    "lock-trgain": test_lock_trgain();
    "lock-gear": test_lock_gear();
    "lock-los": test_lock_los();
    "lock-mrot": test_lock_mrot();
    "lock-slip": test_lock_slip();
    "lock-slip-return": test_lock_slip_return();
    "commit-close": test_commit_close();
    "fe-iq", "fe-skew-p", "fe-skew-m", "fe-gain", "fe-mixed": run_fe_test(name);
    "taps-sat": test_taps_sat();
    "lock-sing", "lock-sing-cd", "lock-los-long", "lock-los-short", "lock-reinit-pre",
        "lock-reinit-reacq", "lock-llr", "apb-mon":
    run_mon_test(name);
    "review-sing", "review-gain", "review-ladder", "review-slip": run_review_test(name);
    "upd-slots": test_upd_slots();
    "lock-los-reinit": test_lock_los_reinit();
    "chk-ivl-reacq": test_chk_ivl_reacq();
    "tr-reacq-ivl": test_tr_reacq_ivl();
    default: begin
      $display("TEST FAIL: no test named %s", name);
      $finish;
    end
  endcase
endtask
