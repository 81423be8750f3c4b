// Closest commit sequences at the top level, included in zr_tb_top

// Lane gains that the commits alternate between, unsigned Q2.14
localparam int CLOSE_GAIN_LOW = 15565;
localparam int CLOSE_GAIN_HIGH = 16384;

// Bits of STATUS that the commit sequencer drives
localparam bit [31:0] CLOSE_STATUS_MASK = ZR_STATUS_ARMED | ZR_STATUS_MARKED | ZR_STATUS_LOCKED |
    ZR_STATUS_DONE | ZR_STATUS_ARM_REFUSED | ZR_STATUS_CANCEL_REFUSED;

// Stage both lane gains of X and Y
task automatic close_gains(int gain);
  host.write(12'(ZR_FE_GAIN_X), (32'(gain) << 16) | 32'(gain), 1'b0, 4'hf, 0);
  host.write(12'(ZR_FE_GAIN_Y), (32'(gain) << 16) | 32'(gain), 1'b0, 4'hf, 0);
endtask

// Wait for the markers of an accepted commit and check where they sit
task automatic close_markers(string what, longint symbol, longint marks, longint scmts);
  wait_cmt(marks + 1, 40 * L, what);
  if (cmt_count != marks + 1 || scmt_count != scmts + 1)
    fail($sformatf(
         "commit-close: %s set %0d commit and %0d sample markers, expected one each",
         what,
         cmt_count - marks,
         scmt_count - scmts
         ));
  if (cmt_symbol != symbol)
    fail($sformatf("commit-close: %s marker at symbol %0d, expected %0d", what, cmt_symbol, symbol
         ));
  if (scmt_point != 2 * symbol - 10 - ZR_SMP_LOOKBACK)
    fail($sformatf(
         "commit-close: %s sample switch at %0d, expected %0d",
         what,
         scmt_point,
         2 * symbol - 10 - ZR_SMP_LOOKBACK
         ));
  $display("commit-close: %s marked at symbol %0d (beat %0d lane %0d) in cycle %0d", what,
           cmt_symbol, cmt_symbol / L, cmt_symbol % L, cmt_cycle);
  @(posedge clk);
endtask

// Check that the commit marked in cycle marked completed ZR_LAT_TOTAL later
task automatic close_done(string what, longint marked, longint dones);
  if (done_count != dones + 1 || done_cycle != marked + ZR_LAT_TOTAL)
    fail($sformatf(
         "commit-close: %s completed %0d times, last in cycle %0d, expected once in cycle %0d",
         what,
         done_count - dones,
         done_cycle,
         marked + ZR_LAT_TOTAL
         ));
endtask

// Commits as close as the host can place them, in lockstep: arms back to
// back while a commit is in flight, the last one at its completion edge, a
// NEXT arm in the first cycle after a completion, and arms right after one
// that name its own symbol or one within 32 samples of its sample switch
task automatic test_commit_close();
  longint s1;
  longint s2;
  longint s3;
  longint s4;
  longint near;
  longint marks;
  longint scmts;
  longint dones;
  longint marked;
  longint arm_at;
  int refused = 0;
  bit [31:0] data;

  lock_start();
  run_report(run_cycles, "commit-close");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // commit 1 at a named symbol, then arms back to back while it is in flight
  close_gains(CLOSE_GAIN_LOW);
  marks = cmt_count;
  scmts = scmt_count;
  dones = done_count;
  arm_commit(2, 3, 1'b0, 1'b0, s1);
  $display("commit-close: commit 1 armed at symbol %0d", s1);
  while (cmt_count == marks || now() + 2 <= cmt_cycle + ZR_LAT_TOTAL - 1) begin
    host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ((refused % 2 == 1) ? ZR_CMT_CTRL_NEXT : 0),
               1'b1, 4'hf, 0);
    refused++;
  end
  marked = cmt_cycle;

  // the last arm has its access edge at the completion edge
  run_until(marked + ZR_LAT_TOTAL - 1);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT, 1'b1, 4'hf, 0);
  refused++;
  $display("commit-close: %0d arms refused while commit 1 was in flight, the last at edge %0d",
           refused, now());
  close_markers("commit 1", s1, marks, scmts);
  close_done("commit 1", marked, dones);
  expect_status(ZR_STATUS_DONE | ZR_STATUS_ARM_REFUSED, CLOSE_STATUS_MASK,
                "after the arm at the completion edge of commit 1");
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL,
             ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL, "INT_STATUS after commit 1");
  host.check(12'(ZR_CMT_IDX_LO), s1[31:0], 32'hffffffff, "CMT_IDX_LO after refused NEXT arms");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // commit 2 with NEXT and other gains
  close_gains(CLOSE_GAIN_HIGH);
  marks = cmt_count;
  scmts = scmt_count;
  dones = done_count;
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT, 1'b0, 4'hf, 0);
  s2 = index_after_access() + 3 * L;
  host.check(12'(ZR_CMT_IDX_LO), s2[31:0], 32'hffffffff,
             "CMT_IDX_LO after the NEXT arm of commit 2");
  close_markers("commit 2", s2, marks, scmts);
  marked = cmt_cycle;

  // commit 3 with NEXT, its access phase in the first cycle after commit 2 completes
  run_until(marked + ZR_LAT_TOTAL);
  marks  = cmt_count;
  scmts  = scmt_count;
  arm_at = now() + 1;
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT, 1'b0, 4'hf, 0);
  s3 = index_after_access() + 3 * L;
  close_done("commit 2", marked, dones);
  dones = done_count;
  if (arm_at != marked + ZR_LAT_TOTAL + 1)
    fail($sformatf(
         "commit-close: commit 3 armed in cycle %0d, commit 2 completed at the end of %0d",
         arm_at,
         done_cycle
         ));
  if (s3 != s2 + longint'(L) * (ZR_LAT_TOTAL + 5))
    fail($sformatf(
         "commit-close: commit 3 takes symbol %0d, expected %0d",
         s3,
         s2 + longint'(L) * (ZR_LAT_TOTAL + 5)
         ));
  expect_status(ZR_STATUS_LOCKED, ZR_STATUS_LOCKED | ZR_STATUS_DONE | ZR_STATUS_ARM_REFUSED,
                "after the NEXT arm in the first cycle after commit 2");
  host.check(12'(ZR_CMT_IDX_LO), s3[31:0], 32'hffffffff,
             "CMT_IDX_LO after the NEXT arm of commit 3");
  close_markers("commit 3", s3, marks, scmts);
  marked = cmt_cycle;

  // an arm right after commit 3 completes still names S3, the same sample switch
  run_until(marked + ZR_LAT_TOTAL);
  marks = cmt_count;
  scmts = scmt_count;
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM, 1'b1, 4'hf, 0);
  close_done("commit 3", marked, dones);
  dones = done_count;
  expect_status(ZR_STATUS_DONE | ZR_STATUS_ARM_REFUSED, CLOSE_STATUS_MASK, $sformatf(
                "after the arm at symbol %0d right after commit 3", s3));
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_FAIL, ZR_INT_CMT_FAIL,
             "CMT_FAIL after the arm right after commit 3");
  host.check(12'(ZR_CMT_IDX_LO), s3[31:0], 32'hffffffff, "CMT_IDX_LO after the refused arm");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // a symbol named within 32 samples of the sample switch of commit 3
  near = s3 + 8;
  host.write(12'(ZR_CMT_IDX_LO), near[31:0], 1'b0, 4'hf, 0);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM, 1'b1, 4'hf, 0);
  expect_status(
      ZR_STATUS_DONE | ZR_STATUS_ARM_REFUSED, CLOSE_STATUS_MASK, $sformatf(
      "after the arm at symbol %0d, sample switch %0d after that of commit 3", near, 2 * (near - s3)
      ));
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_FAIL, ZR_INT_CMT_FAIL,
             "CMT_FAIL after the arm near commit 3");
  host.check(12'(ZR_CMT_IDX_LO), near[31:0], 32'hffffffff, "CMT_IDX_LO after the refused arm");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  run(8 * L);
  if (cmt_count != marks || scmt_count != scmts)
    fail("commit-close: a refused arm after commit 3 set a marker");

  // commit 4 at the earliest named symbol, with the gains of commit 1
  close_gains(CLOSE_GAIN_LOW);
  marks = cmt_count;
  scmts = scmt_count;
  arm_commit(0, 0, 1'b0, 1'b0, s4);
  close_markers("commit 4", s4, marks, scmts);
  marked = cmt_cycle;
  wait_done(dones + 1, ZR_LAT_TOTAL + 8, "commit 4");
  close_done("commit 4", marked, dones);
  expect_status(ZR_STATUS_DONE, CLOSE_STATUS_MASK, "after commit 4");
  $display("commit-close: symbols %0d, %0d, %0d and %0d, sample switches %0d apart at the closest",
           s1, s2, s3, s4, 2 * (s3 - s2));

  // run the symbols of the last commit through the FEC port in lockstep
  run_report(4 * ZR_LAT_TOTAL, "commit-close");
  host.read(12'(ZR_INT_STATUS), data);
endtask
