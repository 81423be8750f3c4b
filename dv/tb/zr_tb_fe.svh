// Front-end correction tests, included in zr_tb_top

localparam real FE_SNR_FLOOR = 14.0;
localparam real FE_SNR_GAIN = 1.0;
localparam int FE_SKEW_STEPS = 26;
localparam int FE_GS_BLK = 4;
localparam int FE_GS_STEP = 11;
localparam int FE_MIX_SPAN = 12;
localparam int FE_WIN_TAPS = 21;

// Scorer of the FEC port
bit fe_score_on = 1'b0;
int fe_llr_scale = ZR_RST_LLR_SCALE;
bit [MAX_LANES*12-1:0] fe_sym_xi;
bit [MAX_LANES*12-1:0] fe_sym_xq;
bit [MAX_LANES*12-1:0] fe_sym_yi;
bit [MAX_LANES*12-1:0] fe_sym_yq;

// Rebuild one axis in Q2.9 from its sign bit and the LLR of its amplitude bit
function automatic bit [11:0] fe_axis(bit sign, logic signed [5:0] llr_sign,
                                      logic signed [5:0] llr_amp, bit qam);
  int magnitude;
  if (qam) begin
    // amplitude LLR = S (|x| - 1/2), so |X| = 512 LLR / S + 256
    magnitude = (512 * int'(llr_amp)) / fe_llr_scale + 256;
  end else begin
    // sign LLR = S 9 x / 4, so |X| = 2048 |LLR| / (9 S)
    magnitude = (2048 * ((llr_sign < 0) ? -int'(llr_sign) : int'(llr_sign))) / (9 * fe_llr_scale);
  end
  if (magnitude < 0) magnitude = 0;
  if (magnitude > 2047) magnitude = 2047;
  return 12'(sign ? -magnitude : magnitude);
endfunction

// Rebuild the symbols of the beat on the FEC port and hand them to the aligner
task automatic fe_score_tick();
  bit qam;
  if (!rst_n || !fe_score_on || !fec_vld || !dut.dmap_sb[ZR_SB_VLD]) return;
  qam = dut.csr_fmt;
  fe_sym_xi = '0;
  fe_sym_xq = '0;
  fe_sym_yi = '0;
  fe_sym_yq = '0;
  for (int j = 0; j < L; j++) begin
    fe_sym_xi[12*j+:12] = fe_axis(fec_x_hard[4*j], fec_x_llr[24*j+:6], fec_x_llr[24*j+6+:6], qam);
    fe_sym_xq[12*j+:12] = fe_axis(fec_x_hard[4*j+2], fec_x_llr[24*j+12+:6], fec_x_llr[24*j+18+:6],
                                  qam);
    fe_sym_yi[12*j+:12] = fe_axis(fec_y_hard[4*j], fec_y_llr[24*j+:6], fec_y_llr[24*j+6+:6], qam);
    fe_sym_yq[12*j+:12] = fe_axis(fec_y_hard[4*j+2], fec_y_llr[24*j+12+:6], fec_y_llr[24*j+18+:6],
                                  qam);
  end
  tb_score_symbols(fec_idx, L, fe_sym_xi, fe_sym_xq, fe_sym_yi, fe_sym_yq);
endtask

always @(negedge clk) fe_score_tick();

// Score the FEC port instead of the zr_dmap input from now on
task automatic fe_score_start();
  score_on = 1'b0;
  fe_score_on = 1'b1;
  tb_score_clear();
endtask

// Output SNR over the last beats, rebuilt from the FEC port
task automatic fe_snr(input string tag, input int beats, output real snr);
  bit  ok;
  real snr_x;
  real snr_y;
  measure_snr(tag, beats, ok, snr_x, snr_y);
  if (!ok) fail($sformatf("%s: no symbols to score", tag));
  snr = (snr_x < snr_y) ? snr_x : snr_y;
endtask

// Commit the staged front-end registers at a symbol inside a beat
task automatic fe_commit(string what);
  longint symbol;
  commit_at(2, L / 2 + 1, 1'b0, what, symbol);
endtask

function automatic bit [31:0] fe_ctrl_word(bit dc_en, bit gs_en, bit gs_frz);
  return (32'(dc_en) << ZR_FE_CTRL_DC_EN_SHIFT) | (32'(gs_en) << ZR_FE_CTRL_GS_EN_SHIFT) |
      (32'(gs_frz) << ZR_FE_CTRL_GS_FRZ_SHIFT) | (32'(ZR_RST_DC_SHIFT) << ZR_FE_CTRL_DC_SHIFT_SHIFT) |
      (32'(FE_GS_BLK) << ZR_FE_CTRL_GS_BLK_SHIFT) | (32'(FE_GS_STEP) << ZR_FE_CTRL_GS_STEP_SHIFT) |
      (32'(ZR_RST_GS_PWR) << ZR_FE_CTRL_GS_PWR_SHIFT);
endfunction

function automatic bit [31:0] fe_skew_word(int skew_x, int skew_y);
  return (32'(skew_x & 8'h7f) << ZR_FE_SKEW_X_SHIFT) | (32'(skew_y & 8'h7f) << ZR_FE_SKEW_Y_SHIFT);
endfunction

// Write a register and read it back
task automatic fe_write(bit [11:0] addr, bit [31:0] value, string what);
  host.write(addr, value);
  host.check(addr, value, 32'hffffffff, what);
endtask

// Converge from reset without the correction, then from reset with it, and compare
task automatic fe_correct(string tag, bit [11:0] addr, bit [31:0] value);
  real snr[2];
  for (int on = 0; on < 2; on++) begin
    string phase = on ? "corrected" : "uncorrected";
    lock_start();
    fe_score_start();
    fe_write(12'(ZR_FE_CTRL), fe_ctrl_word(1'b1, 1'b0, 1'b0), {tag, ": FE_CTRL"});
    if (on) fe_write(addr, value, {tag, ": correction"});
    arm_next_and_wait({tag, " settings"});
    run_report(run_cycles / 2, {tag, " ", phase});
    fe_snr({tag, " ", phase}, 1024, snr[on]);
  end

  $display("%s: output SNR %.2f dB corrected, %.2f dB uncorrected (make test-top-%s)", tag, snr[1],
           snr[0], tag);
  if (snr[1] < FE_SNR_FLOOR)
    fail($sformatf("%s: output SNR %.2f dB below the floor of %.1f dB", tag, snr[1], FE_SNR_FLOOR));
  if (snr[1] - snr[0] < FE_SNR_GAIN)
    fail($sformatf("%s: the correction gained %.2f dB, less than %.1f dB", tag, snr[1] - snr[0],
                   FE_SNR_GAIN));
endtask

// Lane gains with saturation: the count, its interrupt and CNT_CLR
task automatic test_fe_gain();
  bit [31:0] count;
  bit [31:0] pending;

  lock_start();
  wait_fec();
  run_report(500, "fe-gain unit gain");
  host.read(12'(ZR_CNT_FE_SAT), count);
  if (count != 0) fail($sformatf("fe-gain: CNT_FE_SAT %0d at unit gain", count));

  // raise XI and YQ far enough to clip, lower XQ and YI
  fe_write(12'(ZR_FE_GAIN_X), 32'h2000_C000, "fe-gain: FE_GAIN_X");
  fe_write(12'(ZR_FE_GAIN_Y), 32'hA000_3000, "fe-gain: FE_GAIN_Y");
  fe_commit("fe-gain high");
  run_report(500, "fe-gain high");
  host.read(12'(ZR_CNT_FE_SAT), count);
  host.read(12'(ZR_INT_STATUS), pending);
  $display("fe-gain: CNT_FE_SAT %0d, INT_STATUS 0x%08h", count, pending);
  if (count == 0) fail("fe-gain: no saturation counted at a gain of 2.5");
  if ((pending & ZR_INT_FE_SAT) == 0) fail("fe-gain: INT_STATUS.FE_SAT not set");

  // clear the count, then return to unit gain
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  fe_write(12'(ZR_FE_GAIN_X), ZR_FE_GAIN_RESET, "fe-gain: FE_GAIN_X back");
  fe_write(12'(ZR_FE_GAIN_Y), ZR_FE_GAIN_RESET, "fe-gain: FE_GAIN_Y back");
  fe_commit("fe-gain unit");
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  host.write(12'(ZR_INT_STATUS), ZR_INT_FE_SAT);
  run_report(500, "fe-gain unit gain again");
  host.read(12'(ZR_CNT_FE_SAT), count);
  host.read(12'(ZR_INT_STATUS), pending);
  if (count != 0) fail($sformatf("fe-gain: CNT_FE_SAT %0d after CNT_CLR at unit gain", count));
  if ((pending & ZR_INT_FE_SAT) != 0) fail("fe-gain: INT_STATUS.FE_SAT set again at unit gain");
endtask

// Windows of the symbols around each commit, one record per pass
localparam int FE_MIX_BEFORE = 16;
localparam int FE_MIX_AFTER = 16;
localparam int FE_MIX_SYMS = FE_MIX_BEFORE + FE_MIX_AFTER + 1;
localparam int FE_MIX_REGS = 4;
localparam int FE_MIX_COMMITS = 2;
localparam int FE_MIX_PASSES = FE_MIX_COMMITS + 2;
localparam int FE_MIX_SETTLE = 60;
localparam int FE_CUTS = 15;

typedef bit [4*FE_WIN_TAPS*12-1:0] fe_window_t;
fe_window_t fe_windows[FE_MIX_PASSES][FE_MIX_COMMITS][FE_MIX_SYMS];
bit fe_window_seen[FE_MIX_PASSES][FE_MIX_COMMITS][FE_MIX_SYMS];
int fe_capture_pass = -1;
int fe_capture_commits = 0;
longint fe_capture_symbol[FE_MIX_COMMITS];
longint fe_win_beats = 0;
int fe_mix_after = FE_MIX_SPAN;

// Every window from reset up to the first mixed-setting commit, main and alternate
typedef bit [4*ZR_WIN_SMPS*12-1:0] fe_beat_window_t;
fe_beat_window_t fe_early_main[2][$];
fe_beat_window_t fe_early_alt[2][$];
int fe_early_pass = -1;

// One commit scenario. Stage 0 holds before the first commit and stage k
// after commit k. Every commit writes all registers of the case.
class fe_mix_case;
  string what;
  int regs;
  bit [11:0] addr[FE_MIX_REGS];
  bit [31:0] value[FE_MIX_COMMITS+1][FE_MIX_REGS];
  int commits;
  int off[FE_MIX_COMMITS];
  bit before_only[FE_MIX_COMMITS];
  bit [31:0] settle_ctrl;
  bit [31:0] hold_ctrl;
  bit tr_run;
  bit cut_on;
  int cut;

  function new(string what, bit [31:0] settle_ctrl, bit [31:0] hold_ctrl, int off);
    this.what = what;
    this.settle_ctrl = settle_ctrl;
    this.hold_ctrl = hold_ctrl;
    regs = 0;
    commits = 1;
    tr_run = 1'b0;
    cut_on = 1'b0;
    cut = 0;
    for (int k = 0; k < FE_MIX_COMMITS; k++) begin
      this.off[k] = off;
      before_only[k] = 1'b0;
    end
  endfunction

  // Add a register with its value in stages 0, 1 and 2
  function void add(bit [11:0] reg_addr, bit [31:0] stage0, bit [31:0] stage1,
                    bit [31:0] stage2 = 0);
    addr[regs] = reg_addr;
    value[0][regs] = stage0;
    value[1][regs] = stage1;
    value[2][regs] = (commits > 1) ? stage2 : stage1;
    regs++;
  endfunction
endclass

// Keep the windows of symbols S - 16 to S + 16 of every commit as zr_win hands them on
task automatic fe_capture_tick();
  longint index;
  if (!rst_n) begin
    fe_win_beats = 0;
    return;
  end
  if (!dut.win_sb[ZR_SB_VLD]) return;
  if (fe_early_pass >= 0) begin
    fe_early_main[fe_early_pass].push_back({dut.win_yq, dut.win_yi, dut.win_xq, dut.win_xi});
`ifdef ZR_TB_WIN_ALT
    fe_early_alt[fe_early_pass].push_back(
        {dut.win_alt_yq, dut.win_alt_yi, dut.win_alt_xq, dut.win_alt_xi});
`endif
  end
  for (int k = 0; k < fe_capture_commits && fe_capture_pass >= 0; k++) begin
    for (int j = 0; j < L; j++) begin
      index = fe_win_beats * L + j - fe_capture_symbol[k] + FE_MIX_BEFORE;
      if (index >= 0 && index < FE_MIX_SYMS) begin
        fe_windows[fe_capture_pass][k][index] = {
          dut.win_yq[12*2*j+:12*FE_WIN_TAPS],
          dut.win_yi[12*2*j+:12*FE_WIN_TAPS],
          dut.win_xq[12*2*j+:12*FE_WIN_TAPS],
          dut.win_xi[12*2*j+:12*FE_WIN_TAPS]
        };
`ifdef ZR_TB_WIN_ALT
        // take the lanes from the commit offset on from the alternate window, as zr_mimo does
        if (dut.win_sb[ZR_SB_CMT] && j >= int'(dut.win_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]))
          fe_windows[fe_capture_pass][k][index] = {
            dut.win_alt_yq[12*2*j+:12*FE_WIN_TAPS],
            dut.win_alt_yi[12*2*j+:12*FE_WIN_TAPS],
            dut.win_alt_xq[12*2*j+:12*FE_WIN_TAPS],
            dut.win_alt_xi[12*2*j+:12*FE_WIN_TAPS]
          };
`endif
        fe_window_seen[fe_capture_pass][k][index] = 1'b1;
      end
    end
  end
  fe_win_beats++;
endtask

always @(negedge clk) fe_capture_tick();

// Timing-loop control that holds the loop, with the reset gains
function automatic bit [31:0] fe_tr_hold();
  return 32'(ZR_RST_TR_KP) << ZR_TR_CTRL_KP_SHIFT | 32'(ZR_RST_TR_KI) << ZR_TR_CTRL_KI_SHIFT;
endfunction

// One pass from reset. Pass 0 steps through the stages at the commits, pass
// 1 + t holds stage t throughout and commits the same symbols.
task automatic fe_mixed_run(int pass, fe_mix_case c, output longint symbol[FE_MIX_COMMITS]);
  int early = (pass == 0) ? 0 : pass - 1;

  // cut a commit of the last stage with the reset that starts the pass
  if (pass == 0 && c.cut_on) fe_cut(c);

  // seed the noise half a cycle away from the ADC driver, so every pass sees the same stream
  @(posedge clk);
  tb_noise_seed(seed);
  apply_reset(4);

  // record every window up to the first mixed-setting commit in the first two passes
  if (pass < 2) begin
    fe_early_main[pass].delete();
    fe_early_alt[pass].delete();
    fe_early_pass = pass;
  end

  // let the DC, Gram-Schmidt and timing loops move the same way in every pass
  host.write(12'(ZR_FE_CTRL), c.settle_ctrl);
  arm_next_and_wait("settle settings");
  run(FE_MIX_SETTLE);

  // hold the timing loop, so that the sampling phase does not depend on the setting under test
  if (!c.tr_run) host.write(12'(ZR_TR_CTRL), fe_tr_hold());
  host.write(12'(ZR_FE_CTRL), c.hold_ctrl);
  arm_next_and_wait("hold settings");

  // apply the stage that the pass starts with
  for (int r = 0; r < c.regs; r++) host.write(c.addr[r], c.value[early][r]);
  arm_next_and_wait("early setting");
  run(40);

  // commit each stage inside a beat, the second as soon as the bank unlocks
  for (int k = 0; k < c.commits; k++) begin
    int stage = (pass == 0) ? k + 1 : early;
    fe_early_pass = -1;
    for (int r = 0; r < c.regs; r++) host.write(c.addr[r], c.value[stage][r]);
    arm_commit((k == 0) ? 2 : 0, c.off[k], 1'b0, 1'b0, symbol[k]);
    fe_capture_symbol[k] = symbol[k];
    for (int i = 0; i < FE_MIX_SYMS; i++) fe_window_seen[pass][k][i] = 1'b0;
    fe_capture_commits = k + 1;
    fe_capture_pass = pass;
    if (pass == 0)
      $display(
          "fe-mixed %s: commit %0d armed at symbol %0d (lane %0d), fine phase %0d",
          c.what,
          k,
          symbol[k],
          symbol[k] % L,
          $signed(
              dut.tr_fine
          )
      );
    wait_done(done_count + 1, ZR_LAT_TOTAL + 16 * L, "mixed-setting commit");
    if (cmt_symbol != symbol[k])
      fail($sformatf("fe-mixed %s: marker at %0d, armed at %0d", c.what, cmt_symbol, symbol[k]));
    host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
  end
  run(8);
  fe_capture_pass = -1;
  fe_capture_commits = 0;
endtask

// Report the first sample in which two windows differ
function automatic void fe_window_diff(string what, fe_window_t seen, fe_window_t expected);
  for (int t = 0; t < 4 * FE_WIN_TAPS; t++) begin
    logic signed [11:0] seen_smp;
    logic signed [11:0] ref_smp;
    seen_smp = seen[12*t+:12];
    ref_smp  = expected[12*t+:12];
    if (seen_smp != ref_smp) begin
      $display("fe-mixed %s: first difference in component %0d window sample %0d: %0d, %0d", what,
               t / FE_WIN_TAPS, t % FE_WIN_TAPS, seen_smp, ref_smp);
      return;
    end
  end
endfunction

// Run every pass of a case and compare its symbols from S - 16 on
task automatic fe_mixed_case(fe_mix_case c, inout int bad);
  longint symbol[FE_MIX_PASSES][FE_MIX_COMMITS];
  for (int pass = 0; pass < c.commits + 2; pass++) fe_mixed_run(pass, c, symbol[pass]);
  fe_mixed_compare(c, symbol, bad);
endtask

// Compare each symbol up to S + fe_mix_after of pass 0 with the pass that held its stage
task automatic fe_mixed_compare(fe_mix_case c, longint symbol[FE_MIX_PASSES][FE_MIX_COMMITS],
                                inout int bad);
  int mixed;
  int checked;
  for (int k = 0; k < c.commits; k++) begin
    for (int pass = 1; pass < c.commits + 2; pass++) begin
      if (symbol[pass][k] != symbol[0][k]) begin
        fail($sformatf(
             "fe-mixed %s: commit %0d at symbol %0d in pass %0d, %0d in pass 0",
             c.what,
             k,
             symbol[pass][k],
             pass,
             symbol[0][k]
             ));
        return;
      end
    end
  end

  for (int k = 0; k < c.commits; k++) begin
    mixed   = 0;
    checked = 0;
    for (int i = 0; i < FE_MIX_SYMS; i++) begin
      int rel = i - FE_MIX_BEFORE;
      int ref_pass = (rel < 0) ? k + 1 : k + 2;
      if (c.before_only[k] && rel >= 0) continue;
      if (rel > fe_mix_after) continue;
      checked++;
      if (!fe_window_seen[0][k][i] || !fe_window_seen[ref_pass][k][i]) begin
        fail($sformatf("fe-mixed %s: symbol %0d was not captured", c.what, symbol[0][k] + rel));
        continue;
      end
      if (fe_windows[0][k][i] != fe_windows[ref_pass][k][i]) begin
        mixed++;
        fe_window_diff(c.what, fe_windows[0][k][i], fe_windows[ref_pass][k][i]);
        $display("fe-mixed %s: symbol S%s%0d of commit %0d differs from the %s-only pass", c.what,
                 (rel < 0) ? "-" : "+", (rel < 0) ? -rel : rel, k, (rel < 0) ? "old" : "new");
      end
    end
    $display("fe-mixed %s: commit %0d at symbol %0d (lane %0d), %0d of %0d symbols mix settings",
             c.what, k, symbol[0][k], symbol[0][k] % L, mixed, checked);
    bad += mixed;
  end
endtask

// Front-end control with the DC loop at a shift of 0, so that DC_EN changes the samples
function automatic bit [31:0] fe_mix_ctrl(bit dc_en, bit gs_en, bit gs_frz);
  return fe_ctrl_word(dc_en, gs_en, gs_frz) & ~ZR_FE_CTRL_DC_SHIFT_MASK;
endfunction

function automatic bit [31:0] fe_gain_word(int gain_i, int gain_q);
  return (32'(gain_q) << ZR_FE_GAIN_Q_SHIFT) | (32'(gain_i) << ZR_FE_GAIN_I_SHIFT);
endfunction

// Run a list of cases and fail on any mixed symbol
task automatic fe_mixed_cases(string tag, fe_mix_case cases[$]);
  int bad = 0;
  score_on = 1'b0;
  host.gap_max = 0;
  foreach (cases[n]) begin
    $display("%s: case %0d of %0d, %s", tag, n + 1, cases.size(), cases[n].what);
    fe_mixed_case(cases[n], bad);
  end
  if (bad != 0)
    fail($sformatf("%s: %0d symbols near a sample-domain commit mix old and new settings", tag, bad
         ));
endtask

// DC_EN and every lane gain, with the Gram-Schmidt stage off and on
task automatic test_fe_mixed();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] plain = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  bit [31:0] gs_run = fe_mix_ctrl(1'b1, 1'b1, 1'b0);
  bit [31:0] gs_held = fe_mix_ctrl(1'b1, 1'b1, 1'b1);
  int mid = L / 2 + 1;
  bit [31:0] one = ZR_FE_GAIN_RESET;

  c = new("DC_EN off", plain, plain, mid);
  c.add(12'(ZR_FE_CTRL), plain, fe_mix_ctrl(1'b0, 1'b0, 1'b0));
  cases.push_back(c);
  c = new("DC_EN on", plain, plain, mid);
  c.add(12'(ZR_FE_CTRL), fe_mix_ctrl(1'b0, 1'b0, 1'b0), plain);
  cases.push_back(c);
  c = new("gain XI", plain, plain, mid);
  c.add(12'(ZR_FE_GAIN_X), one, fe_gain_word(16'h5000, 16'h4000));
  cases.push_back(c);
  c = new("gain XQ", plain, plain, mid);
  c.add(12'(ZR_FE_GAIN_X), one, fe_gain_word(16'h4000, 16'h3000));
  cases.push_back(c);
  c = new("gain YI", plain, plain, mid);
  c.add(12'(ZR_FE_GAIN_Y), one, fe_gain_word(16'h3000, 16'h4000));
  cases.push_back(c);
  c = new("gain YQ", plain, plain, mid);
  c.add(12'(ZR_FE_GAIN_Y), one, fe_gain_word(16'h4000, 16'h5000));
  cases.push_back(c);
  c = new("gains with Gram-Schmidt", gs_run, gs_held, mid);
  c.add(12'(ZR_FE_GAIN_X), one, fe_gain_word(16'h4800, 16'h3800));
  c.add(12'(ZR_FE_GAIN_Y), one, fe_gain_word(16'h3800, 16'h4800));
  cases.push_back(c);
  fe_mixed_cases("fe-mixed", cases);
endtask

// Both skews in both directions, a change of direction and the range ends
task automatic test_fe_mixed_skew();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] plain = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  int mid = L / 2 + 1;

  c = new("skew X delays Q", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), 0, fe_skew_word(20, 0));
  cases.push_back(c);
  c = new("skew X delays I", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), 0, fe_skew_word(-20, 0));
  cases.push_back(c);
  c = new("skew Y delays Q", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), 0, fe_skew_word(0, 20));
  cases.push_back(c);
  c = new("skew Y delays I", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), 0, fe_skew_word(0, -20));
  cases.push_back(c);
  c = new("skews change direction", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), fe_skew_word(20, -20), fe_skew_word(-20, 20));
  cases.push_back(c);
  c = new("skews at the range ends", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), fe_skew_word(63, -64), fe_skew_word(-64, 63));
  cases.push_back(c);
  fe_mixed_cases("fe-mixed-skew", cases);
endtask

// GS_EN with running and held coefficients, and the loop settings of zr_fe
task automatic test_fe_mixed_gs();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] off_run = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  bit [31:0] on_run = fe_mix_ctrl(1'b1, 1'b1, 1'b0);
  bit [31:0] off_held = fe_mix_ctrl(1'b1, 1'b0, 1'b1);
  bit [31:0] on_held = fe_mix_ctrl(1'b1, 1'b1, 1'b1);
  bit [31:0] field;
  int mid = L / 2 + 1;

  c = new("GS_EN on, coefficients adapting", off_run, off_run, mid);
  c.add(12'(ZR_FE_CTRL), off_run, on_run);
  cases.push_back(c);
  c = new("GS_EN off, coefficients adapting", on_run, on_run, mid);
  c.add(12'(ZR_FE_CTRL), on_run, off_run);
  cases.push_back(c);
  c = new("GS_EN on, coefficients held", on_run, off_held, mid);
  c.add(12'(ZR_FE_CTRL), off_held, on_held);
  cases.push_back(c);

  // loop settings: only the symbols before S have an exact reference
  c = new("GS_FRZ", on_run, on_run, mid);
  c.add(12'(ZR_FE_CTRL), on_run, on_held);
  c.before_only[0] = 1'b1;
  cases.push_back(c);
  field = on_run & ~ZR_FE_CTRL_GS_BLK_MASK | (32'(2) << ZR_FE_CTRL_GS_BLK_SHIFT);
  c = new("GS_BLK", on_run, on_run, mid);
  c.add(12'(ZR_FE_CTRL), on_run, field);
  c.before_only[0] = 1'b1;
  cases.push_back(c);
  field = on_run & ~ZR_FE_CTRL_GS_STEP_MASK | (32'(8) << ZR_FE_CTRL_GS_STEP_SHIFT);
  c = new("GS_STEP", on_run, on_run, mid);
  c.add(12'(ZR_FE_CTRL), on_run, field);
  c.before_only[0] = 1'b1;
  cases.push_back(c);
  field = on_run & ~ZR_FE_CTRL_GS_PWR_MASK | (32'(300) << ZR_FE_CTRL_GS_PWR_SHIFT);
  c = new("GS_PWR", on_run, on_run, mid);
  c.add(12'(ZR_FE_CTRL), on_run, field);
  c.before_only[0] = 1'b1;
  cases.push_back(c);
  field = on_run | (32'(3) << ZR_FE_CTRL_DC_SHIFT_SHIFT);
  c = new("DC_SHIFT", on_run, on_run, mid);
  c.add(12'(ZR_FE_CTRL), on_run, field);
  c.before_only[0] = 1'b1;
  cases.push_back(c);
  fe_mixed_cases("fe-mixed-gs", cases);
endtask

// Timing-loop settings with the loop running, and a sample-domain commit under it
task automatic test_fe_mixed_tr();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] plain = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  bit [31:0] run_ctrl = ZR_TR_CTRL_RESET;
  bit [31:0] syn = ZR_TR_SYN_RESET;
  int mid = L / 2 + 1;

  c = new("TR_EN off", plain, plain, mid);
  c.add(12'(ZR_TR_CTRL), run_ctrl, fe_tr_hold());
  cases.push_back(c);
  c = new("TR_EN on", plain, plain, mid);
  c.add(12'(ZR_TR_CTRL), fe_tr_hold(), run_ctrl);
  cases.push_back(c);
  c = new("TR kp", plain, plain, mid);
  c.add(12'(ZR_TR_CTRL), run_ctrl,
        run_ctrl & ~ZR_TR_CTRL_KP_MASK | (32'(3) << ZR_TR_CTRL_KP_SHIFT));
  cases.push_back(c);
  c = new("TR ki", plain, plain, mid);
  c.add(12'(ZR_TR_CTRL), run_ctrl,
        run_ctrl & ~ZR_TR_CTRL_KI_MASK | (32'(9) << ZR_TR_CTRL_KI_SHIFT));
  cases.push_back(c);
  c = new("TR_SYN delay", plain, plain, mid);
  c.add(12'(ZR_TR_SYN), syn, syn & ~ZR_TR_SYN_DLY_MASK | (32'(2) << ZR_TR_SYN_DLY_SHIFT));
  cases.push_back(c);
  c = new("TR_SYN interval", plain, plain, mid);
  c.add(12'(ZR_TR_SYN), syn, syn & ~ZR_TR_SYN_IVL_MASK | (32'(1) << ZR_TR_SYN_IVL_SHIFT));
  cases.push_back(c);
  c = new("gain under a running timing loop", plain, plain, mid);
  c.add(12'(ZR_FE_GAIN_X), ZR_FE_GAIN_RESET, fe_gain_word(16'h5000, 16'h3000));
  cases.push_back(c);
  c = new("skew under a running timing loop", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), 0, fe_skew_word(-20, 20));
  cases.push_back(c);
  foreach (cases[n]) begin
    cases[n].tr_run = 1'b1;
    cases[n].before_only[0] = 1'b1;
  end
  fe_mixed_cases("fe-mixed-tr", cases);
endtask

// Every sample-domain setting of zr_fe in one stage
function automatic void fe_mix_all(fe_mix_case c, int stage, bit [31:0] ctrl, int gain, int skew);
  c.value[stage][0] = ctrl;
  c.value[stage][1] = fe_gain_word(gain, 16'h8000 - gain);
  c.value[stage][2] = fe_gain_word(16'h8000 - gain, gain);
  c.value[stage][3] = fe_skew_word(skew, -skew);
endfunction

function automatic fe_mix_case fe_mix_all_case(string what, int off, bit [31:0] ctrl0,
                                               bit [31:0] ctrl1);
  fe_mix_case c = new(what, ctrl0, ctrl0, off);
  c.add(12'(ZR_FE_CTRL), 0, 0);
  c.add(12'(ZR_FE_GAIN_X), 0, 0);
  c.add(12'(ZR_FE_GAIN_Y), 0, 0);
  c.add(12'(ZR_FE_SKEW), 0, 0);
  fe_mix_all(c, 0, ctrl0, 16'h4000, 0);
  fe_mix_all(c, 1, ctrl1, 16'h4c00, 24);
  fe_mix_all(c, 2, ctrl1, 16'h4c00, 24);
  return c;
endfunction

// Commits on the first and the last symbol of a beat
task automatic test_fe_mixed_edge();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] plain = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  bit [31:0] gs_held = fe_mix_ctrl(1'b1, 1'b0, 1'b1);
  bit [31:0] all_new = fe_mix_ctrl(1'b0, 1'b1, 1'b1);

  for (int edge_lane = 0; edge_lane < 2; edge_lane++) begin
    int off = edge_lane ? L - 1 : 0;
    string where = edge_lane ? "last symbol" : "first symbol";
    c = new({"DC_EN on the ", where}, plain, plain, off);
    c.add(12'(ZR_FE_CTRL), plain, fe_mix_ctrl(1'b0, 1'b0, 1'b0));
    cases.push_back(c);
    c = new({"gains on the ", where}, plain, plain, off);
    c.add(12'(ZR_FE_GAIN_X), ZR_FE_GAIN_RESET, fe_gain_word(16'h5000, 16'h3000));
    c.add(12'(ZR_FE_GAIN_Y), ZR_FE_GAIN_RESET, fe_gain_word(16'h3000, 16'h5000));
    cases.push_back(c);
    c = new({"skews on the ", where}, plain, plain, off);
    c.add(12'(ZR_FE_SKEW), fe_skew_word(-20, 20), fe_skew_word(20, -20));
    cases.push_back(c);
    c = new({"GS_EN on the ", where}, fe_mix_ctrl(1'b1, 1'b0, 1'b0), gs_held, off);
    c.add(12'(ZR_FE_CTRL), gs_held, fe_mix_ctrl(1'b1, 1'b1, 1'b1));
    cases.push_back(c);
    cases.push_back(fe_mix_all_case({"every setting on the ", where}, off, gs_held, all_new));
  end
  fe_mixed_cases("fe-mixed-edge", cases);
endtask

// Two sample-domain commits as close as the shadow bank allows
task automatic test_fe_mixed_close();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] plain = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  bit [31:0] gs_held = fe_mix_ctrl(1'b1, 1'b0, 1'b1);
  int mid = L / 2 + 1;

  c = new("skew twice", plain, plain, mid);
  c.commits = 2;
  c.off[1] = 1;
  c.add(12'(ZR_FE_SKEW), 0, fe_skew_word(20, -20), fe_skew_word(-20, 20));
  cases.push_back(c);
  c = new("DC_EN then gains", plain, plain, mid);
  c.commits = 2;
  c.off[1] = L - 1;
  c.add(12'(ZR_FE_CTRL), plain, fe_mix_ctrl(1'b0, 1'b0, 1'b0), fe_mix_ctrl(1'b0, 1'b0, 1'b0));
  c.add(12'(ZR_FE_GAIN_X), ZR_FE_GAIN_RESET, ZR_FE_GAIN_RESET, fe_gain_word(16'h5000, 16'h3000));
  cases.push_back(c);
  c = new("GS_EN on and off", fe_mix_ctrl(1'b1, 1'b0, 1'b0), gs_held, 0);
  c.commits = 2;
  c.off[1] = mid;
  c.add(12'(ZR_FE_CTRL), gs_held, fe_mix_ctrl(1'b1, 1'b1, 1'b1), gs_held);
  cases.push_back(c);
  fe_mixed_cases("fe-mixed-close", cases);
endtask

// A sample-domain commit that carries symbol-domain settings too
task automatic test_fe_mixed_sym();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] plain = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  bit [31:0] llr = ZR_DMAP_CTRL_RESET & ~ZR_DMAP_CTRL_LLR_SCALE_MASK | 32'h18;
  int mid = L / 2 + 1;

  c = new("gains with the LLR scale", plain, plain, mid);
  c.add(12'(ZR_FE_GAIN_X), ZR_FE_GAIN_RESET, fe_gain_word(16'h5000, 16'h3000));
  c.add(12'(ZR_DMAP_CTRL), ZR_DMAP_CTRL_RESET, llr);
  cases.push_back(c);
  c = new("skews with the format", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), 0, fe_skew_word(20, -20));
  c.add(12'(ZR_MODE), ZR_MODE_RESET, 0);
  cases.push_back(c);
  c = new("DC_EN with the format on the first symbol", plain, plain, 0);
  c.add(12'(ZR_FE_CTRL), plain, fe_mix_ctrl(1'b0, 1'b0, 1'b0));
  c.add(12'(ZR_MODE), 0, ZR_MODE_RESET);
  cases.push_back(c);
  fe_mixed_cases("fe-mixed-sym", cases);
endtask

// Every sample-domain setting mid-beat and at the beat edges, the skews at their range ends,
// DC_EN, GS_EN and the gains, each compared from S - 16 to S + 16
task automatic test_fe_mixed_wide();
  fe_mix_case cases[$];
  fe_mix_case c;
  bit [31:0] plain = fe_mix_ctrl(1'b1, 1'b0, 1'b0);
  bit [31:0] gs_run = fe_mix_ctrl(1'b1, 1'b1, 1'b0);
  bit [31:0] gs_held = fe_mix_ctrl(1'b1, 1'b1, 1'b1);
  bit [31:0] off_held = fe_mix_ctrl(1'b1, 1'b0, 1'b1);
  int mid = L / 2 + 1;

  cases.push_back(fe_mix_all_case("every setting inside a beat", mid, off_held,
                                  fe_mix_ctrl(1'b0, 1'b1, 1'b1)));
  cases.push_back(fe_mix_all_case("every setting on the first symbol", 0, off_held,
                                  fe_mix_ctrl(1'b0, 1'b1, 1'b1)));
  cases.push_back(fe_mix_all_case("every setting on the last symbol", L - 1, off_held,
                                  fe_mix_ctrl(1'b0, 1'b1, 1'b1)));
  c = new("skews at the range ends", plain, plain, mid);
  c.add(12'(ZR_FE_SKEW), fe_skew_word(63, -64), fe_skew_word(-64, 63));
  cases.push_back(c);
  c = new("DC_EN off", plain, plain, mid);
  c.add(12'(ZR_FE_CTRL), plain, fe_mix_ctrl(1'b0, 1'b0, 1'b0));
  cases.push_back(c);
  c = new("GS_EN on, coefficients held", gs_run, off_held, mid);
  c.add(12'(ZR_FE_CTRL), off_held, gs_held);
  cases.push_back(c);
  c = new("gains with Gram-Schmidt", gs_run, gs_held, mid);
  c.add(12'(ZR_FE_GAIN_X), ZR_FE_GAIN_RESET, fe_gain_word(16'h4800, 16'h3800));
  c.add(12'(ZR_FE_GAIN_Y), ZR_FE_GAIN_RESET, fe_gain_word(16'h3800, 16'h4800));
  cases.push_back(c);
  fe_mix_after = FE_MIX_AFTER;
  fe_mixed_cases("fe-mixed-wide", cases);
endtask

// Arm a commit of the last stage of a case and reset the block cut cycles after its
// sample-domain mark entered zr_fe, or before any mark when cut is negative
task automatic fe_cut(fe_mix_case c);
  longint symbol;
  longint done_before;
  int waited = 0;
  @(posedge clk);
  tb_noise_seed(seed + 1);
  apply_reset(4);
  for (int r = 0; r < c.regs; r++) host.write(c.addr[r], c.value[c.commits][r]);
  host.write(12'(ZR_TR_CTRL), ZR_TR_CTRL_RESET & ~ZR_TR_CTRL_KP_MASK |
             (32'(3) << ZR_TR_CTRL_KP_SHIFT));
  host.write(12'(ZR_TR_SYN), ZR_TR_SYN_RESET & ~ZR_TR_SYN_DLY_MASK | (32'(2) << ZR_TR_SYN_DLY_SHIFT));
  arm_commit(1, c.off[0], 1'b0, 1'b0, symbol);
  done_before = done_count;
  if (c.cut >= 0) begin
    @(negedge clk);
    while (!(dut.csr_sb[ZR_SB_VLD] && dut.csr_sb[ZR_SB_SCMT]) && waited < 32 * L) begin
      @(negedge clk);
      waited++;
    end
    if (!dut.csr_sb[ZR_SB_SCMT])
      fail($sformatf("fe-cut %s: no sample-domain mark for symbol %0d", c.what, symbol));
    repeat (c.cut) @(posedge clk);
  end
  $display("fe-cut %s: reset %0d cycles after the mark of symbol %0d, the commit %s", c.what,
           c.cut, symbol, (done_count > done_before) ? "done" : "pending");
endtask

// Every window from reset up to the first mixed commit must equal that of a pass without the cut
task automatic fe_early_compare(string what, inout int bad);
  int beats = fe_early_main[1].size();
  if (beats == 0 || fe_early_main[0].size() != beats || fe_early_alt[0].size() !=
      fe_early_alt[1].size()) begin
    fail($sformatf("fe-cut %s: %0d and %0d windows after the reset", what,
                   fe_early_main[0].size(), beats));
    return;
  end
  for (int b = 0; b < beats; b++) begin
    if (fe_early_main[0][b] != fe_early_main[1][b]) begin
      $display("fe-cut %s: window of beat %0d after the reset differs from the pass without a cut",
               what, b);
      bad++;
      return;
    end
    if (b < fe_early_alt[1].size() && fe_early_alt[0][b] != fe_early_alt[1][b]) begin
      $display("fe-cut %s: alternate window of beat %0d after the reset differs", what, b);
      bad++;
      return;
    end
  end
  $display("fe-cut %s: %0d windows after the reset equal the pass without a cut", what, beats);
endtask

// Resets that cut a pending sample-domain commit at every stage of its way through the block.
// The passes that hold one stage run once, and every cut pass is compared with them.
task automatic test_fe_cut();
  int cuts[FE_CUTS] = '{-1, 0, 4, 9, 10, 12, 16, 18, 21, 30, 38, 39, 40, 41, 44};
  longint symbol[FE_MIX_PASSES][FE_MIX_COMMITS];
  fe_mix_case c;
  int bad = 0;
  int mid = L / 2 + 1;

  score_on = 1'b0;
  host.gap_max = 0;
  fe_mix_after = FE_MIX_AFTER;
  c = fe_mix_all_case("every setting", mid, fe_mix_ctrl(1'b1, 1'b0, 1'b1),
                      fe_mix_ctrl(1'b0, 1'b1, 1'b1));
  for (int pass = 1; pass < c.commits + 2; pass++) fe_mixed_run(pass, c, symbol[pass]);
  c.cut_on = 1'b1;
  for (int n = 0; n < FE_CUTS; n++) begin
    c.cut = cuts[n];
    $display("fe-cut: cut %0d of %0d, reset %0d cycles after the mark", n + 1, FE_CUTS, c.cut);
    fe_mixed_run(0, c, symbol[0]);
    fe_early_compare($sformatf("cut at %0d", c.cut), bad);
    fe_mixed_compare(c, symbol, bad);
  end
  if (bad != 0)
    fail($sformatf("fe-cut: %0d windows differ after a reset that cut a sample-domain commit", bad));
endtask

// Pick the set of mixed-setting cases named by +fe_mix
task automatic run_fe_mixed();
  string set = "basic";
  void'($value$plusargs("fe_mix=%s", set));
  case (set)
    "wide": test_fe_mixed_wide();
    "cut": test_fe_cut();
    "basic": test_fe_mixed();
    "skew": test_fe_mixed_skew();
    "gs": test_fe_mixed_gs();
    "tr": test_fe_mixed_tr();
    "edge": test_fe_mixed_edge();
    "close": test_fe_mixed_close();
    "sym": test_fe_mixed_sym();
    default: fail($sformatf("no mixed-setting case set named %s", set));
  endcase
endtask

// Dispatch the front-end tests
task automatic run_fe_test(string name);
  case (name)
    "fe-iq": fe_correct("fe-iq", 12'(ZR_FE_CTRL), fe_ctrl_word(1'b1, 1'b1, 1'b0));
    "fe-skew-p": fe_correct("fe-skew-p", 12'(ZR_FE_SKEW), fe_skew_word(FE_SKEW_STEPS, -FE_SKEW_STEPS));
    "fe-skew-m": fe_correct("fe-skew-m", 12'(ZR_FE_SKEW), fe_skew_word(-FE_SKEW_STEPS, FE_SKEW_STEPS));
    "fe-gain": test_fe_gain();
    "fe-mixed": run_fe_mixed();
    default: fail($sformatf("no front-end test named %s", name));
  endcase
endtask
