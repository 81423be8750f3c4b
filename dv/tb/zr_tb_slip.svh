// Cycle slips at the top level, included in zr_tb_top

localparam int SLIP_LEAD = 200;
localparam int SLIP_THR_NONE = 255;

// The scout takes a slip only when SLIP_IDX moves no other time within this
// many cycles on either side, so that CNT_SLIP moved for that slip alone
localparam int SLIP_QUIET = 40;

// The scout looks for slips only after the carrier had time to settle
localparam int SLIP_FROM = 2000;

// Beats that the channel makes while apply_reset holds the block in reset,
// when a test starts with lock_start at time 0
localparam int SLIP_RESET_BEATS = 4;

// The scout reads the model's registers only once PREADY is high
localparam int SLIP_APB_FROM = 8;

// Allow for the phase noise of the slip channel, eight times the linewidth of conv
localparam real SLIP_MARGIN_DB = 3.0;

// Groups of one polarization between two steps that count two slips
localparam int SLIP_HOLD = 64;

// Slips on cpr_*, one entry per beat
bit slip_watch = 1'b0;
longint slip_cpr_beats = 0;
longint slip_seen_cycle[$];
longint slip_seen_beat[$];
int slip_seen_count[$];
longint slip_seen_index[$];

always @(negedge clk) begin : slip_monitor
  if (!rst_n) slip_cpr_beats = 0;
  else if (dut.cpr_sb[ZR_SB_VLD]) begin
    if (slip_watch && dut.cpr_slip_cnt != 0) begin
      slip_seen_cycle.push_back(now());
      slip_seen_beat.push_back(slip_cpr_beats);
      slip_seen_count.push_back(int'(dut.cpr_slip_cnt));
      slip_seen_index.push_back(longint'(dut.cpr_slip_idx));
    end
    slip_cpr_beats++;
  end
end

function automatic void slip_watch_clear();
  slip_seen_cycle.delete();
  slip_seen_beat.delete();
  slip_seen_count.delete();
  slip_seen_index.delete();
endfunction

// Read the 64-bit slip index, low word first
task automatic read_slip_idx(output longint index);
  bit [31:0] lo;
  bit [31:0] hi;
  host.read(12'(ZR_SLIP_IDX_LO), lo);
  host.read(12'(ZR_SLIP_IDX_HI), hi);
  index = {hi, lo};
endtask

// ---------------------------------------------------------------------------
// Commit on the symbol of a cycle slip

// Fold the hard bits of the first FEC beats into one word, in the model
// pass and in the lockstep run, to show that both saw the same stimulus
localparam int SLIP_SUM_BEATS = 1000;
longint scout_sum = 0;
longint scout_sum_beats = 0;
longint fec_sum = 0;
longint fec_sum_beats = 0;

function automatic longint fec_fold(longint sum, bit [MAX_LANES*4-1:0] x_hard,
                                    bit [MAX_LANES*4-1:0] y_hard);
  for (int j = 0; j < L; j++)
  sum = sum * 31 + longint'(x_hard[4*j+:4]) * 16 + longint'(y_hard[4*j+:4]);
  return sum;
endfunction

always @(negedge clk) begin : fec_fold_monitor
  bit [MAX_LANES*4-1:0] x_hard;
  bit [MAX_LANES*4-1:0] y_hard;
  if (!rst_n) begin
    fec_sum = 0;
    fec_sum_beats = 0;
  end else if (fec_vld && fec_sum_beats < SLIP_SUM_BEATS) begin
    x_hard = '0;
    y_hard = '0;
    x_hard[L*4-1:0] = fec_x_hard;
    y_hard[L*4-1:0] = fec_y_hard;
    fec_sum = fec_fold(fec_sum, x_hard, y_hard);
    fec_sum_beats++;
  end
end

// SLIP_IDX and CNT_SLIP of the model alone, one entry per move of SLIP_IDX
longint scout_cycle[$];
longint scout_index[$];
longint scout_prev[$];
longint scout_count_cycle[$];
longint scout_count[$];

// Run the model alone from reset on the stimulus that lock_start gives the
// block, with its own synthesizer, and find the first counted slip that is
// alone. It runs in zero time before the block leaves reset, and the
// channel is opened afresh afterwards, so the lockstep run repeats it.
task automatic slip_scout_model(input int cycles, output longint slip, output longint prev_index,
                                output longint count_before, output longint slip_cycle);
  zr_syn_model scout_syn;
  bit [MAX_SMP_W-1:0] xi;
  bit [MAX_SMP_W-1:0] xq;
  bit [MAX_SMP_W-1:0] yi;
  bit [MAX_SMP_W-1:0] yq;
  real tx_pos;
  bit vld;
  bit [63:0] index;
  bit [MAX_LANES*4-1:0] x_hard;
  bit [MAX_LANES*24-1:0] x_llr;
  bit [MAX_LANES*4-1:0] y_hard;
  bit [MAX_LANES*24-1:0] y_llr;
  int phase;
  bit stb;
  bit irq_out;
  bit [TAPS_W-1:0] taps;
  int taps_ep;
  bit last_stb = 1'b0;
  int last_phase = 0;
  longint slip_idx = 0;
  longint cycle;
  longint candidate;
  longint after;
  int rdata;
  int n;
  int judged = 0;
  slip = -1;
  prev_index = 0;
  count_before = -1;
  slip_cycle = -1;
  scout_cycle.delete();
  scout_index.delete();
  scout_prev.delete();
  scout_count_cycle.delete();
  scout_count.delete();
  scout_sum = 0;
  scout_sum_beats = 0;
  if (!model_open || src_kind != SRC_CHAN) begin
    fail("slip scout: the model pass needs +lockstep and a channel");
    return;
  end
  if (now() != 0) begin
    fail("slip scout: the model pass must run before the block leaves reset");
    return;
  end
  scout_syn = new(syn_delay, syn_bits);
  tb_model_reset();

  // the beats of the reset cycles reach nothing
  for (int i = 0; i < SLIP_RESET_BEATS; i++)
    tb_chan_beat(real'(syn_start) / 256.0, L, xi, xq, yi, yq, tx_pos);

  // step the model as lock_advance does, reading SLIP_IDX_LO and CNT_SLIP in turn
  cycle = SLIP_RESET_BEATS + 1;
  while (cycle < longint'(cycles) && slip < 0) begin
    scout_syn.clock(cycle, last_stb, 8'(last_phase));
    tb_chan_beat(real'(longint'(syn_start) + longint'(syn_sign) * scout_syn.phase) / 256.0, L, xi,
                 xq, yi, yq, tx_pos);
    if (cycle >= SLIP_RESET_BEATS + SLIP_APB_FROM) begin
      if (cycle % 2 == 0) begin
        void'(tb_model_apb(0, int'(ZR_SLIP_IDX_LO), 0, 0, rdata));
        if (longint'(unsigned'(rdata)) != slip_idx) begin
          scout_cycle.push_back(cycle);
          scout_index.push_back(longint'(unsigned'(rdata)));
          scout_prev.push_back(slip_idx);
          slip_idx = longint'(unsigned'(rdata));
        end
      end else begin
        void'(tb_model_apb(0, int'(ZR_CNT_SLIP), 0, 0, rdata));
        scout_count_cycle.push_back(cycle);
        scout_count.push_back(longint'(unsigned'(rdata)));
      end
    end
    tb_model_step(xi, xq, yi, yq, vld, index, x_hard, x_llr, y_hard, y_llr, phase, stb, irq_out,
                  taps, taps_ep);
    last_stb   = stb;
    last_phase = phase;
    if (vld && scout_sum_beats < SLIP_SUM_BEATS) begin
      scout_sum = fec_fold(scout_sum, x_hard, y_hard);
      scout_sum_beats++;
    end
    if (cycle % 5000 == 0)
      $display("slip scout: model cycle %0d, %0d moves of SLIP_IDX", cycle, scout_index.size());

    // judge the last move once it has been alone for the quiet time
    n = scout_index.size();
    cycle++;
    if (n == 0 || judged == n) continue;
    candidate = scout_cycle[n-1];
    if (cycle < candidate + SLIP_QUIET) continue;
    judged = n;
    if (candidate < SLIP_FROM + SLIP_LEAD) continue;
    if (n > 1 && candidate - scout_cycle[n-2] < SLIP_QUIET) continue;
    count_before = -1;
    after = -1;
    foreach (scout_count_cycle[i]) begin
      if (scout_count_cycle[i] <= candidate - SLIP_QUIET / 2) count_before = scout_count[i];
      if (scout_count_cycle[i] >= candidate + SLIP_QUIET / 2 && after < 0) after = scout_count[i];
    end
    if (count_before < 0 || after != count_before + 1) begin
      $display("slip scout: the slip at symbol %0d moved CNT_SLIP from %0d to %0d, skipped",
               scout_index[n-1], count_before, after);
      continue;
    end
    slip = scout_index[n-1];
    prev_index = scout_prev[n-1];
    slip_cycle = candidate;
  end
  $display("slip scout: model alone for %0d cycles, %0d moves of SLIP_IDX", cycle,
           scout_index.size());

  // the lockstep run starts on a fresh channel and model
  if (tb_chan_open(chan_lib, chan_set, chan_name, chan_over, L) != 0)
    fail($sformatf("slip scout: channel %s could not be opened again", chan_name));
  tb_model_reset();
endtask

// Commit a slip threshold that counts nothing on the symbol of a slip that
// the model pass found
task automatic test_lock_slip();
  longint slip_symbol;
  longint prev_index;
  longint count_before;
  longint scout_at;
  longint index_lo;
  longint arm_index;
  longint index;
  int next;
  int below;
  bit [31:0] data;
  bit [31:0] count;
  bit [31:0] count_later;

  slip_scout_model(run_cycles, slip_symbol, prev_index, count_before, scout_at);
  if (slip_symbol < 0) begin
    fail($sformatf(
         "lock-slip: the model pass found no counted slip alone within %0d cycles", run_cycles));
    return;
  end
  if (slip_symbol % 4 != 0) begin
    fail($sformatf("lock-slip: slip symbol %0d does not start a group", slip_symbol));
    return;
  end
  $display(
      "lock-slip: the model pass counted %0d slips before the slip at symbol %0d (beat %0d lane %0d, cycle %0d), SLIP_IDX %0d before it",
      count_before, slip_symbol, slip_symbol / L, slip_symbol % L, scout_at, prev_index);
`ifdef ZR_TB_COV
  zr_tb_top.cov_slip_symbol = slip_symbol;
`endif

  // the lockstep run, with every slip on cpr_* logged from reset
  slip_watch_clear();
  slip_watch = 1'b1;
  lock_start();
  run_report(SLIP_FROM, "lock-slip");
  host.write(12'(ZR_CPR_CTRL),
             (32'(SLIP_THR_NONE) << ZR_CPR_CTRL_SLIP_THR_SHIFT) |
             (32'(ZR_RST_CPR_EN) << ZR_CPR_CTRL_CPR_EN_SHIFT));

  // arm well ahead of the slip, at exactly its symbol
  while (in_beats * L + 16 * L < slip_symbol) run(1);
  host.read(12'(ZR_INDEX_LO), data);
  index_lo  = longint'(data);
  arm_index = index_lo + 6 * L;
  if (slip_symbol < arm_index + 3 * L) begin
    fail($sformatf(
         "lock-slip: slip symbol %0d is too close to index %0d to arm", slip_symbol, index_lo));
    return;
  end
  host.write(12'(ZR_CMT_IDX_LO), slip_symbol[31:0], 1'b0, 4'hf, 0);
  host.write(12'(ZR_CMT_IDX_HI), slip_symbol[63:32], 1'b0, 4'hf, 0);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM, 1'b0, 4'hf, 0);
  $display("lock-slip: SLIP_THR %0d armed at symbol %0d", SLIP_THR_NONE, slip_symbol);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 32 * L, "lock-slip");
  if (cmt_symbol != slip_symbol)
    fail($sformatf(
         "lock-slip: no commit landed on the slip symbol %0d, the marker is at %0d",
         slip_symbol,
         cmt_symbol
         ));
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // the FEC port and the slips before S on cpr_* are those of the model pass
  if (fec_sum_beats != scout_sum_beats || fec_sum != scout_sum)
    fail($sformatf(
         "lock-slip: the first %0d FEC beats differ from those of the model pass (%0d beats, sums 0x%0h and 0x%0h)",
         SLIP_SUM_BEATS,
         fec_sum_beats,
         fec_sum,
         scout_sum
         ));
  below = 0;
  foreach (scout_index[i]) if (scout_index[i] < slip_symbol) below++;
  next = 0;
  foreach (slip_seen_index[i]) begin
    if (slip_seen_index[i] >= slip_symbol) break;
    if (next < below && scout_index[next] == slip_seen_index[i]) next++;
  end
  if (next != below)
    fail($sformatf(
         "lock-slip: %0d of the %0d slip indexes below %0d that the model pass read showed on cpr_*",
         next,
         below,
         slip_symbol
         ));

  // slips before S count as in the model pass, the one at S and later ones not at all
  run_report(SLIP_QUIET + ZR_LAT_TOTAL, "lock-slip");
  host.read(12'(ZR_CNT_SLIP), count);
  read_slip_idx(index);
  run_report(1000, "lock-slip");
  host.read(12'(ZR_CNT_SLIP), count_later);
  $display("lock-slip: CNT_SLIP %0d after the commit, %0d a thousand cycles later, SLIP_IDX %0d",
           count, count_later, index);
  if (count_later != count)
    fail($sformatf(
         "lock-slip: CNT_SLIP moved from %0d to %0d under SLIP_THR %0d",
         count,
         count_later,
         SLIP_THR_NONE
         ));
  if (longint'(count) != count_before || index != prev_index)
    fail($sformatf(
         "lock-slip: CNT_SLIP %0d and SLIP_IDX %0d, expected %0d and %0d as before the slip at %0d",
         count,
         index,
         count_before,
         prev_index,
         slip_symbol
         ));
  slip_watch = 1'b0;
  check_outcome("lock-slip", cmt_cycle, tb_chan_snr_db() - SLIP_MARGIN_DB);
endtask

// ---------------------------------------------------------------------------
// A departure from the slip reference that returns

// Carrier turn added to both polarizations at the ADC port: a ramp up to the
// peak, a hold and a ramp back, in samples of the stream
bit turn_on = 1'b0;
longint turn_first = 0;
longint turn_up = 1;
longint turn_hold = 0;
real turn_peak = 0.0;

function automatic real turn_at(longint sample);
  longint from_first = sample - turn_first;
  if (from_first <= 0) return 0.0;
  if (from_first < turn_up) return turn_peak * real'(from_first) / real'(turn_up);
  if (from_first < turn_up + turn_hold) return turn_peak;
  if (from_first < 2 * turn_up + turn_hold)
    return turn_peak * real'(2 * turn_up + turn_hold - from_first) / real'(turn_up);
  return 0.0;
endfunction

function automatic bit [7:0] turn_round(real value);
  int rounded = $rtoi($floor(value + 0.5));
  if (rounded > 127) rounded = 127;
  if (rounded < -128) rounded = -128;
  return 8'(rounded);
endfunction

// Rotate the beat that drive_beat is about to put on the port
function automatic void carrier_turn_beat();
  real angle;
  real c;
  real s;
  int  i;
  int  q;
  if (!turn_on || !rst_n) return;
  for (int k = 0; k < 2 * L; k++) begin
    angle = 2.0 * 3.141592653589793 * turn_at(in_beats * 2 * L + k);
    if (angle == 0.0) continue;
    c = $cos(angle);
    s = $sin(angle);
    i = int'($signed(beat_xi[8*k+:8]));
    q = int'($signed(beat_xq[8*k+:8]));
    beat_xi[8*k+:8] = turn_round(c * real'(i) - s * real'(q));
    beat_xq[8*k+:8] = turn_round(s * real'(i) + c * real'(q));
    i = int'($signed(beat_yi[8*k+:8]));
    q = int'($signed(beat_yq[8*k+:8]));
    beat_yi[8*k+:8] = turn_round(c * real'(i) - s * real'(q));
    beat_yq[8*k+:8] = turn_round(s * real'(i) + c * real'(q));
  end
endfunction

// Read one turn of the case file: name, ramp and hold in symbols, peak in turns
task automatic read_turn(string path, string name, output int up, output int hold,
                         output real peak);
  string line;
  string word;
  int fd;
  int found = 0;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("turn: cannot open %s", path));
    return;
  end
  while (!$feof(
      fd
  ) && found == 0) begin
    if ($fgets(line, fd) == 0) break;
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    if ($sscanf(line, "%s %d %d %f", word, up, hold, peak) != 4) continue;
    if (word == name) found = 1;
  end
  $fclose(fd);
  if (found == 0) fail($sformatf("turn: no turn named %s in %s", name, path));
endtask

// Beats between the scheduling of the turn and its first sample
localparam int TURN_LEAD = 40;

// A turn of the carrier out and back within the hold: each polarization
// steps out and back, and counts one slip at the step out
task automatic test_lock_slip_return();
  string path = "dv/tests/cases/turns.txt";
  string name = "out-back";
  int up;
  int hold;
  real peak;
  longint first_symbol;
  longint back_symbol;
  longint last_symbol;
  longint turn_done;
  longint index_before;
  longint index_after;
  longint low;
  longint high;
  bit [31:0] status;
  bit [31:0] count_before;
  bit [31:0] count_after;
  int cpr_count = 0;
  void'($value$plusargs("turn_file=%s", path));
  void'($value$plusargs("turn=%s", name));
  read_turn(path, name, up, hold, peak);
  if (errors != 0) return;
  $display("lock-slip-return: turn %s, %0d symbols up, %0d at %.3f turn, %0d back", name, up, hold,
           peak, up);

  lock_start();
  run_report(run_cycles, "lock-slip-return");
  host.read(12'(ZR_STATUS), status);
  if ((status & ZR_STATUS_CAR_LOCK) == 0)
    fail($sformatf(
         "lock-slip-return: no carrier lock after %0d cycles, STATUS 0x%08h", run_cycles, status));
  host.read(12'(ZR_CNT_SLIP), count_before);
  read_slip_idx(index_before);

  // turn the carrier out and back
  slip_watch_clear();
  slip_watch = 1'b1;
  first_symbol = (in_beats + TURN_LEAD) * L;
  turn_first = 2 * first_symbol;
  turn_up = 2 * longint'(up);
  turn_hold = 2 * longint'(hold);
  turn_peak = peak;
  turn_on = 1'b1;
  back_symbol = first_symbol + up + hold;
  last_symbol = back_symbol + up;
  $display("lock-slip-return: turn from symbol %0d, back from %0d, done at %0d", first_symbol,
           back_symbol, last_symbol);

  // wait until the last turned group and the hold after it have left zr_cpr
  while (in_beats * L < last_symbol + 4 * SLIP_HOLD + 8 * ZR_CPR_WIN_HALF) run(1);
  run(ZR_LAT_TOTAL + 8);
  turn_done = now();
  turn_on = 1'b0;
  slip_watch = 1'b0;
  host.read(12'(ZR_CNT_SLIP), count_after);
  read_slip_idx(index_after);
  foreach (slip_seen_index[i]) begin
    $display("lock-slip-return: cpr_slip_cnt %0d and cpr_slip_idx %0d at cycle %0d",
             slip_seen_count[i], slip_seen_index[i], slip_seen_cycle[i]);
    cpr_count += slip_seen_count[i];
  end
  $display("lock-slip-return: CNT_SLIP from %0d to %0d, SLIP_IDX from %0d to %0d", count_before,
           count_after, index_before, index_after);

  // one slip per polarization, at a group of the step out
  low  = first_symbol - 4 * ZR_CPR_WIN_HALF;
  high = back_symbol;
  if (count_after - count_before != 2)
    fail($sformatf(
         "lock-slip-return: CNT_SLIP moved by %0d over the turn, expected 2 (one per polarization)",
         count_after - count_before
         ));
  if (index_after < low || index_after >= high)
    fail($sformatf(
         "lock-slip-return: SLIP_IDX %0d, expected a group of the step out from %0d to %0d",
         index_after,
         low,
         high - 1
         ));
  if (cpr_count != int'(count_after - count_before))
    fail($sformatf(
         "lock-slip-return: cpr_slip_cnt summed to %0d, CNT_SLIP moved by %0d",
         cpr_count,
         count_after - count_before
         ));
  foreach (slip_seen_index[i])
    if (slip_seen_index[i] < low || slip_seen_index[i] >= last_symbol + 4 * ZR_CPR_WIN_HALF)
      fail($sformatf("lock-slip-return: slip at symbol %0d outside the turn", slip_seen_index[i]));
  check_outcome("lock-slip-return", turn_done);
endtask
