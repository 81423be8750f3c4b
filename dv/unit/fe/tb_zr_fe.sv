// zr_fe unit testbench

`timescale 1ns / 1ps

module tb_zr_fe;

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int AdcBusW = ZR_SMPS * ZR_ADC_W;
  localparam int SmpBusW = ZR_SMPS * ZR_SMP_W;
  localparam int AdcLanes = 4;
  localparam int Ring = 16;
  localparam int WatchdogCycles = 100000;

  // ports
  logic clk;
  logic rst_n;
  logic [AdcBusW-1:0] adc_bus[AdcLanes];
  logic [ZR_SB_W-1:0] csr_sb;
  logic csr_dc_en;
  logic [ZR_DC_SHIFT_W-1:0] csr_dc_shift;
  wire [SmpBusW-1:0] fe_bus[AdcLanes];
  wire [ZR_SB_W-1:0] fe_sb;
  wire [ZR_POW_W-1:0] fe_pow;
  wire [ZR_FE_SAT_W-1:0] fe_sat;
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] fe_dual[AdcLanes];

  zr_fe dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .adc_xi      (adc_bus[0]),
      .adc_xq      (adc_bus[1]),
      .adc_yi      (adc_bus[2]),
      .adc_yq      (adc_bus[3]),
      .csr_sb      (csr_sb),
      .csr_dc_en   (csr_dc_en),
      .csr_dc_shift(csr_dc_shift),
      .csr_gs_en   (ZR_RST_GS_EN[0]),
      .csr_gs_frz  (ZR_RST_GS_FRZ[0]),
      .csr_gs_blk  (ZR_RST_GS_BLK[ZR_GS_BLK_W-1:0]),
      .csr_gs_step (ZR_RST_GS_STEP[ZR_GS_STEP_W-1:0]),
      .csr_gs_pwr  (ZR_RST_GS_PWR[ZR_GS_PWR_W-1:0]),
      .csr_gain_xi (ZR_RST_GAIN[ZR_GAIN_W-1:0]),
      .csr_gain_xq (ZR_RST_GAIN[ZR_GAIN_W-1:0]),
      .csr_gain_yi (ZR_RST_GAIN[ZR_GAIN_W-1:0]),
      .csr_gain_yq (ZR_RST_GAIN[ZR_GAIN_W-1:0]),
      .csr_skew_x  (ZR_RST_SKEW[ZR_SKEW_W-1:0]),
      .csr_skew_y  (ZR_RST_SKEW[ZR_SKEW_W-1:0]),
      .fe_xi       (fe_bus[0]),
      .fe_xq       (fe_bus[1]),
      .fe_yi       (fe_bus[2]),
      .fe_yq       (fe_bus[3]),
      .fe_sb       (fe_sb),
      .fe_pow      (fe_pow),
      .fe_sat      (fe_sat),
      .fe_dual_xi  (fe_dual[0]),
      .fe_dual_xq  (fe_dual[1]),
      .fe_dual_yi  (fe_dual[2]),
      .fe_dual_yq  (fe_dual[3])
  );

  // clock and watchdog
  initial clk = 1'b0;
  always #1 clk = ~clk;

  int cycle;
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) begin
        $display("tb_zr_fe: watchdog expired after %0d cycles", cycle);
        $display("TEST FAIL");
        $finish;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Bit-exact model of the unit chapter
  // -------------------------------------------------------------------------

  int m_x[Ring][AdcLanes][ZR_SMPS];
  int m_y[Ring][AdcLanes][ZR_SMPS];
  bit m_vld[Ring];
  int m_sb[Ring];
  longint m_inc[Ring][AdcLanes];
  longint m_pow[Ring];
  longint m_acc[AdcLanes];
  int m_est[AdcLanes];
  bit m_en_act;
  int m_shift_act;
  bit m_pend;
  bit m_qpend;
  int m_qrem;
  bit m_dact;
  int m_dbase;
  bit m_dual_en;
  int m_dual[AdcLanes][ZR_DUAL_SLOTS];
  int m_dual_beat[ZR_DUAL_SLOTS];
  int m_shown[AdcLanes][ZR_DUAL_SLOTS];
  bit m_shown_set[ZR_DUAL_SLOTS];

  function automatic longint sat_w(longint v, int w);
    longint hi = (longint'(1) <<< (w - 1)) - 1;
    longint lo = -(longint'(1) <<< (w - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic int ring(int n);
    return ((n % Ring) + Ring) % Ring;
  endfunction

  task automatic model_reset();
    for (int lane = 0; lane < AdcLanes; lane++) begin
      m_acc[lane] = 0;
      m_est[lane] = 0;
    end
    m_en_act = ZR_RST_DC_EN[0];
    m_shift_act = ZR_RST_DC_SHIFT;
    m_pend = 0;
    m_qpend = 0;
    m_qrem = 0;
    m_dact = 0;
    m_dbase = 0;
    m_dual_en = ZR_RST_DC_EN[0];
    for (int c = 0; c < ZR_DUAL_SLOTS; c++) begin
      m_dual_beat[c] = -1;
      m_shown_set[c] = 0;
    end
    for (int n = 0; n < Ring; n++) begin
      m_vld[n] = 0;
      m_sb[n]  = 0;
      m_pow[n] = 0;
    end
  endtask

  // advance the model over the edge that ends cycle t
  task automatic model_edge(int t);
    int n = ring(t);
    int sb = m_sb[n];
    bit scmt = sb[ZR_SB_SCMT];
    int soff = (sb >> ZR_SB_SOFF_LSB) & ((1 << ZR_SOFF_W) - 1);
    int est_next[AdcLanes];
    bit qpend;
    int qrem;
    bit qhit;
    int base;
    bit load;
    int shift;
    longint pow;

    // estimate in use for beat t
    for (int lane = 0; lane < AdcLanes; lane++) begin
      longint r = (m_acc[lane] + (longint'(1) <<< 21)) >>> 22;
      est_next[lane] = int'(sat_w(r, ZR_SMP_W));
    end

    // main switch point Q, ZR_DUAL_SPAN samples after P
    qpend = scmt || m_qpend;
    qrem = scmt ? soff + ZR_DUAL_SPAN : m_qrem;
    qhit = qpend && qrem < ZR_SMPS;
    m_qpend = qpend && qrem >= ZR_SMPS;
    m_qrem = qrem - ZR_SMPS;

    // dual-path slots of beat t, computed with the new dc_en
    if (scmt) begin
      m_dact = 1;
      m_dbase = soff;
      m_dual_en = csr_dc_en;
    end
    base = m_dbase;
    if (m_dact) begin
      for (int c = 0; c < ZR_DUAL_SLOTS; c++) begin
        int p = base + c;
        if (p >= 0 && p < ZR_SMPS) begin
          m_dual_beat[c] = t;
          for (int lane = 0; lane < AdcLanes; lane++) begin
            int d = m_x[n][lane][p] - est_next[lane];
            int y = m_dual_en ? int'(sat_w(d, ZR_SMP_W)) : m_x[n][lane][p];
            m_dual[lane][c] = m_vld[n] ? y : 0;
          end
        end
      end
      m_dbase = base - ZR_SMPS;
      m_dact  = (m_dbase + ZR_DUAL_SLOTS - 1) >= 0;
    end

    // shift of beat t
    load = m_pend || (qhit && qrem == 0);
    shift = load ? int'(csr_dc_shift) : m_shift_act;
    m_shift_act = shift;
    m_pend = qhit && qrem != 0;

    // outputs, error sum and power of beat t
    pow = 0;
    for (int lane = 0; lane < AdcLanes; lane++) begin
      longint err = 0;
      for (int s = 0; s < ZR_SMPS; s++) begin
        int d = m_x[n][lane][s] - est_next[lane];
        bit en = (qhit && s >= qrem) ? csr_dc_en : m_en_act;
        int y = en ? int'(sat_w(d, ZR_SMP_W)) : m_x[n][lane][s];
        m_y[n][lane][s] = y;
        err += d;
        pow += longint'(y) * longint'(y);
      end
      m_inc[n][lane] = err <<< (15 - shift);
    end
    if (qhit) m_en_act = csr_dc_en;
    pow = (pow + 128) >>> 8;
    if (pow > (1 << ZR_POW_W) - 1) pow = (1 << ZR_POW_W) - 1;
    m_pow[n] = m_vld[n] ? pow : 0;

    // accumulator takes beat t - 5
    for (int lane = 0; lane < AdcLanes; lane++) begin
      if (m_vld[ring(t-5)]) m_acc[lane] = sat_w(m_acc[lane] + m_inc[ring(t-5)][lane], 34);
      m_est[lane] = est_next[lane];
    end
  endtask

  // -------------------------------------------------------------------------
  // Driver and checker
  // -------------------------------------------------------------------------

  int errors;
  int checks;
  int dual_checks;
  bit in_reset;
  int hold_reset;
  int gap_percent;
  int next_scmt;
  int next_soff;
  int dc_offset[AdcLanes];
  int noise_amp;
  bit [31:0] rng_state;
  bit running;
  bit averaging;
  longint est_sum[AdcLanes];
  int est_count;

  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  task automatic note_error(string what, int t, longint got, longint want);
    errors++;
    if (errors <= 10) $display("tb_zr_fe: cycle %0d %s got %0d expected %0d", t, what, got, want);
  endtask

  // compare the outputs of cycle t with the model
  task automatic check_outputs(int t);
    int n = ring(t - ZR_LAT_FE);
    checks++;
    if (in_reset) begin
      if (fe_sb !== '0 || fe_pow !== '0) note_error("reset outputs", t, 1, 0);
      return;
    end
    if (fe_sb !== m_sb[n][ZR_SB_W-1:0]) note_error("fe_sb", t, fe_sb, m_sb[n]);
    if (fe_pow !== m_pow[n][ZR_POW_W-1:0]) note_error("fe_pow", t, fe_pow, m_pow[n]);
    if (fe_sat !== '0) note_error("fe_sat at unit gain", t, fe_sat, 0);
    if (m_vld[n]) begin
      for (int lane = 0; lane < AdcLanes; lane++) begin
        for (int s = 0; s < ZR_SMPS; s++) begin
          int got = $signed(fe_bus[lane][ZR_SMP_W*s+:ZR_SMP_W]);
          if (got != m_y[n][lane][s]) note_error("fe sample", t, got, m_y[n][lane][s]);
        end
      end
    end

    // take each dual-path slot in the cycle its beat leaves
    for (int c = 0; c < ZR_DUAL_SLOTS; c++) begin
      if (m_dual_beat[c] >= 0 && m_dual_beat[c] == t - ZR_LAT_FE) begin
        m_shown_set[c] = 1;
        for (int lane = 0; lane < AdcLanes; lane++) m_shown[lane][c] = m_dual[lane][c];
      end
    end

    // check slots 2 to 30 in every cycle, so that a slot must hold between commits
    for (int c = 2; c <= ZR_DUAL_SLOTS - 2; c++) begin
      if (m_shown_set[c]) begin
        dual_checks++;
        for (int lane = 0; lane < AdcLanes; lane++) begin
          int got = $signed(fe_dual[lane][ZR_SMP_W*c+:ZR_SMP_W]);
          if (got != m_shown[lane][c])
            note_error($sformatf("fe_dual slot %0d", c), t, got, m_shown[lane][c]);
        end
      end
    end
  endtask

  // drive the beat of cycle t
  task automatic drive_beat(int t);
    bit vld = !in_reset && (gap_percent == 0 || (rnd() % 100) >= gap_percent);
    int sb = 0;
    for (int lane = 0; lane < AdcLanes; lane++) begin
      for (int s = 0; s < ZR_SMPS; s++) begin
        int a;
        if (vld) begin
          a = dc_offset[lane] + int'(rnd() % (2 * noise_amp + 1)) - noise_amp;
          if (a > 127) a = 127;
          if (a < -128) a = -128;
        end else begin
          a = int'(rnd() % 256) - 128;
        end
        adc_bus[lane][ZR_ADC_W*s+:ZR_ADC_W] = a[ZR_ADC_W-1:0];
        m_x[ring(t)][lane][s] = 8 * a;
      end
    end
    sb[ZR_SB_VLD] = vld;
    sb[ZR_SB_SCMT] = next_scmt[0];
    sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = next_soff[ZR_SOFF_W-1:0];
    csr_sb = sb[ZR_SB_W-1:0];
    m_sb[ring(t)] = in_reset ? 0 : sb;
    m_vld[ring(t)] = vld;
    next_scmt = 0;
    next_soff = 0;
  endtask

  always @(negedge clk) if (running) step_cycle();

  task automatic step_cycle();
    int t = cycle;
    check_outputs(t);
    if (hold_reset > 0) begin
      rst_n = 1'b0;
      in_reset = 1;
    end else if (in_reset) begin
      rst_n = 1'b1;
      in_reset = 0;
    end
    drive_beat(t);
    if (in_reset) begin
      model_reset();
      hold_reset--;
    end else begin
      model_edge(t);
    end
    if (averaging) begin
      for (int lane = 0; lane < AdcLanes; lane++) est_sum[lane] += m_est[lane];
      est_count++;
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset();
    hold_reset = 3;
    run_cycles(4);
  endtask

  task automatic commit_settings(bit en, int shift, int soff);
    csr_dc_en = en;
    csr_dc_shift = shift[ZR_DC_SHIFT_W-1:0];
    next_scmt = 1;
    next_soff = soff;
    run_cycles(8);
  endtask

  // check that every lane's estimate sits on its offset, averaged over 512 cycles
  task automatic check_converged(string name);
    for (int lane = 0; lane < AdcLanes; lane++) est_sum[lane] = 0;
    est_count = 0;
    averaging = 1;
    run_cycles(512);
    averaging = 0;
    for (int lane = 0; lane < AdcLanes; lane++) begin
      int  want = 8 * dc_offset[lane];
      real mean = real'(est_sum[lane]) / est_count;
      $display("tb_zr_fe:   %s lane %0d mean estimate %0.2f for an offset of %0d", name, lane,
               mean, want);
      if (mean < want - 4.0 || mean > want + 4.0) begin
        errors++;
        $display("tb_zr_fe:   %s lane %0d did not converge", name, lane);
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Scenarios
  // -------------------------------------------------------------------------

  int fast_shift;
  int marked_soff;

  initial begin
    rng_state = 32'h2468_ace1 + ZR_LANES;
    rst_n = 1'b0;
    in_reset = 1;
    hold_reset = 2;
    errors = 0;
    checks = 0;
    dual_checks = 0;
    gap_percent = 0;
    next_scmt = 0;
    next_soff = 0;
    noise_amp = 40;
    dc_offset[0] = 12;
    dc_offset[1] = -9;
    dc_offset[2] = 5;
    dc_offset[3] = -20;
    csr_sb = '0;
    csr_dc_en = ZR_RST_DC_EN[0];
    csr_dc_shift = ZR_RST_DC_SHIFT[ZR_DC_SHIFT_W-1:0];
    for (int lane = 0; lane < AdcLanes; lane++) adc_bus[lane] = '0;
    model_reset();
    // a per-beat gain of 1/32 converges in a few hundred beats
    fast_shift = (ZR_LANES >= 8) ? 2 : 1;
    running = 1;

    $display("tb_zr_fe: scenario convergence (%0d lanes)", ZR_LANES);
    apply_reset();
    commit_settings(1, fast_shift, 0);
    run_cycles(1500);
    check_converged("convergence");

    $display("tb_zr_fe: scenario dc_en switch at a commit sample");
    marked_soff = 1 + int'(rnd() % (ZR_SMPS - 1));
    $display("tb_zr_fe:   dc_en goes to 0 from sample %0d of the marked beat", marked_soff);
    commit_settings(0, fast_shift, marked_soff);
    run_cycles(200);
    $display("tb_zr_fe:   dc_en goes back to 1 from sample 0");
    commit_settings(1, fast_shift, 0);
    run_cycles(200);

    $display("tb_zr_fe: scenario dc_shift switch");
    commit_settings(1, fast_shift + 2, 1 + int'(rnd() % (ZR_SMPS - 1)));
    dc_offset[0] = -30;
    run_cycles(3000);
    commit_settings(1, fast_shift, 0);
    run_cycles(500);
    check_converged("shift-switch");

    $display("tb_zr_fe: scenario power at full scale");
    noise_amp = 127;
    for (int lane = 0; lane < AdcLanes; lane++) dc_offset[lane] = 0;
    run_cycles(500);
    $display("tb_zr_fe:   last fe_pow %0d", fe_pow);
    noise_amp = 40;

    $display("tb_zr_fe: scenario valid gaps and a reset in mid-traffic");
    gap_percent  = 15;
    dc_offset[1] = 25;
    run_cycles(700);
    apply_reset();
    commit_settings(1, fast_shift, 3);
    run_cycles(1500);
    gap_percent = 0;
    run_cycles(100);
    check_converged("gaps-reset");

    $display("tb_zr_fe: %0d cycles and %0d dual-path slots compared, %0d errors", checks,
             dual_checks, errors);
    if (dual_checks == 0) begin
      errors++;
      $display("tb_zr_fe: no dual-path slot was compared");
    end
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL");
    $finish;
  end

endmodule
