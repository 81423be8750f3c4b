// zr_fe lane gain testbench

`timescale 1ns / 1ps

module tb_zr_fe_gain;

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int AdcBusW = ZR_SMPS * ZR_ADC_W;
  localparam int SmpBusW = ZR_SMPS * ZR_SMP_W;
  localparam int AdcLanes = 4;
  localparam int Ring = 32;
  localparam int WatchdogCycles = 60000;
  localparam int SmpMax = (1 << (ZR_SMP_W - 1)) - 1;
  localparam int SmpMin = -(1 << (ZR_SMP_W - 1));
  localparam int GainMax = (1 << ZR_GAIN_W) - 1;

  // ports
  logic clk;
  logic rst_n;
  logic [AdcBusW-1:0] adc_bus[AdcLanes];
  logic [ZR_SB_W-1:0] csr_sb;
  logic csr_dc_en;
  logic [ZR_GAIN_W-1:0] csr_gain[AdcLanes];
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
      .csr_dc_shift(ZR_RST_DC_SHIFT[ZR_DC_SHIFT_W-1:0]),
      .csr_gs_en   (ZR_RST_GS_EN[0]),
      .csr_gs_frz  (ZR_RST_GS_FRZ[0]),
      .csr_gs_blk  (ZR_RST_GS_BLK[ZR_GS_BLK_W-1:0]),
      .csr_gs_step (ZR_RST_GS_STEP[ZR_GS_STEP_W-1:0]),
      .csr_gs_pwr  (ZR_RST_GS_PWR[ZR_GS_PWR_W-1:0]),
      .csr_gain_xi (csr_gain[0]),
      .csr_gain_xq (csr_gain[1]),
      .csr_gain_yi (csr_gain[2]),
      .csr_gain_yq (csr_gain[3]),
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
        $display("tb_zr_fe_gain: watchdog expired after %0d cycles", cycle);
        $display("TEST FAIL");
        $finish;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Model of the lane gain with DC removal off, skew 0 and Gram-Schmidt off
  // -------------------------------------------------------------------------

  int m_adc[AdcLanes][ZR_SMPS];
  int m_g[Ring][AdcLanes][ZR_SMPS];
  int m_sat[Ring];
  bit m_vld[Ring];
  bit m_check[Ring];
  int m_sb[Ring];
  int m_gain_act[AdcLanes];
  int m_gain_new[AdcLanes];
  bit m_qpend;
  int m_qrem;

  int exact_hi;
  int exact_lo;
  int clamp_hi;
  int clamp_lo;

  // rounded product of the chapter, before the clamp
  function automatic int rounded(int a, int gain);
    longint prod = longint'(8 * a) * longint'(gain);
    return int'((prod + 64'sd8192) >>> 14);
  endfunction

  task automatic model_reset();
    for (int lane = 0; lane < AdcLanes; lane++) begin
      m_gain_act[lane] = ZR_RST_GAIN;
      m_gain_new[lane] = ZR_RST_GAIN;
    end
    m_qpend = 0;
    m_qrem  = 0;
  endtask

  // take the beat of cycle t, whose ADC samples are in m_adc
  task automatic model_beat(int t, bit vld, bit scmt, int soff, bit check);
    int n = t % Ring;
    bit qhit;
    int qrem;
    int count = 0;
    bit qpend;

    // switch point Q, ZR_DUAL_SPAN samples after the commit sample
    qpend = scmt || m_qpend;
    qrem = scmt ? soff + ZR_DUAL_SPAN : m_qrem;
    qhit = qpend && qrem < ZR_SMPS;
    m_qpend = qpend && qrem >= ZR_SMPS;
    m_qrem = qrem - ZR_SMPS;
    if (scmt) begin
      for (int lane = 0; lane < AdcLanes; lane++) m_gain_new[lane] = int'(csr_gain[lane]);
    end

    for (int lane = 0; lane < AdcLanes; lane++) begin
      for (int s = 0; s < ZR_SMPS; s++) begin
        int gain = (qhit && s >= qrem) ? m_gain_new[lane] : m_gain_act[lane];
        int r = rounded(m_adc[lane][s], gain);
        if (r > SmpMax) begin
          m_g[n][lane][s] = SmpMax;
          count++;
          if (vld && check) clamp_hi++;
        end else if (r < SmpMin) begin
          m_g[n][lane][s] = SmpMin;
          count++;
          if (vld && check) clamp_lo++;
        end else begin
          m_g[n][lane][s] = r;
          if (vld && check && r == SmpMax) exact_hi++;
          if (vld && check && r == SmpMin) exact_lo++;
        end
      end
    end
    if (qhit) begin
      for (int lane = 0; lane < AdcLanes; lane++) m_gain_act[lane] = m_gain_new[lane];
    end
    m_sat[n]   = vld ? count : 0;
    m_vld[n]   = vld;
    m_check[n] = check;
  endtask

  // -------------------------------------------------------------------------
  // Driver and checker
  // -------------------------------------------------------------------------

  int errors;
  int checks;
  int sat_checks;
  bit in_reset;
  int hold_reset;
  int gap_percent;
  int next_scmt;
  int next_soff;
  bit settled;
  bit running;
  bit [31:0] rng_state;
  int edge_list[AdcLanes][$];

  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  task automatic note_error(string what, int t, longint got, longint want);
    errors++;
    if (errors <= 10)
      $display("tb_zr_fe_gain: cycle %0d %s got %0d expected %0d", t, what, got, want);
  endtask

  // list the ADC values whose product lies within one of a clamp
  task automatic pick_edges();
    for (int lane = 0; lane < AdcLanes; lane++) begin
      edge_list[lane].delete();
      for (int a = -128; a <= 127; a++) begin
        int r = rounded(a, int'(csr_gain[lane]));
        if ((r >= SmpMax - 1 && r <= SmpMax + 1) || (r >= SmpMin - 1 && r <= SmpMin + 1))
          edge_list[lane].push_back(a);
      end
    end
  endtask

  // compare the outputs of cycle t with the beat of cycle t - ZR_LAT_FE
  task automatic check_outputs(int t);
    int n = (t - ZR_LAT_FE) % Ring;
    if (in_reset || t < ZR_LAT_FE || !m_check[n]) return;
    checks++;
    if (fe_sb !== m_sb[n][ZR_SB_W-1:0]) note_error("fe_sb", t, fe_sb, m_sb[n]);
    sat_checks++;
    if (fe_sat !== m_sat[n][ZR_FE_SAT_W-1:0]) note_error("fe_sat", t, fe_sat, m_sat[n]);
    if (m_vld[n]) begin
      for (int lane = 0; lane < AdcLanes; lane++) begin
        for (int s = 0; s < ZR_SMPS; s++) begin
          int got = $signed(fe_bus[lane][ZR_SMP_W*s+:ZR_SMP_W]);
          if (got != m_g[n][lane][s])
            note_error($sformatf("lane %0d sample %0d", lane, s), t, got, m_g[n][lane][s]);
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
        if (edge_list[lane].size() > 0 && rnd() % 2 == 0)
          a = edge_list[lane][rnd()%edge_list[lane].size()];
        else a = int'(rnd() % 256) - 128;
        adc_bus[lane][ZR_ADC_W*s+:ZR_ADC_W] = a[ZR_ADC_W-1:0];
        m_adc[lane][s] = a;
      end
    end
    sb[ZR_SB_VLD] = vld;
    sb[ZR_SB_SCMT] = next_scmt[0];
    sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = next_soff[ZR_SOFF_W-1:0];
    csr_sb = sb[ZR_SB_W-1:0];
    m_sb[t%Ring] = in_reset ? 0 : sb;
    // a reset drops every beat in flight
    if (in_reset) begin
      model_reset();
      for (int n = 0; n < Ring; n++) m_check[n] = 0;
    end else begin
      model_beat(t, vld, next_scmt[0], next_soff, settled);
    end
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
    if (hold_reset > 0) hold_reset--;
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // commit the gains of the four lanes at sample offset soff
  task automatic commit_gains(int gain[AdcLanes], int soff);
    for (int lane = 0; lane < AdcLanes; lane++) csr_gain[lane] = gain[lane][ZR_GAIN_W-1:0];
    next_scmt = 1;
    next_soff = soff;
    run_cycles(1);
    pick_edges();
  endtask

  // turn DC removal off after reset, and check from the beats after its switch
  task automatic restart_unchecked();
    int unit_gain[AdcLanes] = '{default: ZR_RST_GAIN};
    settled = 0;
    hold_reset = 3;
    run_cycles(6);
    csr_dc_en = 1'b0;
    commit_gains(unit_gain, 0);
    run_cycles(4 + ZR_DUAL_SPAN / ZR_SMPS);
    settled = 1;
  endtask

  // smallest gain that takes ADC value a to the rounded product r or beyond
  function automatic int gain_to(int a, int r);
    int lo = 0;
    int hi = GainMax;
    if (a > 0 ? rounded(a, GainMax) < r : rounded(a, GainMax) > r) return -1;
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (a > 0 ? rounded(a, mid) >= r : rounded(a, mid) <= r) hi = mid;
      else lo = mid + 1;
    end
    return lo;
  endfunction

  // -------------------------------------------------------------------------
  // Scenarios
  // -------------------------------------------------------------------------

  int gains[$];

  initial begin
    rng_state = 32'h1357_9bdf + ZR_LANES;
    rst_n = 1'b0;
    in_reset = 1;
    hold_reset = 0;
    errors = 0;
    checks = 0;
    sat_checks = 0;
    exact_hi = 0;
    exact_lo = 0;
    clamp_hi = 0;
    clamp_lo = 0;
    gap_percent = 0;
    next_scmt = 0;
    next_soff = 0;
    settled = 0;
    csr_sb = '0;
    csr_dc_en = ZR_RST_DC_EN[0];
    for (int lane = 0; lane < AdcLanes; lane++) begin
      adc_bus[lane]  = '0;
      csr_gain[lane] = ZR_RST_GAIN[ZR_GAIN_W-1:0];
    end
    model_reset();
    pick_edges();

    // gather gains that put a product exactly on a clamp, and one LSB either side
    begin
      int values[6] = '{127, 100, 64, -128, -100, -65};
      foreach (values[i]) begin
        int edge_value;
        int step;
        int first;
        int beyond;
        edge_value = values[i] > 0 ? SmpMax : SmpMin;
        step = values[i] > 0 ? 1 : -1;
        first = gain_to(values[i], edge_value);
        beyond = gain_to(values[i], edge_value + step);
        if (first >= 0) begin
          gains.push_back(first);
          if (first > 0) gains.push_back(first - 1);
        end
        if (beyond > 0) begin
          gains.push_back(beyond - 1);
          gains.push_back(beyond);
        end
      end
    end
    gains.push_back(0);
    gains.push_back(ZR_RST_GAIN);
    gains.push_back(GainMax);
    $display("tb_zr_fe_gain: %0d gains around the clamps", gains.size());
    foreach (gains[i]) $display("tb_zr_fe_gain:   gain %0d", gains[i]);
    running = 1;

    $display("tb_zr_fe_gain: scenario gains at the clamps (%0d lanes)", ZR_LANES);
    restart_unchecked();
    for (int i = 0; i < gains.size(); i++) begin
      int pick[AdcLanes];
      for (int lane = 0; lane < AdcLanes; lane++) pick[lane] = gains[(i+lane)%gains.size()];
      commit_gains(pick, int'(rnd() % ZR_SMPS));
      run_cycles(24);
    end

    $display("tb_zr_fe_gain: scenario valid gaps");
    gap_percent = 20;
    for (int i = 0; i < gains.size(); i += 3) begin
      int pick[AdcLanes];
      for (int lane = 0; lane < AdcLanes; lane++) pick[lane] = gains[(i+2*lane)%gains.size()];
      commit_gains(pick, int'(rnd() % ZR_SMPS));
      run_cycles(24);
    end

    $display("tb_zr_fe_gain: scenario reset in mid-traffic");
    restart_unchecked();
    begin
      int pick[AdcLanes];
      for (int lane = 0; lane < AdcLanes; lane++) pick[lane] = gains[lane];
      commit_gains(pick, ZR_SMPS - 1);
      run_cycles(40);
    end
    gap_percent = 0;
    run_cycles(ZR_LAT_FE + 2);

    $display("tb_zr_fe_gain: %0d cycles compared, %0d samples on a clamp (%0d high, %0d low)",
             checks, exact_hi + exact_lo, exact_hi, exact_lo);
    $display("tb_zr_fe_gain: %0d samples clamped (%0d high, %0d low), %0d errors",
             clamp_hi + clamp_lo, clamp_hi, clamp_lo, errors);
    if (exact_hi == 0 || exact_lo == 0 || clamp_hi == 0 || clamp_lo == 0 || sat_checks == 0) begin
      errors++;
      $display("tb_zr_fe_gain: a clamp case was not reached");
    end
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL");
    $finish;
  end

endmodule
