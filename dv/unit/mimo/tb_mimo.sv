// zr_mimo unit testbench

`timescale 1ns / 1ps

module tb_mimo;

  `include "zr_params.vh"
  `include "zr_taps.vh"

  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer LAT = ZR_LAT_MIMO;
  localparam integer MAX_CYCLES = 20000;
  localparam integer RND_SHIFT = ZR_TAP_FRAC;

  // Tap amplitude modes
  localparam integer AMP_FULL = 0;
  localparam integer AMP_SMALL = 1;
  localparam integer AMP_PEAK = 2;
  localparam integer AMP_TIE = 3;

  // Sample modes
  localparam integer SMP_RANDOM = 0;
  localparam integer SMP_MAX = 1;
  localparam integer SMP_MIN = 2;
  localparam integer SMP_TIE = 3;

  reg clk;
  reg rst_n;

  reg [WIN_BUS_W-1:0] win_xi;
  reg [WIN_BUS_W-1:0] win_xq;
  reg [WIN_BUS_W-1:0] win_yi;
  reg [WIN_BUS_W-1:0] win_yq;
  reg [ZR_SB_W-1:0] win_sb;
  reg [ZR_TAPBUS_W-1:0] upd_taps;
  reg [ZR_EPOCH_W-1:0] upd_taps_ep;
  reg upd_taps_pre;
  reg [ZR_OFF_W-1:0] upd_taps_off;

  wire [SYM_BUS_W-1:0] mimo_xi;
  wire [SYM_BUS_W-1:0] mimo_xq;
  wire [SYM_BUS_W-1:0] mimo_yi;
  wire [SYM_BUS_W-1:0] mimo_yq;
  wire [ZR_SB_W-1:0] mimo_sb;
  wire [ZR_LANES*ZR_EPOCH_W-1:0] mimo_ep;

  // Cut the window into the lane windows that zr_win delivers
  // Every lane reads the main window here. test-win-l4 and test-win-l8
  // check the lane windows of zr_win on the commit beats.
  wire [ZR_LANES*SLICE_W-1:0] win_lane_xi;
  wire [ZR_LANES*SLICE_W-1:0] win_lane_xq;
  wire [ZR_LANES*SLICE_W-1:0] win_lane_yi;
  wire [ZR_LANES*SLICE_W-1:0] win_lane_yq;

  for (genvar lane = 0; lane < ZR_LANES; lane++) begin : g_cut
    assign win_lane_xi[lane*SLICE_W+:SLICE_W] = win_xi[2*lane*ZR_SMP_W+:SLICE_W];
    assign win_lane_xq[lane*SLICE_W+:SLICE_W] = win_xq[2*lane*ZR_SMP_W+:SLICE_W];
    assign win_lane_yi[lane*SLICE_W+:SLICE_W] = win_yi[2*lane*ZR_SMP_W+:SLICE_W];
    assign win_lane_yq[lane*SLICE_W+:SLICE_W] = win_yq[2*lane*ZR_SMP_W+:SLICE_W];
  end

  zr_mimo u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .win_lane_xi (win_lane_xi),
      .win_lane_xq (win_lane_xq),
      .win_lane_yi (win_lane_yi),
      .win_lane_yq (win_lane_yq),
      .win_sb      (win_sb),
      .upd_taps    (upd_taps),
      .upd_taps_ep (upd_taps_ep),
      .upd_taps_pre(upd_taps_pre),
      .upd_taps_off(upd_taps_off),
      .mimo_xi     (mimo_xi),
      .mimo_xq     (mimo_xq),
      .mimo_yi     (mimo_yi),
      .mimo_yq     (mimo_yq),
      .mimo_sb     (mimo_sb),
      .mimo_ep     (mimo_ep)
  );

  // Reference state
  int tap_now[ZR_NCOEF][2];
  int shared_tap[ZR_NCOEF][2];
  int shared_ep;
  bit shared_known;
  bit hold[ZR_LANES];
  int lane_tap[ZR_LANES][ZR_NCOEF][2];
  int lane_ep[ZR_LANES];
  bit lane_known[ZR_LANES];
  int smp[4][ZR_WIN_SMPS];

  int exp_z[LAT][ZR_LANES][4];
  bit exp_known[LAT][ZR_LANES];
  int exp_ep[LAT][ZR_LANES];
  int exp_sb[LAT];

  int cycle;
  int since_reset;
  int errors;
  int checked;
  int count_pos_sat;
  int count_neg_sat;
  int count_linear;
  int count_ties;
  int count_holds;
  int count_hold_off[3];
  int amp_mode;
  int smp_mode;
  bit taps_every_cycle;

  // Clock
  initial clk = 1'b0;
  always #1 clk = ~clk;

  function automatic int tap_width(int coef);
    return 1 + int'(ZR_TAP_BW[4*coef+:4]) - int'(ZR_TAP_D[4*coef+:4]);
  endfunction

  // Draw one tap within its stored width
  function automatic int tap_bw(int coef);
    return int'(ZR_TAP_BW[4*coef+:4]);
  endfunction

  // Tap that holds 2^-6 for the rounding ties: the xx centre if its format
  // holds that value, else the first tap whose format does
  function automatic int tie_coef();
    for (int c = ZR_NTAPS / 2; c < ZR_NTAPS / 2 + ZR_NCOEF; c++)
      if (tap_bw(c % ZR_NCOEF) >= 6 && tap_width(c % ZR_NCOEF) >= tap_bw(c % ZR_NCOEF) - 4)
        return c % ZR_NCOEF;
    return ZR_NTAPS / 2;
  endfunction

  function automatic int draw_tap(int width, int mode);
    int lo;
    int hi;
    int pick;
    lo   = -(1 << (width - 1));
    hi   = (1 << (width - 1)) - 1;
    pick = $urandom_range(99);
    if (mode == AMP_PEAK) return hi;
    if (pick < 8) return lo;
    if (pick < 16) return hi;
    if (pick < 20) return 0;
    if (pick < 24) return -1;
    if (mode == AMP_SMALL && width > 5) begin
      lo = lo >>> 5;
      hi = hi >>> 5;
    end
    return lo + int'($urandom_range(hi - lo));
  endfunction

  // Draw one window sample
  function automatic int draw_smp(int mode);
    int pick;
    pick = $urandom_range(99);
    case (mode)
      SMP_MAX: return 2047;
      SMP_MIN: return -2048;
      SMP_TIE: return 32 * (int'($urandom_range(127)) - 64);
      default: begin
        if (pick < 5) return 2047;
        if (pick < 10) return -2048;
        return int'($urandom_range(4095)) - 2048;
      end
    endcase
  endfunction

  // Exact reference sum of one output component, rounding constant included
  function automatic longint ref_sum(int lane, int comp, ref int taps[ZR_NCOEF][2],
                                     ref int win[4][ZR_WIN_SMPS]);
    longint sum;
    longint prod;
    int c;
    int e;
    sum = 64'sd1 <<< (RND_SHIFT - 1);
    for (int n = 0; n < ZR_NTAPS; n++) begin
      e = 2 * lane + ZR_NTAPS - 1 - n;
      for (int pol = 0; pol < 2; pol++) begin
        c = ZR_NTAPS * (((comp < 2) ? 0 : 2) + pol) + n;
        if (comp % 2 == 0) begin
          prod = longint'(taps[c][0]) * win[2*pol][e] - longint'(taps[c][1]) * win[2*pol+1][e];
        end else begin
          prod = longint'(taps[c][0]) * win[2*pol+1][e] + longint'(taps[c][1]) * win[2*pol][e];
        end
        sum += prod <<< (ZR_TAP_FRAC - int'(ZR_TAP_BW[4*c+:4]));
      end
    end
    return sum;
  endfunction

  // Round, saturate and count the result class
  task automatic ref_comp(input longint sum, output int z);
    longint quot;
    if ((sum & 64'h7fff) == 64'h0) count_ties++;
    quot = sum >>> RND_SHIFT;
    if (quot > 2047) begin
      count_pos_sat++;
      z = 2047;
    end else if (quot < -2048) begin
      count_neg_sat++;
      z = -2048;
    end else begin
      count_linear++;
      z = int'(quot);
    end
  endtask

  function automatic int field(input logic [SYM_BUS_W-1:0] bus, input int lane);
    return int'($signed(bus[lane*ZR_SMP_W+:ZR_SMP_W]));
  endfunction

  // Compare the outputs of this cycle
  task automatic check_outputs();
    int got[4];
    if (since_reset < LAT) begin
      if (mimo_sb != '0) begin
        $display("ERROR cycle %0d: mimo_sb %h during pipeline fill", cycle, mimo_sb);
        errors++;
      end
      return;
    end
    if (mimo_sb != exp_sb[LAT-1][ZR_SB_W-1:0]) begin
      $display("ERROR cycle %0d: mimo_sb %h expected %h", cycle, mimo_sb, exp_sb[LAT-1]);
      errors++;
    end
    for (int j = 0; j < ZR_LANES; j++) begin
      if (int'(mimo_ep[j*ZR_EPOCH_W+:ZR_EPOCH_W]) != exp_ep[LAT-1][j]) begin
        $display("ERROR cycle %0d: lane %0d epoch %0d expected %0d", cycle, j,
                 mimo_ep[j*ZR_EPOCH_W+:ZR_EPOCH_W], exp_ep[LAT-1][j]);
        errors++;
      end
      if (!exp_known[LAT-1][j]) continue;
      got[0] = field(mimo_xi, j);
      got[1] = field(mimo_xq, j);
      got[2] = field(mimo_yi, j);
      got[3] = field(mimo_yq, j);
      for (int comp = 0; comp < 4; comp++) begin
        checked++;
        if (got[comp] != exp_z[LAT-1][j][comp]) begin
          if (errors < 20) begin
            $display("ERROR cycle %0d: lane %0d component %0d is %0d expected %0d", cycle, j, comp,
                     got[comp], exp_z[LAT-1][j][comp]);
          end
          errors++;
        end
      end
    end
  endtask

  // Drive the inputs of this cycle
  task automatic drive(bit new_taps, bit pre, int off);
    logic [WIN_BUS_W-1:0] bus[4];
    logic [  ZR_SB_W-1:0] sb;
    for (int comp = 0; comp < 4; comp++) begin
      for (int e = 0; e < ZR_WIN_SMPS; e++) begin
        smp[comp][e] = draw_smp(smp_mode);
        bus[comp][e*ZR_SMP_W+:ZR_SMP_W] = ZR_SMP_W'(smp[comp][e]);
      end
    end
    win_xi = bus[0];
    win_xq = bus[1];
    win_yi = bus[2];
    win_yq = bus[3];
    sb = ZR_SB_W'($urandom);
    win_sb = sb;

    if (new_taps) begin
      for (int c = 0; c < ZR_NCOEF; c++) begin
        for (int part = 0; part < 2; part++) begin
          if (amp_mode == AMP_TIE) begin
            tap_now[c][part] = (c == tie_coef() && part == 0) ? 512 >>> (15 - tap_bw(c)) : 0;
          end else if (amp_mode == AMP_PEAK && part == 1) begin
            tap_now[c][part] = 0;
          end else begin
            tap_now[c][part] = draw_tap(tap_width(c), amp_mode);
          end
          upd_taps[c*ZR_COEF_W+part*ZR_TAP_W+:ZR_TAP_W] = ZR_TAP_W'(tap_now[c][part]);
        end
      end
      upd_taps_ep = ZR_EPOCH_W'(upd_taps_ep + 1);
    end
    upd_taps_pre = pre;
    upd_taps_off = ZR_OFF_W'(off);
  endtask

  // Predict the outputs and step the distribution model
  task automatic predict();
    for (int s = LAT - 1; s > 0; s--) begin
      exp_z[s] = exp_z[s-1];
      exp_known[s] = exp_known[s-1];
      exp_ep[s] = exp_ep[s-1];
      exp_sb[s] = exp_sb[s-1];
    end
    exp_sb[0] = int'(win_sb);
    for (int j = 0; j < ZR_LANES; j++) begin
      exp_known[0][j] = lane_known[j];
      exp_ep[0][j] = lane_ep[j];
      if (lane_known[j]) begin
        for (int comp = 0; comp < 4; comp++) begin
          ref_comp(ref_sum(j, comp, lane_tap[j], smp), exp_z[0][j][comp]);
        end
      end
    end

    for (int j = 0; j < ZR_LANES; j++) begin
      if (!hold[j]) begin
        lane_tap[j] = shared_tap;
        lane_ep[j] = shared_ep;
        lane_known[j] = shared_known;
      end
    end
    shared_tap = tap_now;
    shared_ep = int'(upd_taps_ep);
    shared_known = 1'b1;
    for (int j = 0; j < ZR_LANES; j++) hold[j] = upd_taps_pre && (j < int'(upd_taps_off));
  endtask

  // Model the reset values
  task automatic model_reset();
    shared_ep = 0;
    for (int j = 0; j < ZR_LANES; j++) begin
      hold[j] = 1'b0;
      lane_ep[j] = 0;
    end
    since_reset = 0;
  endtask

  // Run cycles of one phase
  task automatic run(int cycles, int amp, int smpm, bit every, int pre_period, int pre_off);
    bit pre;
    int off;
    amp_mode = amp;
    smp_mode = smpm;
    for (int i = 0; i < cycles; i++) begin
      cycle++;
      if (cycle > MAX_CYCLES) begin
        $display("TEST FAIL: watchdog at cycle %0d", cycle);
        $fatal(1);
      end
      check_outputs();
      pre = (pre_period > 0) && (i % pre_period == pre_period - 1);
      off = (pre_off < 0) ? int'($urandom_range(ZR_LANES - 1)) : pre_off;
      if (pre) begin
        count_holds++;
        if (off == 0) count_hold_off[0]++;
        if (off == 1) count_hold_off[1]++;
        if (off == ZR_LANES - 1) count_hold_off[2]++;
      end
      drive(every || pre || (i % 7 == 0), pre, off);
      predict();
      since_reset++;
      @(negedge clk);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_mimo: %0d lanes, seed %0d", ZR_LANES, seed);
    cycle = 0;
    errors = 0;
    checked = 0;
    upd_taps = '0;
    upd_taps_ep = '0;
    upd_taps_pre = 1'b0;
    upd_taps_off = '0;
    win_sb = '0;
    shared_known = 1'b0;
    for (int j = 0; j < ZR_LANES; j++) lane_known[j] = 1'b0;
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_mimo: random taps every cycle, full range");
    run(300, AMP_FULL, SMP_RANDOM, 1'b1, 0, 0);
    $display("tb_mimo: small taps for the linear range");
    run(300, AMP_SMALL, SMP_RANDOM, 1'b1, 0, 0);
    $display("tb_mimo: peak taps, saturation both ways");
    run(20, AMP_PEAK, SMP_MAX, 1'b1, 0, 0);
    run(20, AMP_PEAK, SMP_MIN, 1'b1, 0, 0);
    $display("tb_mimo: rounding ties");
    run(50, AMP_TIE, SMP_TIE, 1'b1, 0, 0);
    $display("tb_mimo: preload hold at offsets 0, 1, L-1 and random");
    run(100, AMP_SMALL, SMP_RANDOM, 1'b1, 5, 0);
    run(100, AMP_SMALL, SMP_RANDOM, 1'b1, 4, 1);
    run(100, AMP_SMALL, SMP_RANDOM, 1'b1, 3, ZR_LANES - 1);
    run(200, AMP_SMALL, SMP_RANDOM, 1'b0, 3, -1);
    run(100, AMP_FULL, SMP_RANDOM, 1'b1, 2, -1);

    $display("tb_mimo: reset in mid-traffic");
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    for (int j = 0; j < ZR_LANES; j++) lane_known[j] = 1'b0;
    shared_known = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    run(200, AMP_SMALL, SMP_RANDOM, 1'b1, 3, -1);

    $display("tb_mimo: %0d components checked, %0d linear, %0d saturated high, %0d low, %0d ties",
             checked, count_linear, count_pos_sat, count_neg_sat, count_ties);
    $display("tb_mimo: %0d preload holds, %0d at offset 0, %0d at 1, %0d at L-1", count_holds,
             count_hold_off[0], count_hold_off[1], count_hold_off[2]);
    if (count_linear == 0 || count_pos_sat == 0 || count_neg_sat == 0 || count_ties == 0) begin
      $display("ERROR: a result class was never reached");
      errors++;
    end
    if (count_hold_off[0] == 0 || count_hold_off[1] == 0 || count_hold_off[2] == 0) begin
      $display("ERROR: a preload offset was never driven");
      errors++;
    end
    if (errors == 0) $display("TEST PASS: zr_mimo at %0d lanes", ZR_LANES);
    else $display("TEST FAIL: %0d errors", errors);
    $finish;
  end

endmodule
