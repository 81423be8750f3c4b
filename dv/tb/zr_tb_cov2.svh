// Skew table sweep, included in zr_tb_top

localparam int SKEW_ROWS = 65;
localparam int SKEW_RING = 64;
localparam int SKEW_SETTLE = 60;
localparam int SKEW_MIN_BEATS = 16;
localparam int SKEW_SHOW = 4;

// ADC beats by the cycle in which they were on the port
bit [MAX_SMP_W-1:0] skew_adc[4][SKEW_RING];
longint skew_adc_cycle[SKEW_RING];

// fe_* beats by the ADC cycle they came from
bit [MAX_LANES*24-1:0] skew_fe[4][SKEW_RING];
bit skew_fe_vld[SKEW_RING];
longint skew_fe_cycle[SKEW_RING];

// Skews that the checker expects, and what it has seen
bit skew_check_on = 1'b0;
int skew_expect[2];
longint skew_check_from = 0;
int skew_beats[2][SKEW_ROWS];
int skew_delayed_q[2][SKEW_ROWS];
int skew_bad = 0;
int skew_shown = 0;

// Round half up of num / den for a positive den
function automatic int skew_round(longint num, longint den);
  longint twice = 2 * num + den;
  longint quotient = twice / (2 * den);
  if (twice < 0 && quotient * 2 * den != twice) quotient--;
  return int'(quotient);
endfunction

// Cubic Lagrange weight of one neighbour, LSB 2^-14
function automatic int skew_coef(int mu, int tap);
  longint a = mu;
  longint p = 64 + mu;
  longint m = 64 - mu;
  longint t = 128 - mu;
  case (tap)
    0: return skew_round(-a * m * t, 96);
    1: return skew_round(p * m * t, 32);
    2: return skew_round(a * p * t, 32);
    default: return skew_round(-a * p * m, 96);
  endcase
endfunction

function automatic int skew_sat12(longint value);
  if (value > 2047) return 2047;
  if (value < -2048) return -2048;
  return int'(value);
endfunction

// Input sample n of a lane stream, relative to sample s of the beat of a cycle
function automatic int skew_input(int lane, longint cycle, int n);
  longint beat = cycle;
  int slot;
  while (n < 0) begin
    n += 2 * L;
    beat--;
  end
  while (n >= 2 * L) begin
    n -= 2 * L;
    beat++;
  end
  slot = int'(beat % SKEW_RING);
  if (skew_adc_cycle[slot] != beat || skew_fe_cycle[slot] != beat) return -9999;
  if (!skew_fe_vld[slot]) return 0;
  return 8 * int'($signed(skew_adc[lane][slot][8*n+:8]));
endfunction

// Expected fe_* sample of a lane under skew v of its polarization
function automatic int skew_expected(int lane, int v, longint cycle, int s, output bit known);
  bit q_lane = lane % 2;
  int mu = 0;
  longint sum = 8192;
  int sample;
  known = 1'b1;
  if (v > 0 && q_lane) mu = v;
  if (v < 0 && !q_lane) mu = -v;
  for (int tap = 0; tap < 4; tap++) begin
    sample = skew_input(lane, cycle, s + 1 - tap);
    if (sample == -9999) known = 1'b0;
    sum += longint'(skew_coef(mu, tap)) * sample;
  end
  return skew_sat12(sum >>> 14);
endfunction

// Record the ADC beat that this rising edge samples
always @(posedge clk) begin
  automatic int slot = int'((now() - 1) % SKEW_RING);
  skew_adc[0][slot] = adc_xi;
  skew_adc[1][slot] = adc_xq;
  skew_adc[2][slot] = adc_yi;
  skew_adc[3][slot] = adc_yq;
  skew_adc_cycle[slot] = now() - 1;
end

// Record fe_* and check the beat before it, whose look-ahead has now arrived
always @(negedge clk) begin
  automatic longint cycle = now() - ZR_LAT_FE;
  automatic int slot = int'(cycle % SKEW_RING);
  if (!rst_n) begin
    skew_check_from = now() + ZR_LAT_FE + 4;
  end else if (cycle >= 0) begin
    skew_fe[0][slot] = dut.fe_xi;
    skew_fe[1][slot] = dut.fe_xq;
    skew_fe[2][slot] = dut.fe_yi;
    skew_fe[3][slot] = dut.fe_yq;
    skew_fe_vld[slot] = dut.fe_sb[ZR_SB_VLD];
    skew_fe_cycle[slot] = cycle;
    if (skew_check_on && now() >= skew_check_from) skew_check_beat(cycle - 1);
  end
end

// Compare every sample of one beat with the filter of the spec
function automatic void skew_check_beat(longint cycle);
  int slot = int'(cycle % SKEW_RING);
  bit known;
  int expected;
  int seen;
  if (skew_fe_cycle[slot] != cycle || !skew_fe_vld[slot]) return;
  for (int pol = 0; pol < 2; pol++) begin
    int v = skew_expect[pol];
    int row = (v < 0) ? -v : v;
    bit ok = 1'b1;
    for (int comp = 0; comp < 2; comp++) begin
      int lane = 2 * pol + comp;
      for (int s = 0; s < 2 * L; s++) begin
        expected = skew_expected(lane, v, cycle, s, known);
        seen = int'($signed(skew_fe[lane][slot][12*s+:12]));
        if (!known) return;
        if (seen != expected) begin
          ok = 1'b0;
          skew_shown++;
          if (skew_shown <= SKEW_SHOW)
            $display(
                "fe-skew-sweep: cycle %0d lane %0d sample %0d skew %0d: expected %0d, seen %0d",
                cycle,
                lane,
                s,
                v,
                expected,
                seen
            );
        end
      end
    end
    if (!ok) skew_bad++;
    skew_beats[pol][row]++;
    if (v > 0) skew_delayed_q[pol][row]++;
  end
endfunction

// Sweep both skews through every row of the table, with the DC subtraction off
task automatic test_fe_skew_sweep();
  longint symbol;
  int missing = 0;

  lock_start();
  host.write(12'(ZR_FE_CTRL), fe_ctrl_word(1'b0, 1'b0, 1'b0));
  arm_next_and_wait("DC subtraction off");
  skew_expect   = '{0, 0};
  skew_check_on = 1'b1;
  run(SKEW_SETTLE);

  // Step the row up one per commit, X and Y in opposite directions. Odd rows
  // delay Q of X, even rows I, and row 64 exists only as a delay of I.
  for (int row = 1; row < SKEW_ROWS; row++) begin
    int skew_x = (row % 2) ? row : -row;
    int skew_y = (row == SKEW_ROWS - 1) ? -row : -skew_x;
    skew_check_on = 1'b0;
    host.write(12'(ZR_FE_SKEW), fe_skew_word(skew_x, skew_y));
    commit_at(2, row % L, 1'b0, $sformatf("fe-skew-sweep X %0d Y %0d", skew_x, skew_y), symbol);
    skew_expect = '{skew_x, skew_y};
    skew_check_from = now() + 2;
    skew_check_on = 1'b1;
    run(SKEW_SETTLE);
    if (row % 16 == 0)
      $display("fe-skew-sweep: row %0d, cycle %0d, %0d lockstep cycles", row, now(), lock_cycles);
  end
  skew_check_on = 1'b0;

  // every row must have been checked on both polarizations
  for (int pol = 0; pol < 2; pol++)
    for (int row = 0; row < SKEW_ROWS; row++)
      if (skew_beats[pol][row] < SKEW_MIN_BEATS) begin
        missing++;
        $display("fe-skew-sweep: %s row %0d checked on %0d beats", pol ? "Y" : "X", row,
                 skew_beats[pol][row]);
      end
  $display("fe-skew-sweep: %0d rows on X and on Y, %0d beats with a wrong sample", SKEW_ROWS,
           skew_bad);
  if (missing != 0) fail($sformatf("fe-skew-sweep: %0d rows checked on too few beats", missing));
  if (skew_bad != 0) fail($sformatf("fe-skew-sweep: %0d beats differ from the filter", skew_bad));
endtask

// Run a test of this file, and tell the caller whether the name was one
task automatic run_cov2_test(string name, output bit found);
  found = 1'b1;
  case (name)
    "fe-skew-sweep": test_fe_skew_sweep();
    default: found = 1'b0;
  endcase
endtask
