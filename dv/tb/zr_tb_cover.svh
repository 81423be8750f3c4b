// Cover-point scenarios, included in zr_tb_top

// Check the LLRs of every FEC beat around a scale commit
int cover_llr_old = -1;
int cover_llr_new = -1;
bit cover_llr_switched = 1'b0;
int cover_llr_off = -1;
longint cover_llr_beats = 0;
longint cover_llr_bad = 0;
mon_llr_exp_t cover_llr_exp[$];

always @(negedge clk) begin : cover_llr_monitor
  mon_llr_exp_t e;
  int x;
  int off;
  int scale;
  longint lam_sign;
  longint lam_amp;
  if (!rst_n) begin
    cover_llr_exp.delete();
    cover_llr_old = -1;
  end else begin
    if (cover_llr_exp.size() != 0 && cover_llr_exp[0].due == now()) begin
      e = cover_llr_exp.pop_front();
      cover_llr_beats++;
      if (fec_x_hard != e.hard[0] || fec_y_hard != e.hard[1] || fec_x_llr != e.llr[0] ||
          fec_y_llr != e.llr[1]) begin
        cover_llr_bad++;
        if (cover_llr_bad <= 3)
          fail($sformatf(
               "cover: FEC beat %0d at cycle %0d does not carry scale %0d before symbol offset %0d and %0d from it",
               fec_idx / 64'(L),
               now(),
               cover_llr_old,
               cover_llr_off,
               cover_llr_new
               ));
      end
    end

    // expect the new scale from the commit offset on
    if (cover_llr_old >= 0 && dut.cpr_sb[ZR_SB_VLD]) begin
      off = cover_llr_switched ? 0 : L;
      if (!cover_llr_switched && dut.cpr_sb[ZR_SB_CMT]) begin
        off = int'(dut.cpr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]);
        cover_llr_off = off;
        cover_llr_switched = 1'b1;
      end
      e.due = now() + ZR_LAT_DMAP;
      for (int p = 0; p < 2; p++)
      for (int j = 0; j < L; j++)
      for (int a = 0; a < 2; a++) begin
        case (2 * p + a)
          0: x = int'($signed(dut.cpr_xi[12*j+:12]));
          1: x = int'($signed(dut.cpr_xq[12*j+:12]));
          2: x = int'($signed(dut.cpr_yi[12*j+:12]));
          default: x = int'($signed(dut.cpr_yq[12*j+:12]));
        endcase
        scale = (j >= off) ? cover_llr_new : cover_llr_old;
        lam_sign = (x > 256) ? 8 * x - 1024 : (x < -256) ? 8 * x + 1024 : 4 * x;
        lam_amp = 4 * ((x < 0) ? -x : x) - 1024;
        e.hard[p][4*j+2*a] = x < 0;
        e.hard[p][4*j+2*a+1] = x > -256 && x < 256;
        e.llr[p][24*j+12*a+:6] = 6'(mon_llr_of(lam_sign, scale));
        e.llr[p][24*j+12*a+6+:6] = 6'(mon_llr_of(lam_amp, scale));
      end
      cover_llr_exp.push_back(e);
    end
  end
end

// Hold the tap register still while all four filters are frozen
longint cover_freeze_cycle = -1;
longint cover_thaw_cycle = -1;
longint cover_frozen_cycles = 0;
longint cover_frozen_moves = 0;
bit cover_freeze_watch = 1'b0;
bit cover_freeze_on = 1'b0;
bit [ZR_TAPBUS_W-1:0] cover_frozen_taps;

always @(negedge clk) begin : cover_freeze_monitor
  if (!rst_n) begin
    cover_freeze_watch = 1'b0;
  end else if (cover_freeze_watch) begin
    // Take the taps 4 cycles after the freeze marker is on err_sb, where the
    // last update before the freeze shows. Nothing may move until the thaw
    // beat's own update.
    if (dut.err_sb[ZR_SB_VLD] && dut.err_sb[ZR_SB_CMT]) begin
      if (!cover_freeze_on && cover_freeze_cycle < 0) cover_freeze_cycle = now();
      else if (cover_freeze_on && cover_freeze_cycle >= 0) cover_thaw_cycle = now();
    end
    if (cover_freeze_cycle >= 0 && now() == cover_freeze_cycle + ZR_LAT_UPD - 1) begin
      cover_frozen_taps = dut.upd_taps;
      cover_freeze_on = 1'b1;
    end else if (cover_freeze_on && (cover_thaw_cycle < 0 ||
                                     now() <= cover_thaw_cycle + ZR_LAT_UPD - 1)) begin
      cover_frozen_cycles++;
      if (dut.upd_taps != cover_frozen_taps) begin
        cover_frozen_moves++;
        if (cover_frozen_moves <= 3)
          fail($sformatf(
               "cover: a frozen tap moved at cycle %0d, %0d cycles after the freeze marker",
               now(),
               now() - cover_freeze_cycle
               ));
        cover_frozen_taps = dut.upd_taps;
      end
    end
  end
end

// Count the cycles in which the taps moved
longint cover_tap_moves = 0;
bit [ZR_TAPBUS_W-1:0] cover_tap_last;

always @(negedge clk) begin : cover_tap_monitor
  if (rst_n && dut.upd_taps != cover_tap_last) cover_tap_moves++;
  cover_tap_last = dut.upd_taps;
end

// Write shadowed settings, commit them at a lane offset and check the commit at the top
task automatic cover_commit(int beats_ahead, int off, bit pre, bit [11:0] addrs[$],
                            bit [31:0] values[$], string what, output longint symbol);
  longint marks;
  longint dones;

  foreach (addrs[i]) host.write(addrs[i], values[i]);
  marks = cmt_count;
  dones = done_count;
  arm_commit(beats_ahead, off, pre, 1'b0, symbol);
  settings_held  = csr_settings();
  settings_watch = 1'b1;
  $display("%s: armed at symbol %0d (beat %0d lane %0d)", what, symbol, symbol / L, symbol % L);

  // check the marker on S and the sample switch on 2S - 14
  wait_cmt(marks + 1, (beats_ahead + 12) * L, what);
  if (cmt_symbol != symbol)
    fail($sformatf("%s: marker at symbol %0d, armed at %0d", what, cmt_symbol, symbol));
  if (cmt_pre != pre)
    fail($sformatf("%s: PRE on the marker is %0d, armed with %0d", what, cmt_pre, pre));
  if (scmt_point != 2 * symbol - 10 - ZR_SMP_LOOKBACK)
    fail($sformatf("%s: sample switch at %0d, expected %0d", what, scmt_point,
                   2 * symbol - 10 - ZR_SMP_LOOKBACK));

  // wait for completion and read the settings back
  wait_done(dones + 1, ZR_LAT_TOTAL + 8, what);
  settings_watch = 1'b0;
  if (done_cycle - cmt_cycle != ZR_LAT_TOTAL)
    fail($sformatf("%s: marker took %0d cycles to zr_dmap, expected %0d", what,
                   done_cycle - cmt_cycle, ZR_LAT_TOTAL));
  if (cmt_count != marks + 1)
    fail($sformatf("%s: %0d markers for one commit", what, cmt_count - marks));
  expect_status(ZR_STATUS_DONE, ZR_STATUS_DONE | ZR_STATUS_LOCKED | ZR_STATUS_MARKED |
                ZR_STATUS_ARMED, what);
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE, ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL, what);
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
  foreach (addrs[i]) host.check(addrs[i], values[i], 32'hffffffff, $sformatf("%s read back", what));
endtask

// Add a register write to the list of a commit, starting a new list on request
task automatic cover_set(inout bit [11:0] addrs[$], inout bit [31:0] values[$],
                         input bit [11:0] addr, input bit [31:0] value, input bit first = 1'b0);
  if (first) begin
    addrs.delete();
    values.delete();
  end
  addrs.push_back(addr);
  values.push_back(value);
endtask

// Build UPD_CTRL without leakage
function automatic bit [31:0] cover_upd_ctrl(int msel, int step, int freeze);
  return (32'(step) << ZR_UPD_CTRL_STEP_SHIFT) | (32'(freeze) << ZR_UPD_CTRL_FREEZE_SHIFT) |
      32'(msel);
endfunction

// Build DMAP_CTRL
function automatic bit [31:0] cover_dmap_ctrl(int scale, bit auto_scale);
  return 32'(scale) | (auto_scale ? 32'h100 : 32'h0);
endfunction

// Step m through all twelve changes between 1, 2, 4 and 8 while converged
localparam int COVER_SETTLE = 3000;
localparam int COVER_GAP = 300;
localparam int COVER_LLR_SCALE = 48;

task automatic test_cover_m();
  int msel_seq[12] = '{0, 1, 0, 2, 0, 3, 1, 2, 1, 3, 2, 3};
  int offsets[3] = '{0, L / 2, L - 1};
  int msel;
  int step;
  int freeze;
  int scale;
  bit auto_scale;
  int fe_ctrl;
  int cpr_ctrl;
  bit [11:0] addrs[$];
  bit [31:0] values[$];
  longint symbol;
  longint moves;
  string what;

  lock_start();
  run_report(COVER_SETTLE, "cover-m");
  report_snr("cover-m converged", 1024);
  msel = int'(dut.csr_upd_msel);
  if (msel != 3) fail($sformatf("cover-m: MSEL %0d after reset, expected 3", msel));

  step = ZR_RST_STEP;
  freeze = 0;
  scale = ZR_RST_LLR_SCALE;
  auto_scale = 1'b1;
  fe_ctrl = 32'h190E4A01;
  cpr_ctrl = 32'h00002801;
  foreach (msel_seq[i]) begin
    addrs.delete();
    values.delete();
    what = $sformatf("cover-m m %0d to %0d", 1 << msel, 1 << msel_seq[i]);

    // add the other setting classes to some commits
    case (i)
      0: begin
        auto_scale = 1'b0;
        addrs.push_back(12'(ZR_DMAP_CTRL));
        values.push_back(cover_dmap_ctrl(scale, auto_scale));
      end
      1: step = ZR_RST_STEP + 1;
      3: step = ZR_RST_STEP;
      5: freeze = 4'hf;
      6: freeze = 0;
      7: fe_ctrl = 32'h190E4B01;
      8: cpr_ctrl = 32'h00002C01;
      9: fe_ctrl = 32'h190E4A01;
      10: cpr_ctrl = 32'h00002801;
      11: begin
        auto_scale = 1'b1;
        scale = ZR_RST_LLR_SCALE;
        addrs.push_back(12'(ZR_DMAP_CTRL));
        values.push_back(cover_dmap_ctrl(scale, auto_scale));
      end
      default: ;
    endcase
    if (i == 7 || i == 9) begin
      addrs.push_back(12'(ZR_FE_CTRL));
      values.push_back(32'(fe_ctrl));
    end
    if (i == 8 || i == 10) begin
      addrs.push_back(12'(ZR_CPR_CTRL));
      values.push_back(32'(cpr_ctrl));
    end
    addrs.push_back(12'(ZR_UPD_CTRL));
    values.push_back(cover_upd_ctrl(msel_seq[i], step, freeze));

    // watch the freeze from its marker to the thaw
    if (i == 5) begin
      cover_freeze_cycle = -1;
      cover_thaw_cycle = -1;
      cover_freeze_on = 1'b0;
      cover_frozen_moves = 0;
      cover_frozen_cycles = 0;
      cover_freeze_watch = 1'b1;
    end
    cover_commit(i % 3, offsets[i%3], 1'b0, addrs, values, what, symbol);
    if (int'(dut.csr_upd_msel) != msel_seq[i])
      fail($sformatf("%s: csr_upd_msel is %0d", what, dut.csr_upd_msel));
    msel = msel_seq[i];
    if (i == 5) begin
      if (cover_tap_moves == moves) fail("cover-m: the taps did not move before the freeze");
      run(COVER_GAP);
      moves = cover_tap_moves;
    end
    if (i == 6) begin
      run(ZR_LAT_TOTAL);
      cover_freeze_watch = 1'b0;
      $display("cover-m: taps held for %0d cycles under the freeze, %0d moves", cover_frozen_cycles,
               cover_frozen_moves);
      if (cover_freeze_cycle < 0 || cover_thaw_cycle < 0 || cover_frozen_cycles < COVER_GAP)
        fail("cover-m: the freeze and thaw markers were not both seen on err_sb");
      run(COVER_GAP);
      if (cover_tap_moves == moves) fail("cover-m: the taps did not move after the thaw");
    end else if (i != 5) begin
      moves = cover_tap_moves;
      run(COVER_GAP);
    end

    // commit an LLR scale inside a beat
    if (i == 1) begin
      cover_llr_old = scale;
      cover_llr_new = COVER_LLR_SCALE;
      cover_llr_switched = 1'b0;
      cover_llr_off = -1;
      cover_llr_beats = 0;
      cover_llr_bad = 0;
      scale = COVER_LLR_SCALE;
      addrs.delete();
      values.delete();
      addrs.push_back(12'(ZR_DMAP_CTRL));
      values.push_back(cover_dmap_ctrl(scale, auto_scale));
      cover_commit(1, L / 2 + 1, 1'b0, addrs, values, "cover-m LLR scale", symbol);
      run(64);
      cover_llr_old = -1;
      run(ZR_LAT_DMAP + 1);
      $display("cover-m: %0d FEC beats checked around the scale commit at offset %0d, %0d differed",
               cover_llr_beats, cover_llr_off, cover_llr_bad);
      if (cover_llr_off != L / 2 + 1)
        fail($sformatf("cover-m: the scale commit reached cpr_sb at offset %0d", cover_llr_off));
      if (cover_llr_beats < 64) fail("cover-m: too few FEC beats checked around the scale commit");
    end
  end
  report_snr("cover-m final", 1024);
  check_outcome("cover-m", done_cycle);
endtask

// Run a write whose access edge is the given rising edge
task automatic write_at_edge(longint access_edge, bit [11:0] addr, bit [31:0] data, bit exp_err);
  if (now() > access_edge - 2) begin
    fail($sformatf("cover: edge %0d has passed, now %0d", access_edge, now()));
    return;
  end
  while (now() < access_edge - 2) @(posedge clk);
  host.write(addr, data, exp_err, 4'hf, 0);
  if (now() != access_edge)
    fail($sformatf("cover: write at 0x%03h ended at edge %0d, not %0d", addr, now(), access_edge));
endtask

// Arm a commit and cancel it at an edge relative to that of its first marker
task automatic cover_cancel_at(int lead, string what);
  longint symbol;
  longint arm_edge;
  longint arm_beat;
  longint first_beat;
  longint first_edge;
  longint marks;
  longint smarks;
  bit accept;

  marks = cmt_count;
  smarks = scmt_count;
  arm_commit(4, 3, 1'b0, 1'b0, symbol);
  arm_edge = now();
  arm_beat = in_beats;

  // find the edge of the sample marker, which comes first
  first_beat = (2 * symbol - 10 - ZR_SMP_LOOKBACK) / (2 * L);
  first_edge = arm_edge + first_beat - arm_beat;
  accept = lead > 0;
  $display("%s: armed at symbol %0d, first marker due at edge %0d, cancel at edge %0d", what,
           symbol, first_edge, first_edge - lead);
  write_at_edge(first_edge - lead, 12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL, !accept);
  if (accept) begin
    expect_status(0, ZR_STATUS_ARMED | ZR_STATUS_LOCKED | ZR_STATUS_MARKED |
                  ZR_STATUS_CANCEL_REFUSED, what);
    host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_FAIL, ZR_INT_CMT_FAIL | ZR_INT_CMT_DONE, what);
    run(12);
    if (cmt_count != marks || scmt_count != smarks)
      fail($sformatf("%s: a cancelled commit set a marker", what));
  end else begin
    expect_status(ZR_STATUS_CANCEL_REFUSED | ZR_STATUS_LOCKED,
                  ZR_STATUS_CANCEL_REFUSED | ZR_STATUS_LOCKED, what);
    host.check(12'(ZR_INT_STATUS), 0, ZR_INT_CMT_FAIL, $sformatf("%s, CMT_FAIL", what));
    wait_done(done_count + 1, ZR_LAT_TOTAL + 12 * L, what);
    if (cmt_symbol != symbol)
      fail($sformatf("%s: marker at symbol %0d, armed at %0d", what, cmt_symbol, symbol));
    expect_status(ZR_STATUS_DONE, ZR_STATUS_DONE | ZR_STATUS_LOCKED, $sformatf("%s, done", what));
  end
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  $display("%s: cancel %0d edges before the first marker %s", what, lead,
           accept ? "accepted" : "refused");
endtask

// Refusals, the cancel window, a wait state and one commit per setting class
task automatic test_cover_apb();
  bit [31:0] data;
  bit [31:0] value;
  bit [11:0] addrs[$];
  bit [31:0] values[$];
  bit [11:0] unmapped[6] = '{12'h008, 12'h02C, 12'h104, 12'h950, 12'h9FC, 12'hFFC};
  longint start;
  longint symbol;
  int waits;
  int msel_max;

  // start an access right after reset
  apply_reset(4);
  start = now() - 1;
  waits = host.wait_states;
  host.read(12'(ZR_ID), data, 1'b0, 0);
  $display("cover-apb: first access ended %0d edges after release with %0d wait states",
           now() - start, host.wait_states - waits);
  if (host.wait_states - waits != 1 || now() - start != 4 || data != ZR_ID_VALUE)
    fail("cover-apb: the first access after reset did not take exactly one wait state");
  wait_fec();
  host.write(12'(ZR_INT_ENABLE), ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL);

  // refuse unmapped words
  foreach (unmapped[k]) begin
    host.read(unmapped[k], data, 1'b1);
    if (data != 0)
      fail($sformatf("cover-apb: refused read of 0x%03h returned 0x%08h", unmapped[k], data));
    host.write(unmapped[k], 32'h1234_5678, 1'b1);
  end

  // refuse writes to read-only registers
  host.write(12'(ZR_ID), 32'h0, 1'b1);
  host.write(12'(ZR_CONFIG), 32'h0, 1'b1);
  host.write(12'(ZR_STATUS), 32'hffffffff, 1'b1);
  host.write(12'(ZR_INDEX_LO), 32'h0, 1'b1);
  host.check(12'(ZR_ID), ZR_ID_VALUE, 32'hffffffff, "ID after a refused write");
  host.check(12'(ZR_CONFIG), (32'(ZR_UPD_LANES) << 8) | 32'(L), 32'hffffffff,
             "CONFIG after a refused write");

  // refuse partial tap writes
  host.write(12'(ZR_TAP_BASE + 4 * 10), 32'h0000_2000, 1'b1, 4'b0111);
  host.write(12'(ZR_TAP_BASE + 4 * 10), 32'h0000_2000, 1'b1, 4'b1110);
  host.write(12'(ZR_TAP_BASE + 4 * 10), 32'h0000_6000, 1'b0, 4'b1111);

  // Refuse an MSEL above the update lanes. The check applies to the MSEL
  // that results after the strobes, so a write that leaves byte 0 is taken.
  host.read(12'(ZR_UPD_CTRL), value);
  msel_max = (ZR_UPD_LANES >= 8) ? 3 : 2;
  if (value[1:0] != 2'(msel_max)) fail($sformatf("cover-apb: MSEL resets to %0d", value[1:0]));
  if (msel_max < 3) begin
    host.write(12'(ZR_UPD_CTRL), (value & ~32'h3) | 32'h3, 1'b1);
    host.check(12'(ZR_UPD_CTRL), value, 32'hffffffff, "UPD_CTRL after a refused MSEL");
    host.write(12'(ZR_UPD_CTRL), (value & ~32'h3) | 32'h3, 1'b1, 4'b0001);
    host.write(12'(ZR_UPD_CTRL), (value & ~32'h3) | 32'h3 | (32'h1 << ZR_UPD_CTRL_FREEZE_SHIFT),
               1'b0, 4'b1110);
    host.check(12'(ZR_UPD_CTRL), value | (32'h1 << ZR_UPD_CTRL_FREEZE_SHIFT), 32'hffffffff,
               "UPD_CTRL written above byte 0");
    host.write(12'(ZR_UPD_CTRL), value);
    $display("cover-apb: MSEL 3 refused at %0d update lanes", ZR_UPD_LANES);
  end else begin
    host.write(12'(ZR_UPD_CTRL), (value & ~32'h3) | 32'h3);
    $display("cover-apb: every MSEL is legal at %0d update lanes", ZR_UPD_LANES);
  end

  // refuse bad commands
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL, 1'b1);
  expect_status(ZR_STATUS_CANCEL_REFUSED, ZR_STATUS_CANCEL_REFUSED | ZR_STATUS_LOCKED,
                "cover-apb cancel with nothing armed");
  host.check(12'(ZR_INT_STATUS), 0, ZR_INT_CMT_FAIL, "cover-apb CMT_FAIL after a refused cancel");
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_CANCEL, 1'b1);
  expect_status(ZR_STATUS_CANCEL_REFUSED, ZR_STATUS_LOCKED | ZR_STATUS_ARM_REFUSED |
                ZR_STATUS_CANCEL_REFUSED, "cover-apb ARM with CANCEL");
  host.check(12'(ZR_INT_STATUS), 0, ZR_INT_CMT_FAIL, "cover-apb CMT_FAIL after ARM with CANCEL");
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_CANCEL, 1'b0, 4'b1110);
  arm_commit(0, 0, 1'b0, 1'b1, symbol, -1);
  expect_status(ZR_STATUS_ARM_REFUSED, ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED,
                "cover-apb arm one symbol inside the lead");
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_FAIL, ZR_INT_CMT_FAIL,
             "cover-apb CMT_FAIL after a late arm");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // refuse writes to the locked bank
  arm_commit(400, 1, 1'b0, 1'b0, symbol);
  expect_status(ZR_STATUS_ARMED | ZR_STATUS_LOCKED, ZR_STATUS_ARMED | ZR_STATUS_LOCKED |
                ZR_STATUS_MARKED | ZR_STATUS_ARM_REFUSED, "cover-apb armed");
  host.write(12'(ZR_MODE), 32'h0, 1'b1);
  host.write(12'(ZR_UPD_CTRL), 32'h0, 1'b1);
  host.write(12'(ZR_CMT_IDX_LO), 32'h0, 1'b1);
  host.write(12'(ZR_TAP_BASE + 4 * 10), 32'h0000_2000, 1'b1);
  host.check(12'(ZR_MODE), ZR_MODE_RESET, 32'hffffffff, "cover-apb MODE while locked");
  host.check(12'(ZR_CMT_IDX_LO), symbol[31:0], 32'hffffffff, "cover-apb CMT_IDX_LO while locked");
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM, 1'b1);
  expect_status(ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED | ZR_STATUS_ARMED,
                ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED | ZR_STATUS_ARMED,
                "cover-apb arm while armed");
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL);
  expect_status(0, ZR_STATUS_ARMED | ZR_STATUS_LOCKED | ZR_STATUS_CANCEL_REFUSED,
                "cover-apb cancel of a distant commit");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  $display("cover-apb: refusals of the locked bank checked");

  // cancel around the first marker
  cover_cancel_at(1, "cover-apb cancel one edge early");
  cover_cancel_at(0, "cover-apb cancel on the marker edge");
  cover_cancel_at(2, "cover-apb cancel two edges early");

  // commit each setting class
  cover_set(addrs, values, 12'(ZR_MODE), 32'h0, 1'b1);
  cover_set(addrs, values, 12'(ZR_FE_CTRL), 32'h190E4B01);
  cover_set(addrs, values, 12'(ZR_ERR_AMP), 32'h0000000B);
  cover_commit(0, 0, 1'b0, addrs, values, "cover-apb format, front end, amplitude loop", symbol);
  write_preload(20000);
  cover_set(addrs, values, 12'(ZR_DMAP_CTRL), cover_dmap_ctrl(40, 1'b0), 1'b1);
  cover_set(addrs, values, 12'(ZR_UPD_CTRL), cover_upd_ctrl(1, ZR_RST_STEP + 1, 4'h2));
  cover_commit(1, L / 2, 1'b1, addrs, values, "cover-apb preload, LLR scale, m, step, freeze",
               symbol);
  cover_set(addrs, values, 12'(ZR_MODE), 32'h1, 1'b1);
  cover_set(addrs, values, 12'(ZR_FE_CTRL), 32'h190E4A01);
  cover_set(addrs, values, 12'(ZR_ERR_AMP), 32'h0000000C);
  cover_set(addrs, values, 12'(ZR_DMAP_CTRL), ZR_DMAP_CTRL_RESET);
  cover_set(addrs, values, 12'(ZR_UPD_CTRL), cover_upd_ctrl(msel_max, ZR_RST_STEP, 0));
  cover_commit(2, L - 1, 1'b0, addrs, values, "cover-apb every class back", symbol);
  run(run_cycles);
endtask

// Run a cover-point scenario by name
task automatic run_cover_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "cover-m": test_cover_m();
    "cover-apb": test_cover_apb();
    default: found = 1'b0;
  endcase
endtask
