// zr_err reset and invalid-beat testbench

`timescale 1ns / 1ps

module tb_zr_err_reset;

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int L = ZR_LANES;
  localparam int U = ZR_UPD_LANES;
  localparam int LAT = ZR_LAT_ERR;
  localparam int MaxCycles = 100000;
  localparam int Resets = 12;

  // Both copies take the same valid beats. Copy A sees zeros on every beat
  // whose vld is low and in reset, copy B full-scale noise.
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [L*ZR_SMP_W-1:0] data_a[4];
  logic [L*ZR_SMP_W-1:0] data_b[4];
  logic [L*ZR_EPOCH_W-1:0] ep_a;
  logic [L*ZR_EPOCH_W-1:0] ep_b;
  logic [ZR_SB_W-1:0] mimo_sb;

  // Hold the Y reinit input low. Left open, it reads a random constant from
  // the random initial values, which can make every valid beat a restart.
  logic upd_reinit_done = 1'b0;

  logic [ZR_AMP_SHIFT_W-1:0] amp_shift = ZR_RST_AMP_SHIFT[ZR_AMP_SHIFT_W-1:0];
  logic [ZR_RUNG_BEATS_W-1:0] rung_beats = ZR_RST_RUNG_BEATS[ZR_RUNG_BEATS_W-1:0];
  logic [ZR_CMA_BEATS_W-1:0] cma_beats = ZR_RST_CMA_BEATS[ZR_CMA_BEATS_W-1:0];
  wire [U*ZR_ERR_W-1:0] err_a[4];
  wire [U*ZR_ERR_W-1:0] err_b[4];
  wire [ZR_SB_W-1:0] sb_a;
  wire [ZR_SB_W-1:0] sb_b;
  wire [U*ZR_EPOCH_W-1:0] err_ep_a;
  wire [U*ZR_EPOCH_W-1:0] err_ep_b;
  wire rde_a;
  wire rde_b;
  wire [ZR_RUNG_W-1:0] rung_a;
  wire [ZR_RUNG_W-1:0] rung_b;

  zr_err dut_a (
      .clk            (clk),
      .rst_n          (rst_n),
      .mimo_xi        (data_a[0]),
      .mimo_xq        (data_a[1]),
      .mimo_yi        (data_a[2]),
      .mimo_yq        (data_a[3]),
      .mimo_sb        (mimo_sb),
      .mimo_ep        (ep_a),
      .csr_fmt        (ZR_RST_FMT[0]),
      .csr_cma_beats  (cma_beats),
      .csr_cma_r2     (ZR_RST_CMA_R2[ZR_R2_W-1:0]),
      .csr_qpsk_r2    (ZR_RST_QPSK_R2[ZR_R2_W-1:0]),
      .csr_qam_r2a    (ZR_RST_QAM_R2A[ZR_R2_W-1:0]),
      .csr_qam_r2b    (ZR_RST_QAM_R2B[ZR_R2_W-1:0]),
      .csr_qam_r2c    (ZR_RST_QAM_R2C[ZR_R2_W-1:0]),
      .csr_qam_thr_lo (ZR_RST_QAM_THR_LO[ZR_R2_W-1:0]),
      .csr_qam_thr_hi (ZR_RST_QAM_THR_HI[ZR_R2_W-1:0]),
      .csr_amp_shift  (amp_shift),
      .csr_amp_qam    (ZR_RST_AMP_QAM[ZR_AMP_TGT_W-1:0]),
      .csr_amp_qpsk   (ZR_RST_AMP_QPSK[ZR_AMP_TGT_W-1:0]),
      .csr_rung_beats (rung_beats),
      .err_xi         (err_a[0]),
      .err_xq         (err_a[1]),
      .err_yi         (err_a[2]),
      .err_yq         (err_a[3]),
      .err_sb         (sb_a),
      .err_ep         (err_ep_a),
      .err_rde        (rde_a),
      .upd_reinit_done(upd_reinit_done),
      .err_rung       (rung_a)
  );

  zr_err dut_b (
      .clk            (clk),
      .rst_n          (rst_n),
      .mimo_xi        (data_b[0]),
      .mimo_xq        (data_b[1]),
      .mimo_yi        (data_b[2]),
      .mimo_yq        (data_b[3]),
      .mimo_sb        (mimo_sb),
      .mimo_ep        (ep_b),
      .csr_fmt        (ZR_RST_FMT[0]),
      .csr_cma_beats  (cma_beats),
      .csr_cma_r2     (ZR_RST_CMA_R2[ZR_R2_W-1:0]),
      .csr_qpsk_r2    (ZR_RST_QPSK_R2[ZR_R2_W-1:0]),
      .csr_qam_r2a    (ZR_RST_QAM_R2A[ZR_R2_W-1:0]),
      .csr_qam_r2b    (ZR_RST_QAM_R2B[ZR_R2_W-1:0]),
      .csr_qam_r2c    (ZR_RST_QAM_R2C[ZR_R2_W-1:0]),
      .csr_qam_thr_lo (ZR_RST_QAM_THR_LO[ZR_R2_W-1:0]),
      .csr_qam_thr_hi (ZR_RST_QAM_THR_HI[ZR_R2_W-1:0]),
      .csr_amp_shift  (amp_shift),
      .csr_amp_qam    (ZR_RST_AMP_QAM[ZR_AMP_TGT_W-1:0]),
      .csr_amp_qpsk   (ZR_RST_AMP_QPSK[ZR_AMP_TGT_W-1:0]),
      .csr_rung_beats (rung_beats),
      .err_xi         (err_b[0]),
      .err_xq         (err_b[1]),
      .err_yi         (err_b[2]),
      .err_yq         (err_b[3]),
      .err_sb         (sb_b),
      .err_ep         (err_ep_b),
      .err_rde        (rde_b),
      .upd_reinit_done(upd_reinit_done),
      .err_rung       (rung_b)
  );

  always #1 clk = ~clk;

  int unsigned seed = 32'h0bad_cafe;
  int edge_no = 0;
  int compared = 0;
  int valid_compared = 0;
  int errors = 0;
  bit seen_rde = 1'b0;
  bit seen_rung = 1'b0;

  function automatic int unsigned rnd();
    seed ^= seed << 13;
    seed ^= seed >> 17;
    seed ^= seed << 5;
    return seed;
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  // Stop a hung run
  always @(posedge clk) begin
    edge_no++;
    if (edge_no > MaxCycles) begin
      $display("tb_zr_err_reset: watchdog expired at cycle %0d", edge_no);
      $fatal(1, "TEST FAIL watchdog");
    end
  end

  // Compare the copies in every cycle out of reset, the data on valid beats
  always @(negedge clk) begin
    if (rst_n) begin
      compared++;
      if (sb_a !== sb_b || rde_a !== rde_b || rung_a !== rung_b) begin
        errors++;
        if (errors < 20)
          $display(
              "tb_zr_err_reset: cycle %0d sb %h/%h rde %0d/%0d rung %0d/%0d",
              edge_no,
              sb_a,
              sb_b,
              rde_a,
              rde_b,
              rung_a,
              rung_b
          );
      end
      if (sb_a[ZR_SB_VLD] === 1'b1) begin
        valid_compared++;
        if (rde_a === 1'b1) seen_rde = 1'b1;
        if (rung_a !== '0) seen_rung = 1'b1;
        if (err_ep_a !== err_ep_b) begin
          errors++;
          if (errors < 20)
            $display("tb_zr_err_reset: cycle %0d ep %h/%h", edge_no, err_ep_a, err_ep_b);
        end
        for (int c = 0; c < 4; c++) begin
          if (err_a[c] !== err_b[c]) begin
            errors++;
            if (errors < 20)
              $display(
                  "tb_zr_err_reset: cycle %0d part %0d err %h/%h", edge_no, c, err_a[c], err_b[c]
              );
          end
        end
      end
    end
  end

  // Drive one beat: a valid beat to both copies, or zeros to A and noise to B
  task automatic beat(bit vld, bit reacq = 1'b0, bit cmt = 1'b0);
    @(negedge clk);
    for (int c = 0; c < 4; c++) begin
      for (int j = 0; j < L; j++) begin
        int a;
        int b;
        if (vld) begin
          a = ((rnd() & 1) ? 128 : 384) + rnd_range(-40, 40);
          if (rnd() & 1) a = -a;
          b = a;
        end else begin
          a = 0;
          b = rnd_range(-2048, 2047);
        end
        data_a[c][ZR_SMP_W*j+:ZR_SMP_W] = a[ZR_SMP_W-1:0];
        data_b[c][ZR_SMP_W*j+:ZR_SMP_W] = b[ZR_SMP_W-1:0];
      end
    end
    for (int j = 0; j < L; j++) begin
      int e = rnd_range(0, 31);
      ep_a[ZR_EPOCH_W*j+:ZR_EPOCH_W] = vld ? e[ZR_EPOCH_W-1:0] : '0;
      ep_b[ZR_EPOCH_W*j+:ZR_EPOCH_W] = e[ZR_EPOCH_W-1:0];
    end
    mimo_sb = '0;
    mimo_sb[ZR_SB_VLD] = vld;
    mimo_sb[ZR_SB_REACQ] = reacq;
    mimo_sb[ZR_SB_CMT] = cmt;
  endtask

  task automatic traffic(int beats);
    for (int n = 0; n < beats; n++) beat((rnd() % 5) != 0);
  endtask

  // Hold reset for some cycles with invalid beats, which differ between the copies
  task automatic reset_pulse(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) beat(1'b0);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    mimo_sb = '0;
    for (int c = 0; c < 4; c++) begin
      data_a[c] = '0;
      data_b[c] = '0;
    end
    ep_a = '0;
    ep_b = '0;
    $display("tb_zr_err_reset: %0d lanes, %0d update slots", L, U);

    // Reset at power-up, then traffic with invalid beats at the reset settings
    $display("tb_zr_err_reset: power-up reset");
    reset_pulse(6);
    traffic(600);

    // Resets of 1 to 6 cycles in mid-traffic, some right after invalid beats
    for (int r = 0; r < Resets; r++) begin
      int cycles;
      cycles = rnd_range(1, 6);
      $display("tb_zr_err_reset: reset %0d of %0d cycles", r + 1, cycles);
      if (r % 2 == 1) repeat (rnd_range(1, 4)) beat(1'b0);
      reset_pulse(cycles);
      traffic(rnd_range(150, 300));
    end

    // Commit a faster amplitude loop and short ladders, then reset and commit again
    $display("tb_zr_err_reset: amplitude shift 4, ladders of 64 beats");
    amp_shift  = 4;
    rung_beats = 64;
    cma_beats  = 64;
    beat(1'b1, 1'b0, 1'b1);
    traffic(300);
    reset_pulse(3);
    beat(1'b1, 1'b0, 1'b1);
    traffic(400);
    beat(1'b1, 1'b1);
    traffic(400);

    // Drain
    repeat (LAT + 2) beat(1'b0);
    $display("tb_zr_err_reset: %0d cycles and %0d valid beats compared, %0d errors", compared,
             valid_compared, errors);
    if (valid_compared < 1000) begin
      errors++;
      $display("tb_zr_err_reset: too few valid beats compared");
    end

    // Require the ladders to have run past their restart
    if (!seen_rde || !seen_rung) begin
      errors++;
      $display("tb_zr_err_reset: no RDE beat or no rung above 0 seen");
    end
    if (errors == 0) $display("TEST PASS tb_zr_err_reset at %0d lanes", L);
    else $fatal(1, "TEST FAIL tb_zr_err_reset at %0d lanes with %0d errors", L, errors);
    $finish;
  end

endmodule
