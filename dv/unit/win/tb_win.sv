// zr_win unit testbench

`timescale 1ns / 1ps

module tb_win;

  `include "zr_params.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer WIN_BUS_W = ZR_WIN_SMPS * ZR_SMP_W;
  localparam integer SLOT_BUS_W = ZR_DUAL_SLOTS * ZR_SMP_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer CMT_EVERY = 97;
  localparam integer LAT = ZR_LAT_WIN;
  localparam integer BEATS = 4000;
  localparam integer MAX_CYCLES = 10000;

  reg clk;
  reg rst_n;

  reg [SMP_BUS_W-1:0] tr_xi;
  reg [SMP_BUS_W-1:0] tr_xq;
  reg [SMP_BUS_W-1:0] tr_yi;
  reg [SMP_BUS_W-1:0] tr_yq;
  reg [ZR_SB_W-1:0] tr_sb;
  reg [SLOT_BUS_W-1:0] tr_dual[4];

  wire [WIN_BUS_W-1:0] win_xi;
  wire [WIN_BUS_W-1:0] win_xq;
  wire [WIN_BUS_W-1:0] win_yi;
  wire [WIN_BUS_W-1:0] win_yq;
  wire [ZR_SB_W-1:0] win_sb;
  wire [WIN_BUS_W-1:0] win_alt[4];
  wire [ZR_LANES*SLICE_W-1:0] win_lane[4];

  zr_win u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .tr_xi (tr_xi),
      .tr_xq (tr_xq),
      .tr_yi (tr_yi),
      .tr_yq (tr_yq),
      .tr_sb (tr_sb),
      .win_xi(win_xi),
      .win_xq(win_xq),
      .win_yi(win_yi),
      .win_yq(win_yq),
      .win_sb(win_sb),
      .tr_dual_xi(tr_dual[0]),
      .tr_dual_xq(tr_dual[1]),
      .tr_dual_yi(tr_dual[2]),
      .tr_dual_yq(tr_dual[3]),
      .win_alt_xi(win_alt[0]),
      .win_alt_xq(win_alt[1]),
      .win_alt_yi(win_alt[2]),
      .win_alt_yq(win_alt[3]),
      .win_lane_xi(win_lane[0]),
      .win_lane_xq(win_lane[1]),
      .win_lane_yi(win_lane[2]),
      .win_lane_yq(win_lane[3])
  );

  // Every beat driven, by beat number
  int beat_smp[BEATS][4][ZR_SMPS];
  bit beat_vld[BEATS];
  logic [ZR_SB_W-1:0] beat_sb[BEATS];

  int beat;
  int first_beat;
  int errors;
  int checked_windows;
  int checked_gaps;
  int vld_percent;

  // Commits: symbol S, the dual-path samples of its alternate range by stream index
  longint cmt_sym[$];
  int dual_smp[longint][4];
  int checked_alt;
  int checked_lane_alt;
  bit commits_on;
  longint next_cmt;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Expected element of a window, from the main or the alternate stream
  function automatic int expect_elem(int b, int comp, int e, bit alt);
    int stream;
    int src;
    stream = 2 * ZR_LANES * b - ZR_WIN_LEAD + e;
    src = stream / ZR_SMPS;
    if (stream < 0 || src < first_beat || !beat_vld[src]) return 0;
    if (alt && dual_smp.exists(stream)) return dual_smp[stream][comp];
    return beat_smp[src][comp][stream-src*ZR_SMPS];
  endfunction

  // The main window of beat b is the alternate one after a commit beat up to symbol S + 12
  function automatic bit main_takes_alt(int b);
    foreach (cmt_sym[i]) begin
      longint cmt_beat = cmt_sym[i] / ZR_LANES;
      if (b > cmt_beat && longint'(ZR_LANES) * b <= cmt_sym[i] + ZR_DUAL_SYMS) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Drive one beat
  task automatic drive_beat(bit vld);
    logic [SMP_BUS_W-1:0] bus[4];
    logic [  ZR_SB_W-1:0] sb;
    for (int comp = 0; comp < 4; comp++) begin
      for (int s = 0; s < ZR_SMPS; s++) begin
        beat_smp[beat][comp][s] = int'($urandom_range(4095)) - 2048;
        bus[comp][s*ZR_SMP_W+:ZR_SMP_W] = ZR_SMP_W'(beat_smp[beat][comp][s]);
      end
    end
    sb = ZR_SB_W'($urandom);
    sb[ZR_SB_VLD] = vld;
    sb[ZR_SB_CMT] = 1'b0;
    sb[ZR_SB_SCMT] = 1'b0;
    sb[ZR_SB_OFF_LSB+:ZR_OFF_W] = '0;
    sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = '0;

    // place a commit at a random symbol ahead
    if (commits_on && beat % CMT_EVERY == 0) begin
      next_cmt = longint'(ZR_LANES) * (beat + 3) + longint'($urandom_range(ZR_LANES - 1));
      cmt_sym.push_back(next_cmt);
    end
    foreach (cmt_sym[i]) begin
      longint p = 2 * cmt_sym[i] - 14;
      if (p >= 2 * ZR_LANES * beat && p < 2 * ZR_LANES * (beat + 1)) begin
        sb[ZR_SB_SCMT] = 1'b1;
        sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = ZR_SOFF_W'(p - 2 * ZR_LANES * beat);
      end
      if (cmt_sym[i] >= ZR_LANES * beat && cmt_sym[i] < ZR_LANES * (beat + 1)) begin
        sb[ZR_SB_CMT] = 1'b1;
        sb[ZR_SB_OFF_LSB+:ZR_OFF_W] = ZR_OFF_W'(cmt_sym[i] - ZR_LANES * beat);
      end
      // dual-path slots of this beat carry fresh values
      for (int c = 0; c < ZR_DUAL_SLOTS; c++) begin
        longint stream = p + c;
        if (stream >= 2 * ZR_LANES * beat && stream < 2 * ZR_LANES * (beat + 1)) begin
          for (int comp = 0; comp < 4; comp++) begin
            int v = int'($urandom_range(4095)) - 2048;
            tr_dual[comp][c*ZR_SMP_W+:ZR_SMP_W] = ZR_SMP_W'(v);
            if (c >= ZR_DUAL_ALT_FIRST && c <= ZR_DUAL_ALT_LAST) dual_smp[stream][comp] = v;
          end
        end
      end
    end
    beat_vld[beat] = vld;
    beat_sb[beat] = sb;
    tr_xi = bus[0];
    tr_xq = bus[1];
    tr_yi = bus[2];
    tr_yq = bus[3];
    tr_sb = sb;
  endtask

  // Check the window of one beat
  task automatic check_window(int b);
    logic [WIN_BUS_W-1:0] bus[4];
    int got;
    int want;
    bus[0] = win_xi;
    bus[1] = win_xq;
    bus[2] = win_yi;
    bus[3] = win_yq;
    if (main_takes_alt(b)) checked_alt++;
    if (win_sb !== beat_sb[b]) begin
      $display("ERROR beat %0d: win_sb %h expected %h", b, win_sb, beat_sb[b]);
      errors++;
    end
    for (int comp = 0; comp < 4; comp++) begin
      for (int e = 0; e < ZR_WIN_SMPS; e++) begin
        got  = int'($signed(bus[comp][e*ZR_SMP_W+:ZR_SMP_W]));
        want = expect_elem(b, comp, e, main_takes_alt(b));
        if (got != want) begin
          if (errors < 20) begin
            $display("ERROR beat %0d: component %0d element %0d is %0d expected %0d", b, comp, e,
                     got, want);
          end
          errors++;
        end
        got  = int'($signed(win_alt[comp][e*ZR_SMP_W+:ZR_SMP_W]));
        want = expect_elem(b, comp, e, 1'b1);
        if (got != want) begin
          if (errors < 20) begin
            $display("ERROR beat %0d: component %0d alternate element %0d is %0d expected %0d", b,
                     comp, e, got, want);
          end
          errors++;
        end
      end
    end

    // The lane windows, from the alternate stream from the commit offset on
    for (int lane = 0; lane < ZR_LANES; lane++) begin
      bit lane_alt;
      lane_alt = beat_sb[b][ZR_SB_CMT] && lane >= int'(beat_sb[b][ZR_SB_OFF_LSB+:ZR_OFF_W]);
      if (lane_alt) checked_lane_alt++;
      for (int comp = 0; comp < 4; comp++) begin
        for (int n = 0; n < ZR_NTAPS; n++) begin
          got  = int'($signed(win_lane[comp][(lane*ZR_NTAPS+n)*ZR_SMP_W+:ZR_SMP_W]));
          want = expect_elem(b, comp, 2 * lane + n, lane_alt || main_takes_alt(b));
          if (got != want) begin
            if (errors < 20) begin
              $display("ERROR beat %0d: component %0d lane %0d element %0d is %0d expected %0d",
                       b, comp, lane, n, got, want);
            end
            errors++;
          end
        end
      end
    end
    checked_windows++;
    if (beat_vld[b] && ((b > 0 && !beat_vld[b-1]) || !beat_vld[b+1])) checked_gaps++;
  endtask

  // Run beats with a valid ratio
  task automatic run(int beats);
    for (int i = 0; i < beats; i++) begin
      if (beat >= BEATS - 1 || beat > MAX_CYCLES) begin
        $display("TEST FAIL: watchdog at beat %0d", beat);
        $fatal(1);
      end
      drive_beat(int'($urandom_range(99)) < vld_percent);
      #0.5;
      if (beat - LAT >= first_beat) check_window(beat - LAT);
      beat++;
      @(negedge clk);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_win: %0d lanes, seed %0d", ZR_LANES, seed);
    errors = 0;
    checked_windows = 0;
    checked_gaps = 0;
    checked_alt = 0;
    checked_lane_alt = 0;
    commits_on = 1'b0;
    for (int comp = 0; comp < 4; comp++) tr_dual[comp] = '0;
    beat = 0;
    first_beat = 0;
    rst_n = 1'b0;
    tr_sb = '0;

    // Beats under reset count as not valid
    vld_percent = 100;
    repeat (3) begin
      drive_beat(1'b0);
      beat++;
      @(negedge clk);
    end
    rst_n = 1'b1;
    first_beat = beat;

    $display("tb_win: valid stream");
    run(500);
    $display("tb_win: sample-domain commits");
    commits_on = 1'b1;
    run(1000);
    commits_on = 1'b0;
    run(10);
    $display("tb_win: random valid gaps");
    vld_percent = 70;
    run(1000);
    vld_percent = 20;
    run(500);

    cmt_sym.delete();
    dual_smp.delete();
    $display("tb_win: reset in mid-traffic");
    rst_n = 1'b0;
    repeat (2) begin
      drive_beat(1'b0);
      beat++;
      @(negedge clk);
    end
    rst_n = 1'b1;
    first_beat = beat;
    vld_percent = 90;
    run(500);

    $display("tb_win: %0d windows checked, %0d next to a gap", checked_windows, checked_gaps);
    $display("tb_win: %0d main windows taken from the alternate stream", checked_alt);
    $display("tb_win: %0d lane windows taken from the alternate stream on commit beats",
             checked_lane_alt);
    if (checked_lane_alt == 0) begin
      $display("ERROR: no lane window on a commit beat");
      errors++;
    end
    if (checked_alt == 0) begin
      $display("ERROR: no window after a commit beat");
      errors++;
    end
    if (checked_gaps == 0) begin
      $display("ERROR: no window next to a gap");
      errors++;
    end
    if (errors == 0) $display("TEST PASS: zr_win at %0d lanes", ZR_LANES);
    else $display("TEST FAIL: %0d errors", errors);
    $finish;
  end

endmodule
