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

// Windows of the symbols around a commit, one record per run
typedef bit [4*FE_WIN_TAPS*12-1:0] fe_window_t;
fe_window_t fe_windows[3][2*FE_MIX_SPAN+1];
bit fe_window_seen[3][2*FE_MIX_SPAN+1];
int fe_capture_run = -1;
longint fe_capture_symbol = 0;
longint fe_win_beats = 0;

// Keep the windows of symbols S - 12 to S + 12 as zr_win hands them on
task automatic fe_capture_tick();
  longint index;
  if (!rst_n) begin
    fe_win_beats = 0;
    return;
  end
  if (!dut.win_sb[ZR_SB_VLD]) return;
  for (int j = 0; j < L; j++) begin
    index = fe_win_beats * L + j - fe_capture_symbol + FE_MIX_SPAN;
    if (fe_capture_run >= 0 && index >= 0 && index <= 2 * FE_MIX_SPAN) begin
      fe_windows[fe_capture_run][index] = {
        dut.win_yq[12*2*j+:12*FE_WIN_TAPS],
        dut.win_yi[12*2*j+:12*FE_WIN_TAPS],
        dut.win_xq[12*2*j+:12*FE_WIN_TAPS],
        dut.win_xi[12*2*j+:12*FE_WIN_TAPS]
      };
      fe_window_seen[fe_capture_run][index] = 1'b1;
    end
  end
  fe_win_beats++;
endtask

always @(negedge clk) fe_capture_tick();

// One run from reset: timing loop stopped, base settings, then the commit at S
task automatic fe_mixed_run(int pass, bit [11:0] addr, bit [31:0] old_value, bit [31:0] new_value,
                            bit [31:0] base_ctrl, output longint symbol);
  bit [31:0] early;
  bit [31:0] late;

  // pass 0 switches at S, pass 1 keeps the old value, pass 2 has the new value early
  early = (pass == 2) ? new_value : old_value;
  late  = (pass == 1) ? old_value : new_value;
  // seed the noise half a cycle away from the ADC driver, so every pass sees the same stream
  @(posedge clk);
  tb_noise_seed(seed);
  apply_reset(4);

  // stop the timing loop the same way in every pass, so the sampling phase never depends on the
  // setting under test
  host.write(12'(ZR_TR_CTRL), 32'(ZR_RST_TR_KP) << ZR_TR_CTRL_KP_SHIFT |
                                  32'(ZR_RST_TR_KI) << ZR_TR_CTRL_KI_SHIFT);
  host.write(12'(ZR_FE_CTRL), base_ctrl);
  arm_next_and_wait("base settings");
  host.write(addr, early);
  arm_next_and_wait("early setting");
  run(40);
  fe_capture_run = -1;
  host.write(addr, late);
  arm_commit(2, L / 2 + 1, 1'b0, 1'b0, symbol);
  fe_capture_symbol = symbol;
  for (int i = 0; i <= 2 * FE_MIX_SPAN; i++) fe_window_seen[pass][i] = 1'b0;
  fe_capture_run = pass;
  wait_done(done_count + 1, ZR_LAT_TOTAL + 16 * L, "mixed-setting commit");
  run(8);
  fe_capture_run = -1;
endtask

// Every symbol from S - 12 to S + 12 against an old-only or a new-only run
task automatic fe_mixed_case(string what, bit [11:0] addr, bit [31:0] old_value,
                             bit [31:0] new_value, bit [31:0] base_ctrl, bit loop_setting,
                             inout int bad);
  longint symbol[3];
  int mixed;
  for (int pass = 0; pass < 3; pass++)
    fe_mixed_run(pass, addr, old_value, new_value, base_ctrl, symbol[pass]);
  if (symbol[1] != symbol[0] || symbol[2] != symbol[0]) begin
    fail($sformatf("fe-mixed %s: the runs committed at %0d, %0d and %0d", what, symbol[0],
                   symbol[1], symbol[2]));
    return;
  end
  mixed = 0;
  for (int i = 0; i <= 2 * FE_MIX_SPAN; i++) begin
    int ref_run = (i < FE_MIX_SPAN) ? 1 : 2;
    if (loop_setting && ref_run == 2) continue;
    if (!fe_window_seen[0][i] || !fe_window_seen[ref_run][i]) begin
      fail($sformatf("fe-mixed %s: symbol %0d was not captured", what, symbol[0] + i - FE_MIX_SPAN));
      continue;
    end
    if (fe_windows[0][i] != fe_windows[ref_run][i]) begin
      mixed++;
      for (int t = 0; t < 4 * FE_WIN_TAPS; t++) begin
        logic signed [11:0] seen_smp;
        logic signed [11:0] ref_smp;
        seen_smp = fe_windows[0][i][12*t+:12];
        ref_smp  = fe_windows[ref_run][i][12*t+:12];
        if (seen_smp != ref_smp) begin
          $display("fe-mixed %s: first difference in component %0d window sample %0d: %0d, %0d",
                   what, t / FE_WIN_TAPS, t % FE_WIN_TAPS, seen_smp, ref_smp);
          break;
        end
      end
      $display("fe-mixed %s: symbol S%s%0d differs from the %s-only run", what,
               (i < FE_MIX_SPAN) ? "-" : "+", (i < FE_MIX_SPAN) ? FE_MIX_SPAN - i : i - FE_MIX_SPAN,
               (ref_run == 1) ? "old" : "new");
    end
  end
  $display("fe-mixed %s: commit at symbol %0d (lane %0d), %0d of %0d symbols mix settings", what,
           symbol[0], symbol[0] % L, mixed, loop_setting ? FE_MIX_SPAN : 2 * FE_MIX_SPAN + 1);
  bad += mixed;
endtask

// Sample-domain commits inside a beat: no symbol may see both settings
task automatic test_fe_mixed();
  int bad = 0;
  bit [31:0] base;
  bit [31:0] base_gs;
  score_on = 1'b0;
  host.gap_max = 0;
  // a DC shift of 0 keeps the estimate moving, so that DC_EN changes the samples
  base = fe_ctrl_word(1'b1, 1'b0, 1'b0) & ~ZR_FE_CTRL_DC_SHIFT_MASK;
  base_gs = base | ZR_FE_CTRL_GS_EN_MASK;
  fe_mixed_case("DC_EN", 12'(ZR_FE_CTRL), base, base & ~ZR_FE_CTRL_DC_EN_MASK, base, 1'b0, bad);
  fe_mixed_case("FE_GAIN_X", 12'(ZR_FE_GAIN_X), ZR_FE_GAIN_RESET, 32'h3000_5000, base, 1'b0, bad);
  fe_mixed_case("FE_GAIN_Y", 12'(ZR_FE_GAIN_Y), ZR_FE_GAIN_RESET, 32'h5000_3000, base, 1'b0, bad);
  fe_mixed_case("FE_SKEW", 12'(ZR_FE_SKEW), 0, fe_skew_word(20, -20), base, 1'b0, bad);
  fe_mixed_case("GS_EN", 12'(ZR_FE_CTRL), base, base_gs, base, 1'b0, bad);
  fe_mixed_case("GS loop", 12'(ZR_FE_CTRL), base_gs, base_gs | ZR_FE_CTRL_GS_FRZ_MASK, base_gs,
                1'b1, bad);
  fe_mixed_case("TR_CTRL", 12'(ZR_TR_CTRL),
                32'(ZR_RST_TR_KP) << ZR_TR_CTRL_KP_SHIFT | 32'(ZR_RST_TR_KI) << ZR_TR_CTRL_KI_SHIFT,
                ZR_TR_CTRL_RESET, base, 1'b1, bad);
  if (bad != 0)
    fail($sformatf("fe-mixed: %0d symbols near a sample-domain commit mix old and new settings",
                   bad));
endtask

// Dispatch the front-end tests
task automatic run_fe_test(string name);
  case (name)
    "fe-iq": fe_correct("fe-iq", 12'(ZR_FE_CTRL), fe_ctrl_word(1'b1, 1'b1, 1'b0));
    "fe-skew-p": fe_correct("fe-skew-p", 12'(ZR_FE_SKEW), fe_skew_word(FE_SKEW_STEPS, -FE_SKEW_STEPS));
    "fe-skew-m": fe_correct("fe-skew-m", 12'(ZR_FE_SKEW), fe_skew_word(-FE_SKEW_STEPS, FE_SKEW_STEPS));
    "fe-gain": test_fe_gain();
    "fe-mixed": test_fe_mixed();
    default: fail($sformatf("no front-end test named %s", name));
  endcase
endtask
