// zr_tr unit testbench

`timescale 1ns / 1ps

module tb_zr_tr;

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int SmpBusW = ZR_SMPS * ZR_SMP_W;
  localparam int AdcLanes = 4;
  localparam int Ring = 64;
  localparam int LineLen = 256 + ZR_LAT_FE - 6;
  localparam int PulseSpan = 10;
  localparam int PulseRes = 256;
  localparam int PulseLen = (2 * PulseSpan + 2) * PulseRes + 1;
  localparam int SymOffset = 64;
  localparam int WatchdogCycles = 400000;
  localparam real Rolloff = 0.25;
  localparam real Amplitude = 0.75 / 3.0;

  // ports
  logic clk;
  logic rst_n;
  logic [SmpBusW-1:0] fe_bus[AdcLanes];
  logic [ZR_SB_W-1:0] fe_sb;
  logic csr_tr_en;
  logic [ZR_TR_KP_W-1:0] csr_tr_kp;
  logic [ZR_TR_KI_W-1:0] csr_tr_ki;
  logic [ZR_TR_DLY_W-1:0] csr_tr_dly;
  logic [ZR_TR_IVL_W-1:0] csr_tr_ivl;
  logic [ZR_TR_GEAR_W-1:0] csr_tr_gkp;
  logic [ZR_TR_GEAR_W-1:0] csr_tr_gki;
  logic mon_tim_lock;
  wire [SmpBusW-1:0] tr_bus[AdcLanes];
  wire [ZR_SB_W-1:0] tr_sb;
  wire tr_sat;
  wire [15:0] tr_fine;
  wire [ZR_SYN_W-1:0] syn_phase;
  wire syn_stb;
  logic [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] fe_dual[AdcLanes];
  wire [ZR_DUAL_SLOTS*ZR_SMP_W-1:0] tr_dual[AdcLanes];

  zr_tr dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_xi       (fe_bus[0]),
      .fe_xq       (fe_bus[1]),
      .fe_yi       (fe_bus[2]),
      .fe_yq       (fe_bus[3]),
      .fe_sb       (fe_sb),
      .csr_tr_en   (csr_tr_en),
      .csr_tr_kp   (csr_tr_kp),
      .csr_tr_ki   (csr_tr_ki),
      .csr_tr_dly  (csr_tr_dly),
      .csr_tr_ivl  (csr_tr_ivl),
      .csr_tr_gkp  (csr_tr_gkp),
      .csr_tr_gki  (csr_tr_gki),
      .mon_tim_lock(mon_tim_lock),
      .tr_xi       (tr_bus[0]),
      .tr_xq       (tr_bus[1]),
      .tr_yi       (tr_bus[2]),
      .tr_yq       (tr_bus[3]),
      .tr_sb       (tr_sb),
      .tr_sat      (tr_sat),
      .tr_fine     (tr_fine),
      .syn_phase   (syn_phase),
      .syn_stb     (syn_stb),
      .fe_dual_xi  (fe_dual[0]),
      .fe_dual_xq  (fe_dual[1]),
      .fe_dual_yi  (fe_dual[2]),
      .fe_dual_yq  (fe_dual[3]),
      .tr_dual_xi  (tr_dual[0]),
      .tr_dual_xq  (tr_dual[1]),
      .tr_dual_yi  (tr_dual[2]),
      .tr_dual_yq  (tr_dual[3])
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
        $display("tb_zr_tr: watchdog expired after %0d cycles", cycle);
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
  bit m_reacq[Ring];
  bit m_scmt[Ring];
  int m_soff[Ring];
  int m_mu[Ring];
  bit m_sat[Ring];
  longint m_err[Ring];
  longint m_prop[Ring];
  longint m_step[Ring];
  bit m_upd[Ring];

  longint m_tau;
  longint m_int;
  int m_coarse;
  bit m_stb;
  int m_line[LineLen];
  int m_applied;
  int m_ivl_cnt;
  bit m_d1_vld;
  longint m_d1_tau;
  longint m_d1_lead;
  bit m_d2_vld;
  int m_d2_target;
  bit m_en_act;
  int m_kp_act;
  int m_ki_act;
  int m_dly_act;
  int m_ivl_act;
  int m_gkp_act;
  int m_gki_act;
  bit m_pend;
  bit m_qpend;
  int m_qrem;
  bit m_dact;
  int m_dbase;
  int m_fd[AdcLanes][ZR_DUAL_SLOTS];
  bit m_fd_vld[ZR_DUAL_SLOTS];
  int m_fd_beat[ZR_DUAL_SLOTS];
  int m_td[AdcLanes][ZR_DUAL_SLOTS];
  int m_td_beat[ZR_DUAL_SLOTS];

  function automatic longint sat_w(longint v, int w);
    longint hi = (longint'(1) <<< (w - 1)) - 1;
    longint lo = -(longint'(1) <<< (w - 1));
    if (v > hi) return hi;
    if (v < lo) return lo;
    return v;
  endfunction

  function automatic longint wrap_w(longint v, int w);
    longint m = (longint'(1) <<< w);
    longint r = v & (m - 1);
    if (r >= (m >>> 1)) r -= m;
    return r;
  endfunction

  function automatic longint scale_round(longint v, int left, int right);
    longint x = v <<< left;
    if (right == 0) return x;
    return (x + (longint'(1) <<< (right - 1))) >>> right;
  endfunction

  // shift of the beat, narrowed while the timing lock is held
  function automatic int gear(int shift, int offset, int width);
    int narrow = shift + (mon_tim_lock ? offset : 0);
    return (narrow > (1 << width) - 1) ? (1 << width) - 1 : narrow;
  endfunction

  function automatic int ring(int n);
    return ((n % Ring) + Ring) % Ring;
  endfunction

  task automatic model_reset();
    m_tau = 0;
    m_int = 0;
    m_coarse = 0;
    m_stb = 0;
    for (int i = 0; i < LineLen; i++) m_line[i] = 0;
    m_applied = 0;
    m_ivl_cnt = 0;
    m_d1_vld = 0;
    m_d1_tau = 0;
    m_d1_lead = 0;
    m_d2_vld = 0;
    m_d2_target = 0;
    m_en_act = ZR_RST_TR_EN[0];
    m_kp_act = ZR_RST_TR_KP;
    m_ki_act = ZR_RST_TR_KI;
    m_dly_act = ZR_RST_TR_DLY;
    m_ivl_act = ZR_RST_TR_IVL;
    m_gkp_act = ZR_RST_TR_GEAR_KP;
    m_gki_act = ZR_RST_TR_GEAR_KI;
    m_pend = 0;
    m_qpend = 0;
    m_qrem = 0;
    m_dact = 0;
    m_dbase = 0;
    for (int c = 0; c < ZR_DUAL_SLOTS; c++) begin
      m_fd_beat[c] = -1;
      m_td_beat[c] = -1;
    end
    for (int n = 0; n < Ring; n++) begin
      m_vld[n] = 0;
      m_reacq[n] = 0;
      m_scmt[n] = 0;
      m_soff[n] = 0;
      m_mu[n] = 0;
      m_sat[n] = 0;
      m_upd[n] = 0;
    end
  endtask

  // interpolate the dual-path slots of one beat
  task automatic model_dual(int n);
    longint mu = m_mu[ring(n)];
    longint m2 = (mu * mu + 16384) >>> 15;
    longint m3 = (m2 * mu + 16384) >>> 15;
    longint a = m3 - mu;
    longint h2 = (a * 21845 + 32768) >>> 16;
    longint h[4];
    h[0] = m2 - mu - h2;
    h[1] = 3 * h2 - 2 * m2 + 65536;
    h[2] = m2 + mu - 3 * h2;
    h[3] = h2;
    for (int c = ZR_DUAL_ALT_FIRST; c <= ZR_DUAL_ALT_LAST; c++) begin
      if (m_fd_beat[c] == n) begin
        m_td_beat[c] = n;
        for (int lane = 0; lane < AdcLanes; lane++) begin
          longint acc = 32768;
          for (int k = 0; k < 4; k++) acc += h[k] * (m_fd_vld[c-1+k] ? m_fd[lane][c-1+k] : 0);
          m_td[lane][c] = int'(sat_w(acc >>> 16, ZR_SMP_W));
        end
      end
    end
  endtask

  // interpolate one beat
  task automatic model_interp(int n);
    longint mu = m_mu[ring(n)];
    longint m2 = (mu * mu + 16384) >>> 15;
    longint m3 = (m2 * mu + 16384) >>> 15;
    longint a = m3 - mu;
    longint h2 = (a * 21845 + 32768) >>> 16;
    longint h[4];
    int w[ZR_SMPS+3];
    h[0] = m2 - mu - h2;
    h[1] = 3 * h2 - 2 * m2 + 65536;
    h[2] = m2 + mu - 3 * h2;
    h[3] = h2;
    for (int lane = 0; lane < AdcLanes; lane++) begin
      w[0] = m_vld[ring(n-1)] ? m_x[ring(n-1)][lane][ZR_SMPS-1] : 0;
      for (int s = 0; s < ZR_SMPS; s++) w[s+1] = m_x[ring(n)][lane][s];
      for (int s = 0; s < 2; s++) w[ZR_SMPS+1+s] = m_vld[ring(n+1)] ? m_x[ring(n+1)][lane][s] : 0;
      for (int s = 0; s < ZR_SMPS; s++) begin
        longint acc = 32768;
        for (int k = 0; k < 4; k++) acc += h[k] * w[s+k];
        m_y[ring(n)][lane][s] = int'(sat_w(acc >>> 16, ZR_SMP_W));
      end
    end
  endtask

  // Gardner error of one beat
  task automatic model_ted(int n);
    longint e = 0;
    int ext[ZR_SMPS+2];
    for (int lane = 0; lane < AdcLanes; lane++) begin
      ext[0] = m_vld[ring(n-1)] ? m_y[ring(n-1)][lane][ZR_SMPS-2] : 0;
      ext[1] = m_vld[ring(n-1)] ? m_y[ring(n-1)][lane][ZR_SMPS-1] : 0;
      for (int s = 0; s < ZR_SMPS; s++) ext[s+2] = m_y[ring(n)][lane][s];
      for (int j = 0; j < ZR_LANES; j++) begin
        e += longint'(ext[2*j+1]) * longint'(ext[2*j] - ext[2*j+2]);
      end
    end
    m_err[ring(n)] = e;
  endtask

  // advance the model over the edge that ends cycle t
  task automatic model_edge(int t);
    int mb;
    int ml;
    bit qpend;
    int qrem;
    bit qhit;
    bit load;
    bit en_b;
    int kp_b;
    int ki_b;
    int dly_b;
    int ivl_b;
    int gkp_b;
    int gki_b;
    int ivl_eff;
    longint rate;
    longint span;
    longint diff;
    longint target;
    int new_line[LineLen];
    longint fine;
    longint rounded;
    longint tau_next;
    longint int_next;
    longint tau_old;

    tau_old = m_tau;

    // fine phase of beat t + 4
    fine = wrap_w(m_tau - (longint'(m_applied) <<< 16), 32);
    rounded = (fine + 256) >>> 9;
    m_sat[ring(t+4)] = (rounded > 16384) || (rounded < -16384);
    m_mu[ring(t+4)] = int'((rounded > 16384) ? 16384 : (rounded < -16384) ? -16384 : rounded);

    // interpolate and detect beat t - 1
    model_interp(t - 1);
    model_dual(t - 1);
    model_ted(t - 1);

    // settings and gains of beat t - 8
    mb = t - 8;
    qpend = m_scmt[ring(mb)] || m_qpend;
    qrem = m_scmt[ring(mb)] ? m_soff[ring(mb)] + ZR_DUAL_SPAN : m_qrem;
    qhit = qpend && qrem < ZR_SMPS;
    m_qpend = qpend && qrem >= ZR_SMPS;
    m_qrem = qrem - ZR_SMPS;
    load = m_pend || (qhit && qrem == 0);
    en_b = load ? csr_tr_en : m_en_act;
    kp_b = load ? int'(csr_tr_kp) : m_kp_act;
    ki_b = load ? int'(csr_tr_ki) : m_ki_act;
    dly_b = load ? int'(csr_tr_dly) : m_dly_act;
    ivl_b = load ? int'(csr_tr_ivl) : m_ivl_act;
    gkp_b = load ? int'(csr_tr_gkp) : m_gkp_act;
    gki_b = load ? int'(csr_tr_gki) : m_gki_act;
    m_prop[ring(mb)] = sat_w(scale_round(m_err[ring(mb)], 4, gear(kp_b, gkp_b, ZR_TR_KP_W)), 32);
    m_step[ring(mb)] = scale_round(m_err[ring(mb)], 13, gear(ki_b, gki_b, ZR_TR_KI_W));
    if (mon_tim_lock && m_vld[ring(mb)]) gear_beats++;
    else if (m_vld[ring(mb)]) wide_beats++;
    m_upd[ring(mb)] = m_vld[ring(mb)] && en_b && !m_reacq[ring(mb)];

    // coarse decisions with this cycle's registers
    ivl_eff = (m_ivl_act == 0) ? 1 : m_ivl_act;
    rate = m_en_act ? (m_int >>> 12) : 0;
    span = 2 * m_dly_act + 2 * ZR_LAT_FE - 3 + ivl_eff;
    target = (wrap_w(m_d1_tau + m_d1_lead * 8 + 32768, 32) >>> 16) & 16'hffff;
    diff = wrap_w(longint'(m_d2_target - m_coarse), 16);
    if (diff > 127) diff = 127;
    if (diff < -128) diff = -128;
    for (int i = 1; i < LineLen; i++) new_line[i] = m_line[i-1];
    new_line[0] = m_coarse;

    // loop stage of beat t - 9
    ml = t - 9;
    if (m_reacq[ring(ml)]) begin
      m_stb = (m_coarse & 255) != 0;
      m_coarse = 0;
      m_tau = 0;
      m_int = 0;
      m_ivl_cnt = ivl_eff - 1;
      m_d1_vld = 0;
      m_d2_vld = 0;
      for (int i = 0; i < LineLen; i++) m_line[i] = 0;
      m_applied = 0;
    end else begin
      tau_next = wrap_w(m_tau + m_prop[ring(ml)] + (m_int >>> 8), 32);
      int_next = sat_w(m_int + m_step[ring(ml)], 32);
      if (m_upd[ring(ml)] && m_sat[ring(ml)]) begin
        m_tau = wrap_w(m_tau + (m_int >>> 8), 32);
      end else if (m_upd[ring(ml)]) begin
        m_tau = tau_next;
        m_int = int_next;
      end
      m_applied = m_line[m_dly_act+ZR_LAT_FE-6];
      for (int i = 0; i < LineLen; i++) m_line[i] = new_line[i];
      if (m_d2_vld && diff != 0) begin
        m_coarse = (m_coarse + int'(diff)) & 16'hffff;
        m_stb = 1;
      end else begin
        m_stb = 0;
      end
      m_d2_vld = m_d1_vld;
      m_d2_target = int'(target);
      m_d1_vld = (m_ivl_cnt == 0);
      m_d1_tau = tau_old;
      m_d1_lead = rate * span;
      m_ivl_cnt = (m_ivl_cnt == 0) ? ivl_eff - 1 : m_ivl_cnt - 1;
    end

    // registers of the settings
    m_en_act = en_b;
    m_kp_act = kp_b;
    m_ki_act = ki_b;
    m_dly_act = dly_b;
    m_ivl_act = ivl_b;
    m_gkp_act = gkp_b;
    m_gki_act = gki_b;
    m_pend = qhit && qrem != 0;
  endtask

  // -------------------------------------------------------------------------
  // Stimulus: band-limited signal, synthesizer stand-in
  // -------------------------------------------------------------------------

  real pulse[PulseLen];
  int sym[AdcLanes][];
  int sym_count;
  real ppm;
  real phase0;
  real syn_abs;
  int syn_word;
  real adc_phase[Ring];
  int pend_cycle[$];
  real pend_step[$];
  int beat_index;
  bit [31:0] rng_state;

  function automatic bit [31:0] rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic real pulse_at(real x);
    real pos = (x + PulseSpan + 1) * PulseRes;
    int  i = $rtoi($floor(pos));
    real f = pos - i;
    if (i < 0 || i >= PulseLen - 1) return 0.0;
    return pulse[i] * (1.0 - f) + pulse[i+1] * f;
  endfunction

  task automatic build_pulse();
    for (int i = 0; i < PulseLen; i++) begin
      real x = real'(i) / PulseRes - PulseSpan - 1;
      real sinc = (x == 0.0) ? 1.0 : $sin(3.14159265358979 * x) / (3.14159265358979 * x);
      real den = 1.0 - (2.0 * Rolloff * x) * (2.0 * Rolloff * x);
      real shape;
      if (den > -1e-9 && den < 1e-9) shape = 3.14159265358979 / 4.0;
      else shape = $cos(3.14159265358979 * Rolloff * x) / den;
      pulse[i] = sinc * shape;
    end
  endtask

  task automatic new_symbols(int beats);
    sym_count = beats * ZR_LANES * 2 + 4 * SymOffset;
    for (int lane = 0; lane < AdcLanes; lane++) begin
      sym[lane] = new[sym_count];
      for (int k = 0; k < sym_count; k++) sym[lane][k] = 2 * int'(rnd() % 4) - 3;
    end
  endtask

  function automatic real signal_at(int lane, real t);
    real u = t / (2.0 * (1.0 + ppm * 1e-6));
    int  k0 = $rtoi($floor(u));
    real acc = 0.0;
    for (int k = k0 - PulseSpan; k <= k0 + PulseSpan; k++) begin
      int idx = k + SymOffset;
      if (idx >= 0 && idx < sym_count) acc += sym[lane][idx] * pulse_at(u - k);
    end
    return acc * Amplitude;
  endfunction

  // timing error in samples of the symbol sample at time t
  function automatic real timing_error(real t);
    real u = t / (2.0 * (1.0 + ppm * 1e-6));
    real f = u - $floor(u + 0.5);
    return 2.0 * f;
  endfunction

  // -------------------------------------------------------------------------
  // Per-cycle driver and checker
  // -------------------------------------------------------------------------

  int errors;
  int checks;
  int dual_checks;
  int sat_count;
  int wraps;
  int stb_count;
  int last_word;
  real last_total;
  bit have_total;
  real max_jump;
  real max_fine;
  real max_terr;
  int settle_beat;
  int settle_origin;
  int lock_run;
  real err_sum;
  real err_sq;
  int err_n;
  bit track;
  bit in_reset;
  int hold_reset;
  int m_bidx[Ring];
  real m_phase[Ring];
  int drive_vld_gap;
  bit next_reacq;
  bit next_scmt;
  int next_soff;
  int last_stb_cycle;
  int reacq_cycle;

  task automatic note_error(string what, int t, longint got, longint want);
    errors++;
    if (errors <= 10) $display("tb_zr_tr: cycle %0d %s got %0d expected %0d", t, what, got, want);
  endtask

  // compare the outputs of cycle t with the model
  task automatic check_outputs(int t);
    int n = t - 6;
    int want_sb;
    want_sb = 0;
    checks++;
    if (in_reset) begin
      if (tr_sb !== '0 || syn_phase !== '0 || syn_stb !== 1'b0 || tr_fine !== '0 || tr_sat !== 1'b0)
        note_error("reset outputs", t, 1, 0);
      return;
    end
    begin
      want_sb[ZR_SB_VLD] = m_vld[ring(n)];
      want_sb[ZR_SB_REACQ] = m_reacq[ring(n)];
      want_sb[ZR_SB_SCMT] = m_scmt[ring(n)];
      want_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = m_soff[ring(n)];
    end
    if (tr_sb !== want_sb[ZR_SB_W-1:0]) note_error("tr_sb", t, tr_sb, want_sb);
    if (syn_phase !== m_coarse[7:0]) note_error("syn_phase", t, syn_phase, m_coarse & 255);
    if (syn_stb !== m_stb) note_error("syn_stb", t, syn_stb, m_stb);
    if ($signed(tr_fine) !== m_mu[ring(n)])
      note_error("tr_fine", t, $signed(tr_fine), m_mu[ring(n)]);
    if (tr_sat !== (m_sat[ring(n)] && m_vld[ring(n)]))
      note_error("tr_sat", t, tr_sat, m_sat[ring(n)]);
    if (m_vld[ring(n)]) begin
      for (int lane = 0; lane < AdcLanes; lane++) begin
        for (int s = 0; s < ZR_SMPS; s++) begin
          int got = $signed(tr_bus[lane][ZR_SMP_W*s+:ZR_SMP_W]);
          if (got != m_y[ring(n)][lane][s]) note_error("tr sample", t, got, m_y[ring(n)][lane][s]);
        end
      end
    end

    // dual-path slots of valid beats, from the cycle their beat leaves
    for (int c = ZR_DUAL_ALT_FIRST; c <= ZR_DUAL_ALT_LAST; c++) begin
      if (m_td_beat[c] >= 0 && m_td_beat[c] <= n && m_fd_vld[c]) begin
        dual_checks++;
        for (int lane = 0; lane < AdcLanes; lane++) begin
          int got = $signed(tr_dual[lane][ZR_SMP_W*c+:ZR_SMP_W]);
          if (got != m_td[lane][c])
            note_error($sformatf("tr_dual slot %0d", c), t, got, m_td[lane][c]);
        end
      end
    end
  endtask

  // drive the beat of cycle t and follow the synthesizer
  task automatic drive_beat(int t);
    real phase;
    bit  vld;
    int  step;

    // synthesizer stand-in takes the strobe of this cycle
    if (syn_stb && !in_reset) begin
      step = ((int'(syn_phase) - syn_word + 128 + 256) % 256) - 128;
      syn_word = syn_phase;
      pend_cycle.push_back(t + int'(csr_tr_dly));
      pend_step.push_back(real'(step) / 256.0);
      stb_count++;
    end
    while (pend_cycle.size() > 0 && pend_cycle[0] <= t) begin
      syn_abs += pend_step[0];
      void'(pend_cycle.pop_front());
      void'(pend_step.pop_front());
    end
    adc_phase[ring(t)] = syn_abs;

    // the beat on fe_* now was on the ADC port ZR_LAT_FE cycles ago
    phase = adc_phase[ring(t-ZR_LAT_FE)];
    vld = !in_reset && (drive_vld_gap == 0 || (rnd() % 100) >= drive_vld_gap);
    for (int lane = 0; lane < AdcLanes; lane++) begin
      for (int s = 0; s < ZR_SMPS; s++) begin
        int q;
        if (vld) begin
          real v = signal_at(lane, real'(2 * ZR_LANES * beat_index + s) + phase + phase0);
          q = $rtoi($floor(v * 512.0 + 0.5));
          if (q > 2047) q = 2047;
          if (q < -2048) q = -2048;
        end else begin
          q = int'(rnd() % 4096) - 2048;
        end
        fe_bus[lane][ZR_SMP_W*s+:ZR_SMP_W] = q[ZR_SMP_W-1:0];
        m_x[ring(t)][lane][s] = q;
      end
    end
    fe_sb = '0;
    fe_sb[ZR_SB_VLD] = vld;
    fe_sb[ZR_SB_REACQ] = next_reacq;
    fe_sb[ZR_SB_SCMT] = next_scmt;
    fe_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = next_soff[ZR_SOFF_W-1:0];
    m_vld[ring(t)] = vld;
    m_bidx[ring(t)] = beat_index;
    m_phase[ring(t)] = phase;
    m_reacq[ring(t)] = next_reacq;
    m_scmt[ring(t)] = next_scmt;
    m_soff[ring(t)] = next_soff;

    // dual-path samples of zr_fe: fresh random values in the slots of this beat
    if (next_scmt) begin
      m_dact  = 1;
      m_dbase = next_soff;
    end
    if (m_dact && !in_reset) begin
      for (int c = 0; c < ZR_DUAL_SLOTS; c++) begin
        int p = m_dbase + c;
        if (p >= 0 && p < ZR_SMPS) begin
          m_fd_beat[c] = t;
          m_fd_vld[c]  = vld;
          for (int lane = 0; lane < AdcLanes; lane++) begin
            int q = int'(rnd() % 4096) - 2048;
            fe_dual[lane][ZR_SMP_W*c+:ZR_SMP_W] = q[ZR_SMP_W-1:0];
            m_fd[lane][c] = q;
          end
        end
      end
      m_dbase = m_dbase - ZR_SMPS;
      m_dact  = (m_dbase + ZR_DUAL_SLOTS - 1) >= 0;
    end
    if (next_reacq) reacq_cycle = t;
    next_reacq = 0;
    next_scmt  = 0;
    next_soff  = 0;
    if (vld) beat_index++;
  endtask

  // follow the lock of beat n on the output
  task automatic track_beat(int t);
    int  n = t - 6;
    real fine;
    real total;
    real terr;
    if (!track || in_reset || !m_vld[ring(n)]) return;
    fine  = real'(m_mu[ring(n)]) / 32768.0;
    total = m_phase[ring(n)] + fine;
    terr  = timing_error(real'(2 * ZR_LANES * m_bidx[ring(n)]) + total + phase0);
    if (debug && (m_bidx[ring(n)] % 250) == 0)
      $display(
          "tb_zr_tr:     beat %0d tau %0d int %0d coarse %0d fine %0.4f terr %0.4f sat %0d",
          m_bidx[ring(
              n
          )],
          m_tau,
          m_int,
          m_coarse,
          fine,
          terr,
          m_sat[ring(
              n
          )]
      );
    if (terr < 0.1 && terr > -0.1) begin
      lock_run++;
      if (lock_run == 200 && settle_beat < 0) begin
        settle_beat = beat_index - 200 - settle_origin;
        if (settle_beat < 0) settle_beat = 0;
      end
    end else begin
      lock_run = 0;
    end
    if (settle_beat >= 0) begin
      if (tr_sat) sat_count++;
      if (have_total && ((total - last_total) > max_jump || (last_total - total) > max_jump))
        max_jump = (total > last_total) ? total - last_total : last_total - total;
      if (fine > max_fine || -fine > max_fine) max_fine = (fine > 0) ? fine : -fine;
      if (terr > max_terr || -terr > max_terr) max_terr = (terr > 0) ? terr : -terr;
      err_sum += real'(m_err[ring(n)]);
      err_sq += real'(m_err[ring(n)]) * real'(m_err[ring(n)]);
      err_n++;
    end
    last_total = total;
    have_total = 1;
  endtask

  // Timing lock stand-in: the activity rule of zr_mon over blocks of 256
  // beats, or random toggles that exercise every cycle of the gear
  localparam int LockBlock = 256;
  localparam int LockThr = 2048;
  localparam int LockRun = 3;
  int lock_mode;
  int gear_beats;
  int wide_beats;
  int lock_rises;
  longint act_sum;
  int act_beats;
  int act_hist;
  int act_mu1;
  int act_mu2;
  bit act_sat;
  int good_run;
  int bad_run;
  int toggle_wait;

  task automatic lock_clear();
    act_sum = 0;
    act_beats = 0;
    act_hist = 0;
    act_sat = 0;
    good_run = 0;
    bad_run = 0;
    mon_tim_lock = 1'b0;
  endtask

  task automatic lock_stand_in(int t);
    int n = t - 6;
    int term;
    bit was = mon_tim_lock;
    if (in_reset) begin
      lock_clear();
      return;
    end
    if (lock_mode == 1) begin
      if (toggle_wait <= 0) begin
        mon_tim_lock = rnd() % 2;
        toggle_wait  = 1 + int'(rnd() % 40);
      end
      toggle_wait--;
    end else if (lock_mode == 2) begin
      mon_tim_lock = 1'b0;
    end else if (m_vld[ring(n)] && m_reacq[ring(n)]) begin
      lock_clear();
      act_beats = 1;
      act_hist  = 1;
      act_mu1   = m_mu[ring(n)];
    end else if (m_vld[ring(n)]) begin
      term = m_mu[ring(n)] - 2 * act_mu1 + act_mu2;
      act_sum += (act_hist >= 2) ? ((term < 0) ? -term : term) : 0;
      act_hist = (act_hist < 2) ? act_hist + 1 : 2;
      act_mu2  = act_mu1;
      act_mu1  = m_mu[ring(n)];
      act_sat |= m_sat[ring(n)];
      act_beats++;
      if (act_beats == LockBlock) begin
        if ((act_sum >>> 8) <= LockThr && !act_sat) begin
          good_run++;
          bad_run = 0;
          if (good_run >= LockRun) mon_tim_lock = 1'b1;
        end else begin
          bad_run++;
          good_run = 0;
          if (bad_run >= LockRun) mon_tim_lock = 1'b0;
        end
        act_sum   = 0;
        act_beats = 0;
        act_sat   = 0;
      end
    end
    if (mon_tim_lock && !was) lock_rises++;
  endtask

  // one cycle: check, drive, advance the model
  bit running;
  bit debug = $test$plusargs("debug");
  always @(negedge clk) if (running) step_cycle();

  task automatic step_cycle();
    int t;
    t = cycle;
    check_outputs(t);
    if (hold_reset > 0) begin
      rst_n = 1'b0;
      in_reset = 1;
    end else if (in_reset) begin
      rst_n = 1'b1;
      in_reset = 0;
      syn_abs = 0.0;
      syn_word = 0;
      last_word = 0;
      pend_cycle.delete();
      pend_step.delete();
    end
    track_beat(t);
    lock_stand_in(t);
    drive_beat(t);
    if (in_reset) begin
      model_reset();
      hold_reset--;
    end else begin
      model_edge(t);
    end
  endtask

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // commit loop settings on the next beat with a sample offset
  task automatic commit_settings(bit en, int kp, int ki, int dly, int ivl, int soff);
    csr_tr_en  = en;
    csr_tr_kp  = kp[ZR_TR_KP_W-1:0];
    csr_tr_ki  = ki[ZR_TR_KI_W-1:0];
    csr_tr_dly = dly[ZR_TR_DLY_W-1:0];
    csr_tr_ivl = ivl[ZR_TR_IVL_W-1:0];
    csr_tr_gkp = gkp_test[ZR_TR_GEAR_W-1:0];
    csr_tr_gki = gki_test[ZR_TR_GEAR_W-1:0];
    next_scmt  = 1;
    next_soff  = soff;
    run_cycles(13);
  endtask

  task automatic apply_reset();
    hold_reset = 3;
    run_cycles(4);
  endtask

  task automatic restart_lock();
    settle_beat = -1;
    settle_origin = beat_index;
    lock_run = 0;
    have_total = 0;
  endtask

  task automatic start_scenario(string name, real offset_ppm, int beats);
    $display("tb_zr_tr: scenario %s (%0d lanes, %0.1f ppm)", name, ZR_LANES, offset_ppm);
    ppm = offset_ppm;
    phase0 = real'(rnd() % 2000) / 1000.0;
    beat_index = 0;
    new_symbols(beats + 400);
    settle_beat = -1;
    settle_origin = 0;
    lock_run = 0;
    sat_count = 0;
    wraps = 0;
    stb_count = 0;
    max_jump = 0.0;
    max_fine = 0.0;
    max_terr = 0.0;
    have_total = 0;
    err_sum = 0.0;
    err_sq = 0.0;
    err_n = 0;
    track = 1;
    drive_vld_gap = 0;
    gear_beats = 0;
    wide_beats = 0;
    lock_rises = 0;
    apply_reset();
  endtask

  // the loop must have locked and spent most beats in the narrow gear
  task automatic gear_check(string name);
    if (lock_rises == 0 || gear_beats < wide_beats) begin
      errors++;
      $display("tb_zr_tr:   %s did not run on the narrow gains once locked", name);
    end
  endtask

  task automatic report_scenario(string name, int settle_limit, real jump_limit, real fine_limit,
                                 int min_wraps);
    real mean = (err_n > 0) ? err_sum / err_n : 0.0;
    real rms = (err_n > 0) ? $sqrt(err_sq / err_n) : 0.0;
    wraps = $rtoi($floor((syn_abs < 0.0) ? -syn_abs : syn_abs));
    $display(
        "tb_zr_tr:   %s settled after %0d beats, |fine| <= %0.4f, step <= %0.4f, |timing error| <= %0.4f sample",
        name, settle_beat, max_fine, max_jump, max_terr);
    $display(
        "tb_zr_tr:   %s strobes %0d, word wraps %0d, saturated beats %0d, mean error %0.1f of rms %0.1f",
        name, stb_count, wraps, sat_count, mean, rms);
    $display(
        "tb_zr_tr:   %s beats with the narrow gains %0d, with the wide gains %0d, lock rises %0d",
        name, gear_beats, wide_beats, lock_rises);
    if (settle_beat < 0 || settle_beat > settle_limit) begin
      errors++;
      $display("tb_zr_tr:   %s did not settle within %0d beats", name, settle_limit);
    end
    if (sat_count != 0) begin
      errors++;
      $display("tb_zr_tr:   %s saturated after settling", name);
    end
    if (max_jump > jump_limit) begin
      errors++;
      $display("tb_zr_tr:   %s phase step %0.4f exceeds %0.4f", name, max_jump, jump_limit);
    end
    if (max_fine > fine_limit) begin
      errors++;
      $display("tb_zr_tr:   %s fine phase %0.4f exceeds %0.4f", name, max_fine, fine_limit);
    end
    if (wraps < min_wraps) begin
      errors++;
      $display("tb_zr_tr:   %s saw %0d word wraps, fewer than %0d", name, wraps, min_wraps);
    end
    if (mean > 0.1 * rms || mean < -0.1 * rms) begin
      errors++;
      $display("tb_zr_tr:   %s mean Gardner error is not near zero", name);
    end
  endtask

  // -------------------------------------------------------------------------
  // Scenarios
  // -------------------------------------------------------------------------

  localparam int LongestDelay = 64;
  localparam int LongInterval = 160;
  string only;
  int tb_seed;
  int longest_dly;
  int kp_test;
  int ki_test;
  int gkp_test;
  int gki_test;
  int settle_limit;
  int wrap_beats;
  real rate52_ppm;

  initial begin
    if (!$value$plusargs("tbseed=%d", tb_seed)) tb_seed = 1;
    rng_state = 32'h1234_5678 + ZR_LANES + 32'(tb_seed) * 32'h9e37_79b9;
    rst_n = 1'b0;
    in_reset = 1;
    fe_sb = '0;
    for (int lane = 0; lane < AdcLanes; lane++) fe_bus[lane] = '0;
    csr_tr_en = ZR_RST_TR_EN[0];
    csr_tr_kp = ZR_RST_TR_KP[ZR_TR_KP_W-1:0];
    csr_tr_ki = ZR_RST_TR_KI[ZR_TR_KI_W-1:0];
    csr_tr_dly = ZR_RST_TR_DLY[ZR_TR_DLY_W-1:0];
    csr_tr_ivl = ZR_RST_TR_IVL[ZR_TR_IVL_W-1:0];
    csr_tr_gkp = ZR_RST_TR_GEAR_KP[ZR_TR_GEAR_W-1:0];
    csr_tr_gki = ZR_RST_TR_GEAR_KI[ZR_TR_GEAR_W-1:0];
    gkp_test = ZR_RST_TR_GEAR_KP;
    gki_test = ZR_RST_TR_GEAR_KI;
    lock_mode = 0;
    toggle_wait = 0;
    gear_beats = 0;
    wide_beats = 0;
    lock_rises = 0;
    lock_clear();
    errors = 0;
    checks = 0;
    dual_checks = 0;
    for (int lane = 0; lane < AdcLanes; lane++) fe_dual[lane] = '0;
    hold_reset = 2;
    next_reacq = 0;
    next_scmt = 0;
    next_soff = 0;
    syn_abs = 0.0;
    syn_word = 0;
    model_reset();
    build_pulse();
    running = 1;
    kp_test = (ZR_LANES >= 8) ? 5 : 4;
    ki_test = (ZR_LANES >= 8) ? 12 : 11;
    settle_limit = 1500;
    wrap_beats = 10 * 10000 / (2 * ZR_LANES) + 1200;
    rate52_ppm = 100.0 * 52.0 / ZR_LANES;

    if (!$value$plusargs("only=%s", only)) only = "";
    void'($value$plusargs("gear_kp=%d", gkp_test));
    void'($value$plusargs("gear_ki=%d", gki_test));
    if (!$value$plusargs("delay=%d", longest_dly)) longest_dly = LongestDelay;

    // acquisition from a random phase
    if (only == "" || only == "acquisition") begin
      start_scenario("acquisition", 0.0, 3000);
      commit_settings(1, kp_test, ki_test, 8, 4, 0);
      run_cycles(3000);
      report_scenario("acquisition", settle_limit, 0.05, 0.5, 0);
    end

    // 100 ppm over ten word wraps
    if (only == "" || only == "100ppm") begin
      start_scenario("100ppm", 100.0, wrap_beats);
      commit_settings(1, kp_test, ki_test, 8, 4, 3);
      run_cycles(wrap_beats);
      report_scenario("100ppm", settle_limit, 0.05, 0.1, 10);
      gear_check("100ppm");
    end

    // long strobe interval, switched in after acquisition
    if (only == "" || only == "long-interval") begin
      start_scenario("long-interval", 100.0, wrap_beats);
      commit_settings(1, kp_test, ki_test, 8, 4, 0);
      run_cycles(1500);
      commit_settings(1, kp_test, ki_test, 8, LongInterval, 1 + int'(rnd() % (ZR_SMPS - 1)));
      restart_lock();
      run_cycles(wrap_beats - 1500);
      report_scenario("long-interval", settle_limit, 0.05, 0.25, 8);
    end

    // longest delay at 100 ppm
    if (only == "" || only == "longest-delay") begin
      start_scenario("longest-delay", 100.0, wrap_beats + 2000);
      commit_settings(1, kp_test, ki_test, longest_dly, 4, 0);
      run_cycles(2000);
      commit_settings(1, kp_test, ki_test + 2, longest_dly, 4, 0);
      restart_lock();
      run_cycles(wrap_beats);
      report_scenario("longest-delay", 3000, 0.05, 0.3, 10);
      gear_check("longest-delay");
    end

    // longest delay at the per-beat rate of 100 ppm at 52 lanes
    if (only == "" || only == "delay-52") begin
      start_scenario("delay-52", rate52_ppm, 8000);
      commit_settings(1, kp_test, ki_test, longest_dly, 4, 0);
      run_cycles(3000);
      commit_settings(1, kp_test, ki_test + 2, longest_dly, 4, 0);
      restart_lock();
      run_cycles(5000);
      report_scenario("delay-52", 3000, 0.05, 0.3, 10);
      gear_check("delay-52");
    end

    // gain switch at a marked beat
    if (only == "" || only == "gain-switch") begin
      start_scenario("gain-switch", 100.0, 5000);
      commit_settings(1, kp_test, ki_test, 8, 4, 0);
      run_cycles(2000);
      commit_settings(1, kp_test + 1, ki_test + 1, 8, 6, 1 + int'(rnd() % (ZR_SMPS - 1)));
      run_cycles(1500);
      commit_settings(1, kp_test, ki_test, 8, 4, 0);
      run_cycles(1500);
      report_scenario("gain-switch", settle_limit, 0.05, 0.1, 0);
    end

    // reacquisition clears the loop
    if (only == "" || only == "reacquisition") begin
      start_scenario("reacquisition", 100.0, 5000);
      commit_settings(1, kp_test, ki_test, 8, 4, 0);
      run_cycles(2000);
      next_reacq = 1;
      restart_lock();
      run_cycles(1);
      run_cycles(8);
      $display("tb_zr_tr:   before the clear the coarse word is %0d", m_coarse & 255);
      run_cycles(1);
      if (m_tau != 0 || m_int != 0 || m_coarse != 0) begin
        errors++;
        $display("tb_zr_tr:   reacquisition did not clear the loop state");
      end
      run_cycles(3000);
      report_scenario("reacquisition", settle_limit, 0.05, 0.1, 0);
    end

    // timing lock toggled at random cycles, gear changing in mid-traffic
    if (only == "" || only == "gear-toggle") begin
      start_scenario("gear-toggle", 100.0, 5000);
      lock_mode = 1;
      commit_settings(1, kp_test, ki_test, 8, 4, 0);
      run_cycles(5000);
      report_scenario("gear-toggle", settle_limit, 0.05, 0.1, 0);
      if (gear_beats < 1000 || wide_beats < 1000) begin
        errors++;
        $display("tb_zr_tr:   gear-toggle did not use both gains");
      end
      lock_mode = 0;
    end

    // valid gaps and a reset in mid-traffic
    if (only == "" || only == "gaps-reset") begin
      start_scenario("gaps-reset", 100.0, 6000);
      commit_settings(1, kp_test, ki_test, 8, 4, 0);
      drive_vld_gap = 10;
      run_cycles(2000);
      apply_reset();
      restart_lock();
      commit_settings(1, kp_test, ki_test, 8, 4, 5);
      run_cycles(3000);
      report_scenario("gaps-reset", settle_limit, 0.05, 0.1, 0);
    end

    $display("tb_zr_tr: %0d cycles and %0d dual-path slots compared, %0d errors", checks,
             dual_checks, errors);
    if (dual_checks == 0) begin
      errors++;
      $display("tb_zr_tr: no dual-path slot was compared");
    end
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL");
    $finish;
  end

endmodule
