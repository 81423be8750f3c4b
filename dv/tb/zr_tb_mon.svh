// Monitor tests, included in zr_tb_top

// Transmitted symbols of the channel, levels -3 to 3 per axis
localparam int MON_RING = 1 << 16;
byte mon_tx[][4];
int mon_tx_count = 0;

// Read the transmitted symbols that the make target wrote for the channel
task automatic mon_load_tx(string plusarg = "tx_file");
  string path;
  int file;
  int count;
  int level[4];
  mon_tx_count = 0;
  if (!$value$plusargs({plusarg, "=%s"}, path)) begin
    fail($sformatf("mon: no +%s with the transmitted symbols", plusarg));
    return;
  end
  file = $fopen(path, "r");
  if (file == 0) begin
    fail($sformatf("mon: cannot open %s", path));
    return;
  end
  if ($fscanf(file, "%d", count) != 1 || count <= 0) begin
    fail($sformatf("mon: %s has no symbol count", path));
    $fclose(file);
    return;
  end
  mon_tx = new[count];
  for (int k = 0; k < count; k++) begin
    if ($fscanf(file, "%d %d %d %d", level[0], level[1], level[2], level[3]) != 4) begin
      fail($sformatf("mon: %s ends at symbol %0d of %0d", path, k, count));
      break;
    end
    for (int a = 0; a < 4; a++) mon_tx[k][a] = 8'(level[a]);
    mon_tx_count = k + 1;
  end
  $fclose(file);
  $display("mon: %0d transmitted symbols from %s", mon_tx_count, path);
endtask

// FEC symbols as hard bits and LLRs, by symbol index modulo the ring
bit [27:0] mon_rx[MON_RING][2];
longint mon_rx_last = -1;
bit mon_capture = 1'b0;
int mon_scale = ZR_RST_LLR_SCALE;

// Rebuild one 16QAM axis in Q2.9 from its hard sign and its two LLRs. The
// amplitude LLR carries |X| = 256 + 512 LLR / S. Near zero it saturates, and
// the sign LLR (4X there) takes over.
function automatic int mon_axis(bit sign, int llr_sign, int llr_amp, int scale);
  int magnitude;
  int lam;
  if (scale <= 0) return 0;
  if (llr_amp > -31) begin
    magnitude = 256 + (512 * llr_amp + scale / 2) / scale;
  end else begin
    lam = (2048 * llr_sign) / scale;
    if (lam < 0) lam = -lam;
    magnitude = (lam <= 1024) ? lam / 4 : (lam + 1024) / 8;
  end
  if (magnitude < 0) magnitude = 0;
  return sign ? -magnitude : magnitude;
endfunction

// Keep every symbol of the FEC port while the capture is on
always @(negedge clk) begin : mon_capture_port
  int slot;
  if (mon_capture && rst_n && fec_vld) begin
    for (int j = 0; j < L; j++) begin
      slot = int'((fec_idx + 64'(j)) % MON_RING);
      mon_rx[slot][0] = {fec_x_llr[24*j+:24], fec_x_hard[4*j+:4]};
      mon_rx[slot][1] = {fec_y_llr[24*j+:24], fec_y_hard[4*j+:4]};
    end
    mon_rx_last = longint'(fec_idx) + longint'(L) - 1;
  end
end

// Start keeping symbols afresh
task automatic mon_capture_start();
  mon_rx_last = -1;
  mon_capture = 1'b1;
endtask

// Take the LLR scale that zr_dmap applies now, for the rebuild
task automatic mon_read_scale();
  bit [31:0] data;
  bit [31:0] dmap;
  host.read(12'(ZR_DMAP_CTRL), dmap);
  host.read(12'(ZR_MON_LLR_SCALE), data);
  mon_scale = (dmap & ZR_DMAP_CTRL_LLR_AUTO_MASK) != 0 ? int'(data & 32'hff) : int'(dmap & 32'hff);
endtask

// Rebuilt symbols of a scoring window, axes XI, XQ, YI, YQ
int mon_win[][4];
longint mon_win_first;

function automatic void mon_rebuild(longint first, int count);
  bit [27:0] raw;
  int llr[4];
  mon_win = new[count];
  mon_win_first = first;
  for (int n = 0; n < count; n++) begin
    for (int p = 0; p < 2; p++) begin
      raw = mon_rx[(first+n)%MON_RING][p];
      for (int i = 0; i < 4; i++) llr[i] = int'($signed(raw[4+6*i+:6]));
      mon_win[n][2*p]   = mon_axis(raw[0], llr[0], llr[1], mon_scale);
      mon_win[n][2*p+1] = mon_axis(raw[2], llr[2], llr[3], mon_scale);
    end
  end
endfunction

// Squared distance of a received symbol to a transmitted one turned by q quarters
function automatic real mon_dist(int rx_i, int rx_q, int tx_i, int tx_q, int q);
  real ti = 128.0 * real'(tx_i);
  real tq = 128.0 * real'(tx_q);
  real t;
  for (int n = 0; n < q; n++) begin
    t  = ti;
    ti = -tq;
    tq = t;
  end
  return (real'(rx_i) - ti) ** 2 + (real'(rx_q) - tq) ** 2;
endfunction

// Quarter-turn free match of output p at window symbol n to tx pol q at index + delay
function automatic real mon_match(int count, int p, int q, int delay);
  real metric = 0.0;
  real re;
  real im;
  longint t;
  for (int b = 0; b + 64 <= count; b += 64) begin
    re = 0.0;
    im = 0.0;
    for (int n = b; n < b + 64; n++) begin
      t = mon_win_first + n + delay;
      if (t < 0 || t >= mon_tx_count) continue;
      re += real'(mon_win[n][2*p]) * mon_tx[t][2*q] + real'(mon_win[n][2*p+1]) * mon_tx[t][2*q+1];
      im += real'(mon_win[n][2*p+1]) * mon_tx[t][2*q] - real'(mon_win[n][2*p]) * mon_tx[t][2*q+1];
    end
    metric += $sqrt(re * re + im * im);
  end
  return metric;
endfunction

// SNR of output p against tx pol q, the quadrant chosen per 64 symbols
function automatic real mon_snr_of(int count, int p, int q, int delay, output int turns);
  real signal = 0.0;
  real error = 0.0;
  real block[4];
  int best;
  int last = -1;
  longint t;
  turns = 0;
  for (int b = 0; b + 64 <= count; b += 64) begin
    block = '{0.0, 0.0, 0.0, 0.0};
    for (int n = b; n < b + 64; n++) begin
      t = mon_win_first + n + delay;
      if (t < 0 || t >= mon_tx_count) continue;
      signal += 16384.0 * real'(int'(mon_tx[t][2*q]) ** 2 + int'(mon_tx[t][2*q+1]) ** 2);
      for (int r = 0; r < 4; r++)
      block[r] += mon_dist(mon_win[n][2*p], mon_win[n][2*p+1], mon_tx[t][2*q], mon_tx[t][2*q+1], r);
    end
    best = 0;
    for (int r = 1; r < 4; r++) if (block[r] < block[best]) best = r;
    if (last >= 0 && best != last) turns++;
    last = best;
    error += block[best];
  end
  if (signal == 0.0) return -99.0;
  return 10.0 * $log10(signal / ((error > 0.0) ? error : 1e-9));
endfunction

// Result of one scoring window
typedef struct {
  bit  ok;
  int  pol[2];
  int  delay[2];
  real snr[2];
  real other[2];
  int  turns[2];
} mon_score_t;

// Score the last count symbols of both outputs, or the count symbols that
// end at symbol last. Each output is matched on its own to the transmitted
// polarization and delay that fit it best, so two outputs on one
// polarization show as such.
task automatic mon_score(input string tag, input int count, output mon_score_t s,
                         input longint last = -1);
  longint first;
  real metric;
  real best;
  int lo;
  int hi;
  int turns;
  s.ok = 1'b0;
  for (int p = 0; p < 2; p++) begin
    s.pol[p]   = -1;
    s.delay[p] = 0;
    s.snr[p]   = -99.0;
    s.other[p] = -99.0;
    s.turns[p] = 0;
  end
  if (last < 0) last = mon_rx_last;
  first = last - longint'(count) + 1;
  if (mon_rx_last < 0 || count < 512 || first < 0 || last > mon_rx_last ||
      mon_rx_last - first >= MON_RING) begin
    fail($sformatf("%s: symbols %0d to %0d were not captured from the FEC port", tag, first, last));
    return;
  end
  lo = -64;
  hi = 448;
  if (last + longint'(hi) >= longint'(mon_tx_count)) begin
    fail($sformatf(
         "%s: symbol %0d is past the %0d transmitted symbols of the file",
         tag,
         last + hi,
         mon_tx_count
         ));
    return;
  end
  mon_read_scale();
  mon_rebuild(first, count);

  // find the polarization and delay of each output on 256 symbols
  for (int p = 0; p < 2; p++) begin
    best = -1.0;
    for (int q = 0; q < 2; q++)
    for (int d = lo; d <= hi; d++) begin
      metric = mon_match(256, p, q, d);
      if (metric > best) begin
        best = metric;
        s.pol[p] = q;
        s.delay[p] = d;
      end
    end
  end

  // score each output against its match and against the other polarization
  for (int p = 0; p < 2; p++) begin
    s.snr[p]   = mon_snr_of(count, p, s.pol[p], s.delay[p], turns);
    s.turns[p] = turns;
    s.other[p] = mon_snr_of(count, p, 1 - s.pol[p], s.delay[p], turns);
  end
  s.ok = 1'b1;
  $display(
      "mon: %s, X %.2f dB on tx %0d, Y %.2f dB on tx %0d, symbols %0d to %0d (delay %0d %0d, quadrant changes %0d %0d, scale %0d)",
      tag, s.snr[0], s.pol[0], s.snr[1], s.pol[1], first, last, s.delay[0], s.delay[1], s.turns[0],
      s.turns[1], mon_scale);
endtask

// Tap events seen on the tap register and markers seen on csr_sb
longint mon_ep_steps[$];
bit [31:0] mon_reacq_hist = '0;
bit mon_hold_watch = 1'b0;
bit [ZR_TAPBUS_W-1:0] mon_start_taps;
longint mon_hold_checked = 0;
longint mon_hold_bad = 0;
longint mon_hold_first = -1;
longint mon_hold_last = -1;
longint mon_tap_moves = 0;
bit [ZR_TAPBUS_W-1:0] mon_taps_last;
int mon_ep_last = 0;

// Cycles from a reacquisition on csr_sb to the tap register, and from a
// singularity request to the write of the Y filters
localparam int MON_REACQ_LAT = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST;
localparam int MON_REINIT_RUN = 63;

always @(negedge clk) begin : mon_tap_monitor
  if (!rst_n) begin
    mon_reacq_hist = '0;
    mon_ep_last = 0;
  end else begin
    mon_reacq_hist = {mon_reacq_hist[30:0], dut.csr_sb[ZR_SB_VLD] && dut.csr_sb[ZR_SB_REACQ]};
    if (int'(dut.upd_taps_ep) != mon_ep_last) mon_ep_steps.push_back(now());
    mon_ep_last = int'(dut.upd_taps_ep);
    if (dut.upd_taps != mon_taps_last) mon_tap_moves++;
    mon_taps_last = dut.upd_taps;

    // a reacquisition on csr_sb shows on the tap register MON_REACQ_LAT cycles later
    if (mon_hold_watch && mon_reacq_hist[MON_REACQ_LAT]) begin
      mon_hold_checked++;
      if (mon_hold_first < 0) mon_hold_first = now();
      mon_hold_last = now();
      if (dut.upd_taps != mon_start_taps) begin
        mon_hold_bad++;
        if (mon_hold_bad <= 3)
          fail($sformatf(
               "mon: cycle %0d, taps differ from the start set %0d cycles after a reacquisition beat",
               now(),
               MON_REACQ_LAT
               ));
      end
    end
  end
end

// Start set of the tap register when no preload was committed
function automatic bit [ZR_TAPBUS_W-1:0] mon_spike_set(int spike);
  bit [ZR_TAPBUS_W-1:0] taps = '0;
  int c;
  for (int f = 0; f < ZR_NFILT; f += 3) begin
    c = f * ZR_NTAPS + 10;
    taps[32*c+:16] = 16'(tap_store(spike, int'(ZR_TAP_BW[4*c+:4]), int'(ZR_TAP_D[4*c+:4])));
  end
  return taps;
endfunction

// Epoch steps seen in cycles first to last
function automatic int mon_ep_steps_in(longint first, longint last);
  int count = 0;
  foreach (mon_ep_steps[i]) if (mon_ep_steps[i] >= first && mon_ep_steps[i] <= last) count++;
  return count;
endfunction

// Read a 64-bit event counter, low word first
task automatic mon_read_cnt64(input bit [11:0] lo_addr, output longint value);
  longint lo_cycle;
  mon_read_cnt64_at(lo_addr, value, lo_cycle);
endtask

// The same, with the cycle in which the low-word read returned
task automatic mon_read_cnt64_at(input bit [11:0] lo_addr, output longint value,
                                 output longint lo_cycle);
  bit [31:0] lo;
  bit [31:0] hi;
  host.read(lo_addr, lo);
  lo_cycle = now();
  host.read(lo_addr + 12'h4, hi);
  value = longint'({hi, lo});
endtask

// Wait for irq from a low level, with only the given sources enabled
task automatic mon_wait_irq(input bit [31:0] sources, input int limit, input string what,
                            output longint rise);
  int waited = 0;
  host.write(12'(ZR_INT_ENABLE), sources);
  host.write(12'(ZR_INT_STATUS), sources);
  rise = -1;
  @(negedge clk);
  while (waited < limit) begin
    @(negedge clk);
    waited++;
    if (irq) begin
      rise = now();
      break;
    end
    if (waited % 1000 == 0)
      $display(
          "mon: waiting for %s, cycle %0d, %0d FEC beats, %0d lockstep cycles",
          what,
          now(),
          sink_beats,
          lock_cycles
      );
  end
  if (rise < 0) fail($sformatf("mon: no interrupt for %s within %0d cycles", what, limit));
endtask

// Run with progress lines, keeping the rebuild scale current
task automatic mon_run(int cycles, string tag);
  for (int done = 0; done < cycles; done += 1000) begin
    run((cycles - done < 1000) ? cycles - done : 1000);
    $display("%s: cycle %0d, %0d FEC beats, %0d lockstep cycles", tag, now(), sink_beats,
             lock_cycles);
  end
endtask

// Both outputs on one polarization, found and split by the Y reinit
localparam real MON_SING_FLOOR = 14.0;

task automatic mon_sing_common(string tag, output longint request);
  mon_score_t s;
  longint count;
  longint rise;
  bit [31:0] data;

  mon_load_tx();
  lock_start();
  mon_capture_start();

  // the hold-off after reset keeps the monitor quiet for 4096 beats
  mon_run(3800, tag);
  mon_score($sformatf("%s before the reinit", tag), 4096, s);
  if (s.ok && s.pol[0] != s.pol[1])
    fail($sformatf("%s: the channel did not drive both outputs onto one polarization", tag));
  else if (s.ok)
    $display(
        "%s: both outputs carry transmitted polarization %0d before the reinit", tag, s.pol[0]
    );

  // the singularity request raises SING two cycles ahead of irq
  mon_wait_irq(ZR_INT_SING, 4000, "the singularity", rise);
  request = rise - 2;
  if (rise < 0) return;
  $display("%s: singularity request at cycle %0d", tag, request);
  mon_read_cnt64(12'(ZR_CNT_SING_LO), count);
  if (count != 1) fail($sformatf("%s: CNT_SING %0d after the first request", tag, count));
  host.check(12'(ZR_STATUS), ZR_STATUS_SING_HOLD, ZR_STATUS_SING_HOLD,
             "STATUS.SING_HOLD after the request");

  // the Y filters are written MON_REINIT_RUN + 1 cycles after the request, with an epoch step
  run(int'(request + MON_REINIT_RUN + 11 - now()));
  if (mon_ep_steps_in(
          request, request + MON_REINIT_RUN + 10
      ) != 1 || mon_ep_steps_in(
          request + MON_REINIT_RUN + 1, request + MON_REINIT_RUN + 1
      ) != 1)
    fail($sformatf(
         "%s: %0d epoch steps after the request, none at cycle %0d",
         tag,
         mon_ep_steps_in(
             request, request + MON_REINIT_RUN + 10
         ),
         request + MON_REINIT_RUN + 1
         ));
  else $display("%s: Y filters written at cycle %0d", tag, request + MON_REINIT_RUN + 1);
  host.read(12'(ZR_STATUS), data);
  if ((data & ZR_STATUS_RDE) != 0)
    fail($sformatf("%s: the ladder is in RDE after the reinit", tag));
endtask

task automatic test_lock_sing();
  mon_score_t s;
  longint request;
  mon_sing_common("lock-sing", request);
  mon_run(run_cycles, "lock-sing");
  mon_score("lock-sing after the reinit", 4096, s);
  if (!s.ok) return;
  if (s.pol[0] == s.pol[1])
    fail($sformatf("lock-sing: both outputs still carry polarization %0d", s.pol[0]));
  if (s.snr[0] < MON_SING_FLOOR || s.snr[1] < MON_SING_FLOOR)
    fail($sformatf(
         "lock-sing: SNR %.2f / %.2f dB, below %.1f dB", s.snr[0], s.snr[1], MON_SING_FLOOR));
  else
    $display(
        "lock-sing: X on polarization %0d and Y on %0d, both above %.1f dB",
        s.pol[0],
        s.pol[1],
        MON_SING_FLOOR
    );
endtask

// After a reinit on 20 km, Y starts from the dispersion compensation of X.
// The reinit restarts the ladder for both outputs, so at the end of the CMA
// period Y is compared with X in the same window. With the compensation
// inverted Y would see about 680 ps/nm and stay near 0 dB.
localparam real MON_SING_CD_FLOOR = 10.0;
localparam real MON_SING_CD_MARGIN = 1.5;

task automatic test_lock_sing_cd();
  mon_score_t s;
  longint request;
  mon_sing_common("lock-sing-cd", request);
  if (request < 0) return;

  // score the last 2048 symbols of the first CMA period after the write,
  // which leave the FEC port 18 cycles after zr_mimo
  run(
      int'(request + MON_REINIT_RUN + 1 + ZR_RST_CMA_BEATS + ZR_LAT_FOE + ZR_LAT_CPR + ZR_LAT_DMAP - 2 - now()));
  mon_score("lock-sing-cd one CMA period after the reinit", 2048, s);
  if (!s.ok) return;
  if (s.pol[0] == s.pol[1])
    fail($sformatf("lock-sing-cd: both outputs carry polarization %0d", s.pol[0]));
  if (s.snr[1] < MON_SING_CD_FLOOR || s.snr[1] < s.snr[0] - MON_SING_CD_MARGIN)
    fail($sformatf(
         "lock-sing-cd: Y at %.2f dB and X at %.2f dB one CMA period after the reinit",
         s.snr[1],
         s.snr[0]
         ));
  else
    $display("lock-sing-cd: Y at %.2f dB after one CMA period, X at %.2f dB", s.snr[1], s.snr[0]);

  // both outputs then reach their steady state
  mon_run(run_cycles, "lock-sing-cd");
  mon_score("lock-sing-cd at the end", 4096, s);
  if (!s.ok) return;
  if (s.pol[0] == s.pol[1] || s.snr[0] < MON_SING_FLOOR || s.snr[1] < MON_SING_FLOOR)
    fail($sformatf(
         "lock-sing-cd: X %.2f dB on %0d and Y %.2f dB on %0d at the end, floor %.1f dB",
         s.snr[0],
         s.pol[0],
         s.snr[1],
         s.pol[1],
         MON_SING_FLOOR
         ));
endtask

// Loss of signal much longer than the CMA period, then the light returns
localparam int MON_LOS_LONG = 3 * ZR_RST_CMA_BEATS;
localparam real MON_LOS_RETURN_DB = 0.5;

task automatic test_lock_los_long();
  mon_score_t pre_loss;
  mon_score_t post_loss;
  longint los_before;
  longint reacq_before;
  longint value;
  longint lost;
  longint rise;
  longint back;
  longint moves;
  bit [31:0] status;
  bit [31:0] freq;
  int reads_bad;

  mon_load_tx();
  lock_start();
  mon_capture_start();
  mon_run(run_cycles, "lock-los-long");
  mon_score("lock-los-long before the loss", 4096, pre_loss);
  mon_read_cnt64(12'(ZR_CNT_LOS_LO), los_before);
  mon_read_cnt64(12'(ZR_CNT_REACQ_LO), reacq_before);

  // take the light away and watch the tap register in every cycle
  mon_start_taps = mon_spike_set(ZR_RST_SPIKE);
  mon_hold_checked = 0;
  mon_hold_bad = 0;
  mon_hold_first = -1;
  mon_hold_watch = 1'b1;
  tb_chan_set_los(1);
  lost = now();
  $display("lock-los-long: input lost at cycle %0d for %0d beats", lost, MON_LOS_LONG);
  mon_wait_irq(ZR_INT_LOS, ZR_RST_MON_LOS_ON + 100, "loss of signal", rise);
  if (rise >= 0) begin
    $display("lock-los-long: LOS interrupt %0d cycles after the loss", rise - lost);
    if (rise - lost < ZR_RST_MON_LOS_ON || rise - lost > ZR_RST_MON_LOS_ON + ZR_LAT_FE + 4)
      fail($sformatf("lock-los-long: loss of signal declared %0d cycles after the loss", rise - lost
           ));
  end

  // hold: ladder in CMA, FOE cleared, status showing the loss
  reads_bad = 0;
  while (now() < lost + MON_LOS_LONG) begin
    run(500);
    host.read(12'(ZR_STATUS), status);
    host.read(12'(ZR_FOE_FREQ), freq);
    if ((status & ZR_STATUS_LOS) == 0 || (status & ZR_STATUS_RDE) != 0 || freq != 0) reads_bad++;
    if (((now() - lost) / 500) % 4 == 0)
      $display(
          "lock-los-long: cycle %0d without input, STATUS 0x%08h, FOE_FREQ %0d, %0d held cycles checked",
          now(),
          status,
          freq,
          mon_hold_checked
      );
  end
  if (reads_bad != 0)
    fail($sformatf(
         "lock-los-long: %0d reads during the loss without LOS, with RDE or with FOE_FREQ set",
         reads_bad
         ));

  // bring the light back and wait for the release
  tb_chan_set_los(0);
  back = now();
  $display("lock-los-long: input back at cycle %0d", back);
  mon_wait_irq(ZR_INT_LOS_END, ZR_RST_MON_LOS_OFF + 100, "the end of the loss", rise);
  if (rise >= 0)
    $display("lock-los-long: LOS_END interrupt %0d cycles after the return", rise - back);
  moves = mon_tap_moves;
  run(40);
  mon_hold_watch = 1'b0;
  $display(
      "lock-los-long: taps checked against the start set in %0d cycles (%0d to %0d), %0d differed",
      mon_hold_checked, mon_hold_first, mon_hold_last, mon_hold_bad);
  if (mon_hold_checked < MON_LOS_LONG - ZR_RST_MON_LOS_ON)
    fail($sformatf("lock-los-long: the hold covered only %0d cycles", mon_hold_checked));
  if (mon_tap_moves == moves) fail("lock-los-long: the taps do not move after the release");
  mon_read_cnt64(12'(ZR_CNT_LOS_LO), value);
  if (value != los_before + 1)
    fail($sformatf("lock-los-long: CNT_LOS went from %0d to %0d", los_before, value));
  mon_read_cnt64(12'(ZR_CNT_REACQ_LO), value);
  if (value != reacq_before + 1)
    fail($sformatf("lock-los-long: CNT_REACQ went from %0d to %0d", reacq_before, value));

  // the output comes back to its SNR before the loss
  mon_run(run_cycles, "lock-los-long");
  mon_score("lock-los-long after the return", 4096, post_loss);
  if (!pre_loss.ok || !post_loss.ok) return;
  if (post_loss.pol[0] == post_loss.pol[1])
    fail("lock-los-long: both outputs on one polarization after the return");
  for (int p = 0; p < 2; p++)
    if (post_loss.snr[p] < pre_loss.snr[p] - MON_LOS_RETURN_DB)
      fail($sformatf(
           "lock-los-long: output %0d at %.2f dB after the return, %.2f dB before",
           p,
           post_loss.snr[p],
           pre_loss.snr[p]
           ));
  $display("lock-los-long: SNR %.2f / %.2f dB before, %.2f / %.2f dB after", pre_loss.snr[0],
           pre_loss.snr[1], post_loss.snr[0], post_loss.snr[1]);
endtask

// A loss shorter than the beat threshold changes nothing
localparam int MON_LOS_SHORT = ZR_RST_MON_LOS_ON - 56;

task automatic test_lock_los_short();
  longint los_before;
  longint reacq_before;
  longint value;
  longint reacqs;
  longint moves;
  longint moves_ref;
  longint lost;
  int steps;
  bit [31:0] status;
  mon_score_t s;

  mon_load_tx();
  lock_start();
  mon_capture_start();
  mon_run(run_cycles, "lock-los-short");
  mon_score("lock-los-short before the loss", 4096, s);
  mon_read_cnt64(12'(ZR_CNT_LOS_LO), los_before);
  mon_read_cnt64(12'(ZR_CNT_REACQ_LO), reacq_before);
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  host.write(12'(ZR_INT_ENABLE), ZR_INT_LOS | ZR_INT_LOS_END);

  // count the cycles in which the taps move with the light on
  moves = mon_tap_moves;
  run(MON_LOS_SHORT);
  moves_ref = mon_tap_moves - moves;

  // drop the light for fewer beats than MON_LOS_BEATS.ON
  reacqs = reacq_count;
  steps = mon_ep_steps.size();
  tb_chan_set_los(1);
  lost = now();
  $display("lock-los-short: input lost at cycle %0d for %0d beats", lost, MON_LOS_SHORT);
  for (int i = 0; i < MON_LOS_SHORT; i++) begin
    @(negedge clk);
    if (irq) begin
      fail($sformatf("lock-los-short: interrupt at cycle %0d during a short loss", now()));
      break;
    end
  end
  run(int'(lost + MON_LOS_SHORT - now()));
  tb_chan_set_los(0);
  $display("lock-los-short: input back at cycle %0d", now());

  // the taps go on adapting from where they were, with no tap event
  run(ZR_LAT_TOTAL);
  moves = mon_tap_moves;
  run(MON_LOS_SHORT);
  $display("lock-los-short: taps moved in %0d of %0d cycles after the loss, %0d before it",
           mon_tap_moves - moves, MON_LOS_SHORT, moves_ref);
  if (2 * (mon_tap_moves - moves) < moves_ref)
    fail($sformatf(
         "lock-los-short: taps moved in %0d cycles after the loss, %0d before it",
         mon_tap_moves - moves,
         moves_ref
         ));
  mon_run(1000, "lock-los-short");

  // nothing was declared, counted or restarted
  host.read(12'(ZR_STATUS), status);
  if ((status & ZR_STATUS_LOS) != 0) fail("lock-los-short: STATUS.LOS set");
  host.check(12'(ZR_INT_STATUS), 0, ZR_INT_LOS | ZR_INT_LOS_END, "INT_STATUS after a short loss");
  if (reacq_count != reacqs) fail("lock-los-short: a reacquisition marker on csr_sb");
  if (mon_ep_steps.size() != steps)
    fail($sformatf("lock-los-short: %0d tap events", mon_ep_steps.size() - steps));
  mon_read_cnt64(12'(ZR_CNT_LOS_LO), value);
  if (value != los_before)
    fail($sformatf("lock-los-short: CNT_LOS went from %0d to %0d", los_before, value));
  mon_read_cnt64(12'(ZR_CNT_REACQ_LO), value);
  if (value != reacq_before)
    fail($sformatf("lock-los-short: CNT_REACQ went from %0d to %0d", reacq_before, value));
  mon_run(run_cycles / 2, "lock-los-short");
  mon_score("lock-los-short after the loss", 4096, s);
endtask

// A preload commit or a reacquisition while the Y reinit runs

bit mon_pre_watch = 1'b0;
longint mon_pre_cycle = -1;
bit mon_pre_exact = 1'b0;

always @(negedge clk) begin : mon_preload_monitor
  if (mon_pre_watch && rst_n && dut.upd_taps_pre) begin
    mon_pre_cycle = now();
    mon_pre_exact = dut.upd_taps == preload_taps;
    mon_pre_watch = 1'b0;
  end
end

task automatic mon_reinit_event(bit pre);
  string tag = pre ? "lock-reinit-pre" : "lock-reinit-reacq";
  longint rise;
  longint request;
  longint event_cycle;
  longint reacqs;
  int steps;

  mon_load_tx();
  lock_start();
  mon_capture_start();
  if (pre) write_preload(20000);
  mon_wait_irq(ZR_INT_SING, 6000, "the singularity", rise);
  if (rise < 0) return;
  request = rise - 2;

  // land the event while the reinit engine runs
  if (pre) begin
    mon_pre_watch = 1'b1;
    mon_pre_cycle = -1;
    host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_PRE | ZR_CMT_CTRL_NEXT, 1'b0, 4'hf,
               0);
  end else begin
    reacqs = reacq_count;
    host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  end
  run(int'(request + MON_REINIT_RUN + 40 - now()));
  if (pre) begin
    event_cycle = mon_pre_cycle;
    if (mon_pre_cycle < 0) fail($sformatf("%s: the preload never reached the tap register", tag));
    else if (!mon_pre_exact) fail($sformatf("%s: the tap register differs from the preload", tag));
  end else begin
    event_cycle = (reacq_count == reacqs + 1) ? reacq_cycle + MON_REACQ_LAT : -1;
    if (event_cycle < 0) fail($sformatf("%s: no reacquisition marker", tag));
  end
  $display(
      "%s: request at cycle %0d, event on the tap register at cycle %0d (%0d cycles into the run)",
      tag, request, event_cycle, event_cycle - request);
  if (event_cycle >= 0 && (event_cycle <= request || event_cycle > request + MON_REINIT_RUN))
    fail($sformatf("%s: the event did not land while the reinit ran", tag));
  steps = mon_ep_steps_in(request, request + MON_REINIT_RUN + 40);
  if (steps != 1)
    fail($sformatf("%s: %0d epoch steps while the reinit ran, only the event expected", tag, steps
         ));

  // the start set is the preload or the spike set, intact
  mon_start_taps = pre ? preload_taps : mon_spike_set(ZR_RST_SPIKE);
  mon_hold_checked = 0;
  mon_hold_bad = 0;
  mon_hold_first = -1;
  mon_hold_watch = 1'b1;
  host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  run(30);
  mon_hold_watch = 1'b0;
  if (mon_hold_checked != 1 || mon_hold_bad != 0)
    fail($sformatf("%s: a host reacquisition did not load the intact start set", tag));
  else $display("%s: a host reacquisition loads the intact start set", tag);
  mon_run(run_cycles, tag);
endtask

task automatic test_lock_reinit_pre();
  mon_reinit_event(1'b1);
endtask

task automatic test_lock_reinit_reacq();
  mon_reinit_event(1'b0);
endtask

// LLRs of the FEC port against the chapter's demapper applied to cpr_*
int mon_llr_scale_check = -1;
longint mon_llr_checked = 0;
longint mon_llr_bad = 0;
typedef struct {
  longint due;
  bit [L*4-1:0] hard[2];
  bit [L*24-1:0] llr[2];
} mon_llr_exp_t;
mon_llr_exp_t mon_llr_exp[$];

function automatic int mon_llr_of(longint lam, int scale);
  longint v = (lam * scale + 1024) >>> 11;
  return (v > 31) ? 31 : (v < -31) ? -31 : int'(v);
endfunction

always @(negedge clk) begin : mon_llr_monitor
  mon_llr_exp_t e;
  int x;
  longint lam_sign;
  longint lam_amp;
  if (!rst_n) mon_llr_exp.delete();
  else begin
    if (mon_llr_exp.size() != 0 && mon_llr_exp[0].due == now()) begin
      e = mon_llr_exp.pop_front();
      mon_llr_checked++;
      if (fec_x_hard != e.hard[0] || fec_y_hard != e.hard[1] || fec_x_llr != e.llr[0] ||
          fec_y_llr != e.llr[1]) begin
        mon_llr_bad++;
        if (mon_llr_bad <= 3)
          fail($sformatf(
               "mon: FEC beat at cycle %0d does not carry the LLRs of scale %0d",
               now(),
               mon_llr_scale_check
               ));
      end
    end
    if (mon_llr_scale_check >= 0 && dut.cpr_sb[ZR_SB_VLD]) begin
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
        lam_sign = (x > 256) ? 8 * x - 1024 : (x < -256) ? 8 * x + 1024 : 4 * x;
        lam_amp = 4 * ((x < 0) ? -x : x) - 1024;
        e.hard[p][4*j+2*a] = x < 0;
        e.hard[p][4*j+2*a+1] = x > -256 && x < 256;
        e.llr[p][24*j+12*a+:6] = 6'(mon_llr_of(lam_sign, mon_llr_scale_check));
        e.llr[p][24*j+12*a+6+:6] = 6'(mon_llr_of(lam_amp, mon_llr_scale_check));
      end
      mon_llr_exp.push_back(e);
    end
  end
end

// Check the FEC LLRs of some beats against a known scale
task automatic mon_llr_window(int scale, int beats, string what);
  longint checked = mon_llr_checked;
  longint bad = mon_llr_bad;
  mon_llr_scale_check = scale;
  run(beats);
  mon_llr_scale_check = -1;
  run(ZR_LAT_DMAP + 1);
  $display("mon: %s, %0d FEC beats checked at scale %0d, %0d differed", what,
           mon_llr_checked - checked, scale, mon_llr_bad - bad);
  if (mon_llr_checked - checked < beats - 1)
    fail($sformatf("mon: %s, too few beats checked", what));
endtask

// The LLR scale that the chapter's formula gives for both outputs at an SNR
function automatic int mon_scale_formula(real snr_db, int gain);
  int snr = int'(64.0 * 10.0 ** (snr_db / 10.0));
  int value = (gain * 2 * snr + (1 << 14)) >>> 15;
  return (value > 255) ? 255 : value;
endfunction

// Read one consistent set of SNR readouts and the scale
task automatic mon_read_estimate(output int snr_x, output int snr_y, output int scale);
  bit [31:0] seq;
  bit [31:0] seq_after;
  bit [31:0] data;
  for (int tries = 0; tries < 4; tries++) begin
    host.read(12'(ZR_MON_SNR_SEQ), seq);
    host.read(12'(ZR_MON_SNR_X), data);
    snr_x = int'(data);
    host.read(12'(ZR_MON_SNR_Y), data);
    snr_y = int'(data);
    run(2);
    host.read(12'(ZR_MON_LLR_SCALE), data);
    scale = int'(data);
    host.read(12'(ZR_MON_SNR_SEQ), seq_after);
    if (seq == seq_after) return;
  end
  fail("mon: the estimates changed during every read");
endtask

// The estimated scale at one AWGN point, checked against the formula
localparam real MON_LLR_BAND_DB = 1.5;

task automatic mon_llr_point(string name, real snr_db, output int scale);
  int snr_x;
  int snr_y;
  int want;
  int lo;
  int hi;
  longint rise;
  mon_score_t s;
  mon_capture_start();
  mon_run(run_cycles, "lock-llr");
  mon_score($sformatf("lock-llr %s", name), 4096, s);
  mon_wait_irq(ZR_INT_SNR, 1000, "an SNR estimate", rise);
  mon_read_estimate(snr_x, snr_y, scale);
  want = mon_scale_formula(snr_db, ZR_RST_MON_LLR_GAIN);
  lo   = mon_scale_formula(snr_db - MON_LLR_BAND_DB, ZR_RST_MON_LLR_GAIN);
  hi   = mon_scale_formula(snr_db + MON_LLR_BAND_DB, ZR_RST_MON_LLR_GAIN);
  $display(
      "lock-llr: %s, MON_SNR %.2f / %.2f dB, MON_LLR_SCALE %0d, formula at %.0f dB %0d (band %0d to %0d)",
      name, 10.0 * $log10(real'(snr_x) / 64.0), 10.0 * $log10(real'(snr_y) / 64.0), scale, snr_db,
      want, lo, hi);
  if (scale != ((ZR_RST_MON_LLR_GAIN * (snr_x + snr_y) + (1 << 14)) >>> 15))
    fail($sformatf("lock-llr: %s, MON_LLR_SCALE %0d does not follow MON_SNR_X and _Y", name, scale
         ));
  if (scale < lo || scale > hi)
    fail($sformatf("lock-llr: %s, MON_LLR_SCALE %0d outside %0d to %0d", name, scale, lo, hi));

  // the FEC port uses the estimate while no new one arrives
  mon_llr_window(scale, 100, $sformatf("%s estimated scale", name));
endtask

task automatic test_lock_llr();
  int scale_18;
  int scale_12;
  string name;

  // 18 dB first, then the block again on 12 dB
  mon_load_tx();
  lock_start();
  mon_llr_point(chan_name, 18.0, scale_18);
  if (!$value$plusargs("chan2=%s", name)) begin
    fail("lock-llr: no +chan2");
    return;
  end
  if (tb_chan_open(chan_lib, chan_set, name, "", L) != 0) begin
    fail($sformatf("lock-llr: channel %s could not be opened", name));
    return;
  end
  $display("lock-llr: channel %s", name);
  mon_load_tx("tx_file2");
  lock_start();
  mon_llr_point(name, 12.0, scale_12);
  if (scale_18 <= scale_12)
    fail($sformatf("lock-llr: scale %0d at 18 dB is not above %0d at 12 dB", scale_18, scale_12));

  // the override replaces the estimate from its commit on
  host.write(12'(ZR_DMAP_CTRL), 32'd100);
  arm_next_and_wait("LLR override");
  mon_llr_window(100, 200, "override LLR_SCALE 100");
  host.write(12'(ZR_DMAP_CTRL), ZR_DMAP_CTRL_LLR_AUTO_MASK | 32'd100);
  arm_next_and_wait("LLR estimate again");
  mon_llr_point(name, 12.0, scale_12);
endtask

// Registers of the monitor, refusals, counter latches and interrupts
function automatic bit mon_new_register(int addr);
  return addr == ZR_DMAP_CTRL || (addr >= ZR_MON_CTRL && addr <= ZR_MON_LLR) ||
      (addr >= ZR_MON_SNR_X && addr <= ZR_CNT_SING_HI);
endfunction

task automatic mon_check_irq_source(bit [31:0] source, int limit, string what);
  longint rise;
  bit [31:0] data;
  mon_wait_irq(source, limit, what, rise);
  if (rise < 0) return;
  host.read(12'(ZR_INT_STATUS), data);
  if ((data & source) == 0) fail($sformatf("apb-mon: irq for %s without its INT_STATUS bit", what));
  host.write(12'(ZR_INT_STATUS), source);
  host.write(12'(ZR_INT_ENABLE), 0);
  run(2);
  if (irq) fail($sformatf("apb-mon: irq stays high after %s was cleared and disabled", what));
  $display("apb-mon: %s raised irq at cycle %0d", what, rise);
endtask

task automatic test_apb_mon();
  int count;
  int addr;
  int reg_access;
  bit [31:0] data;
  bit [31:0] old_value;
  bit [31:0] value;
  bit [31:0] expected;
  bit [3:0] strb;
  longint first;
  longint second;
  longint cycle_first;
  longint cycle_second;
  longint value64;
  longint symbol;
  bit [31:0] seq;
  bit [31:0] seq_after;
  int snr_x;
  int snr_y;
  int scale;
  bit [11:0] unmapped[$] = '{12'h1B8, 12'h1BC, 12'h254, 12'h258, 12'h25C, 12'h280, 12'h2FC};

  lock_start();

  // reset values of the new registers, read before anything can change them
  count = tb_reg_count(L);
  for (int i = 0; i < count; i++) begin
    addr = tb_reg_addr(i);
    if (!mon_new_register(addr) && addr != ZR_STATUS) continue;
    host.read(12'(addr), data);
    if ((data & ~tb_reg_bits(i)) != 0)
      fail($sformatf("apb-mon: %s reads 0x%08h with unimplemented bits set", tb_reg_name(i), data));
    if ((tb_reg_flags(i) & ZR_FLAG_LIVE) != 0)
      $display("apb-mon: %s reads 0x%08h (live)", tb_reg_name(i), data);
    else if (data != tb_reg_reset(i))
      fail($sformatf(
           "apb-mon: %s resets to 0x%08h, expected 0x%08h", tb_reg_name(i), data, tb_reg_reset(i)));
  end
  $display("apb-mon: reset values checked");

  // access types with random strobes
  for (int i = 0; i < count; i++) begin
    addr = tb_reg_addr(i);
    if (!mon_new_register(addr)) continue;
    reg_access = tb_reg_access(i);
    value = $urandom;
    strb = 4'($urandom_range(15, 1));
    host.read(12'(addr), old_value);
    if (reg_access == ZR_ACC_RW) begin
      host.write(12'(addr), value, 1'b0, strb);
      expected = ((old_value & ~strb_mask(strb)) | (value & strb_mask(strb))) & tb_reg_bits(i);
      host.check(12'(addr), expected, 32'hffffffff, $sformatf("%s after a write", tb_reg_name(i)));
      host.write(12'(addr), old_value);
      host.check(12'(addr), old_value, 32'hffffffff, $sformatf("%s restored", tb_reg_name(i)));
    end else if (reg_access == ZR_ACC_RO) begin
      host.write(12'(addr), value, 1'b1, strb);
    end else fail($sformatf("apb-mon: %s has an unexpected access type", tb_reg_name(i)));
  end
  foreach (unmapped[i]) begin
    host.read(unmapped[i], data, 1'b1);
    host.write(unmapped[i], 32'hffffffff, 1'b1);
  end
  $display("apb-mon: access types and unmapped words checked");

  // shadowed monitor settings are refused while a commit is armed
  arm_commit(40, 0, 1'b0, 1'b0, symbol);
  for (int i = 0; i < count; i++) begin
    addr = tb_reg_addr(i);
    if (mon_new_register(addr) && tb_reg_access(i) == ZR_ACC_RW) host.write(12'(addr), 32'h0, 1'b1);
  end
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL);
  expect_status(0, ZR_STATUS_LOCKED, "after the cancel");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // the symbol counter grows by L per cycle, its high word latched by the low read
  mon_read_cnt64_at(12'(ZR_CNT_SYM_LO), first, cycle_first);
  run(100);
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  mon_read_cnt64_at(12'(ZR_CNT_SYM_LO), second, cycle_second);
  if (second - first != longint'(L) * (cycle_second - cycle_first))
    fail($sformatf(
         "apb-mon: CNT_SYM went from %0d to %0d in %0d cycles", first, second, cycle_second - cycle_first
         ));
  host.read(12'(ZR_CNT_SYM_LO), data);
  host.read(12'(ZR_CNT_LOS_LO), data);
  host.read(12'(ZR_CNT_SYM_HI), data);
  if (data != 32'(second >> 32)) fail("apb-mon: CNT_SYM_HI not latched by its own low read");
  $display("apb-mon: CNT_SYM %0d after %0d cycles, untouched by CNT_CLR", second, now());

  // every interrupt source of the monitor
  mon_check_irq_source(ZR_INT_SNR, 600, "SNR");
  mon_check_irq_source(ZR_INT_LOCK, 6000, "LOCK");
  mon_check_irq_source(ZR_INT_SING, 6000, "SING");
  host.write(12'(ZR_INT_STATUS), ZR_INT_UNLOCK);
  tb_chan_set_los(1);
  mon_check_irq_source(ZR_INT_LOS, ZR_RST_MON_LOS_ON + 100, "LOS");

  // the reacquisition beats reach zr_mon through the pipeline and clear every lock
  run(ZR_LAT_TOTAL + 20);
  expect_status(ZR_STATUS_LOS,
                ZR_STATUS_LOS | ZR_STATUS_EQ_LOCK | ZR_STATUS_CAR_LOCK | ZR_STATUS_TIM_LOCK,
                "during the loss");
  host.check(12'(ZR_INT_STATUS), ZR_INT_UNLOCK, ZR_INT_UNLOCK,
             "UNLOCK after the loss restarted the blocks");
  host.write(12'(ZR_CMD), ZR_CMD_REACQ);
  run(100);
  tb_chan_set_los(0);
  mon_check_irq_source(ZR_INT_LOS_END, ZR_RST_MON_LOS_OFF + 100, "LOS_END");
  mon_read_cnt64(12'(ZR_CNT_LOS_LO), value64);
  if (value64 != 1) fail($sformatf("apb-mon: CNT_LOS %0d after one loss", value64));
  mon_read_cnt64(12'(ZR_CNT_REACQ_LO), value64);
  if (value64 != 1)
    fail($sformatf("apb-mon: CNT_REACQ %0d after one loss with a host REACQ inside it", value64));
  mon_read_cnt64(12'(ZR_CNT_SING_LO), value64);
  if (value64 != 1) fail($sformatf("apb-mon: CNT_SING %0d after one singularity", value64));

  // committed monitor settings: 64-beat blocks and half the LLR gain
  host.write(12'(ZR_MON_CTRL), ZR_MON_CTRL_RESET & ~ZR_MON_CTRL_BLK_MASK | 32'd6);
  host.write(12'(ZR_MON_LLR), 32'd64);
  arm_next_and_wait("monitor settings");
  run(200);
  host.read(12'(ZR_MON_SNR_SEQ), seq);
  run(640);
  host.read(12'(ZR_MON_SNR_SEQ), seq_after);
  $display("apb-mon: %0d estimates in 640 cycles with 64-beat blocks",
           (seq_after - seq) & 16'hffff);
  if (((seq_after - seq) & 16'hffff) < 9 || ((seq_after - seq) & 16'hffff) > 11)
    fail("apb-mon: MON_CTRL.BLK = 6 does not give an estimate every 64 beats");
  mon_read_estimate(snr_x, snr_y, scale);
  if (scale != ((64 * (snr_x + snr_y) + (1 << 14)) >>> 15))
    fail($sformatf("apb-mon: MON_LLR_SCALE %0d with GAIN 64 and SNR %0d / %0d", scale, snr_x, snr_y
         ));
endtask

// Dispatch the monitor tests
task automatic run_mon_test(string name);
  case (name)
    "lock-sing": test_lock_sing();
    "lock-sing-cd": test_lock_sing_cd();
    "lock-los-long": test_lock_los_long();
    "lock-los-short": test_lock_los_short();
    "lock-reinit-pre": test_lock_reinit_pre();
    "lock-reinit-reacq": test_lock_reinit_reacq();
    "lock-llr": test_lock_llr();
    "apb-mon": test_apb_mon();
    default: begin
      $display("TEST FAIL: no monitor test named %s", name);
      $finish;
    end
  endcase
endtask
