// zr_csr unit testbench

`timescale 1ns / 1ps

module tb_zr_csr;

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_regs.svh"

  localparam int L = ZR_LANES;
  localparam int PIPE_LAT = ZR_LAT_TOTAL;
  localparam int LEAD = ZR_CMT_LEAD * ZR_LANES;
  localparam int SAMPLE_BACK = 10 + ZR_SMP_LOOKBACK;
  localparam int EARLY_LAT = 4;
  localparam int WATCHDOG = 200000;

  import "DPI-C" function int zr_reg_count(input int lanes);
  import "DPI-C" function string zr_reg_name(input int index);
  import "DPI-C" function int unsigned zr_reg_addr(input int index);
  import "DPI-C" function int zr_reg_access(input int index);
  import "DPI-C" function int zr_reg_flags(input int index);
  import "DPI-C" function int unsigned zr_reg_reset(input int index);
  import "DPI-C" function int unsigned zr_reg_bits(input int index);

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // APB host
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  // Outputs toward the units
  logic [ZR_SB_W-1:0] csr_sb;
  logic csr_fmt;
  logic csr_dc_en;
  logic [ZR_DC_SHIFT_W-1:0] csr_dc_shift;
  logic csr_tr_en;
  logic [ZR_TR_KP_W-1:0] csr_tr_kp;
  logic [ZR_TR_KI_W-1:0] csr_tr_ki;
  logic [ZR_TR_DLY_W-1:0] csr_tr_dly;
  logic [ZR_TR_IVL_W-1:0] csr_tr_ivl;
  logic [ZR_CMA_BEATS_W-1:0] csr_cma_beats;
  logic [ZR_R2_W-1:0] csr_cma_r2;
  logic [ZR_R2_W-1:0] csr_qpsk_r2;
  logic [ZR_R2_W-1:0] csr_qam_r2a;
  logic [ZR_R2_W-1:0] csr_qam_r2b;
  logic [ZR_R2_W-1:0] csr_qam_r2c;
  logic [ZR_R2_W-1:0] csr_qam_thr_lo;
  logic [ZR_R2_W-1:0] csr_qam_thr_hi;
  logic [ZR_MSEL_W-1:0] csr_upd_msel;
  logic [ZR_STEP_W-1:0] csr_upd_step;
  logic [ZR_NFILT-1:0] csr_upd_freeze;
  logic [ZR_LEAK_W-1:0] csr_upd_leak;
  logic [ZR_TAP_W-1:0] csr_upd_spike;
  logic csr_foe_en;
  logic [ZR_FOE_AVG_W-1:0] csr_foe_avg;
  logic [ZR_FOE_ALPHA_W-1:0] csr_foe_alpha;
  logic csr_cpr_en;
  logic [ZR_SLIP_THR_W-1:0] csr_slip_thr;
  logic [ZR_LLR_SCALE_W-1:0] csr_llr_scale;
  logic csr_snap;
  logic [6:0] csr_tap_addr;
  logic csr_tap_we;
  logic [31:0] csr_tap_wdata;

  // Inputs from the units
  logic [31:0] upd_tap_rdata;
  logic [15:0] upd_snap_seq = 16'h1234;
  logic [ZR_EPOCH_W-1:0] upd_epoch = 5'h15;
  logic [7:0] upd_sat_cnt = '0;
  logic [ZR_POW_W-1:0] fe_pow = 24'hABCDEF;
  logic [ZR_SB_W-1:0] fe_sb;
  logic tr_sat = 1'b0;
  logic [15:0] tr_fine = 16'hF00D;
  logic err_rde = 1'b0;
  logic [ZR_FOE_FREQ_W-1:0] foe_freq = 16'h8001;
  logic [7:0] cpr_slip_cnt = '0;
  logic [63:0] cpr_slip_idx = 64'h0123_4567_89AB_CDEF;
  logic [ZR_SB_W-1:0] dmap_sb;

  // Monitor settings and inputs
  logic csr_llr_auto;
  logic [ZR_MON_BLK_W-1:0] csr_mon_blk;
  logic csr_mon_los_en;
  logic csr_mon_sing_en;
  logic [ZR_MON_CNT_W-1:0] csr_mon_lock_n;
  logic [ZR_MON_CNT_W-1:0] csr_mon_unlock_n;
  logic [ZR_MON_THR_W-1:0] csr_mon_los_lo;
  logic [ZR_MON_THR_W-1:0] csr_mon_los_hi;
  logic [ZR_MON_BEATS_W-1:0] csr_mon_los_on;
  logic [ZR_MON_BEATS_W-1:0] csr_mon_los_off;
  logic [ZR_MON_RATIO_W-1:0] csr_mon_eq_thr;
  logic [ZR_MON_RATIO_W-1:0] csr_mon_slip_max;
  logic [ZR_MON_THR_W-1:0] csr_mon_tr_thr;
  logic [ZR_MON_RATIO_W-1:0] csr_mon_sing_thr;
  logic [ZR_MON_BEATS_W-1:0] csr_mon_sing_hold;
  logic [ZR_MON_RATIO_W-1:0] csr_mon_llr_gain;
  logic [ZR_LLR_SCALE_W-1:0] mon_llr_scale = 8'd32;
  logic mon_los = 1'b0;
  logic mon_sing_req = 1'b0;
  logic [ZR_MON_SNR_W-1:0] mon_snr_x = '0;
  logic [ZR_MON_SNR_W-1:0] mon_snr_y = '0;
  logic [ZR_MON_POW_W-1:0] mon_err_pow_x = '0;
  logic [ZR_MON_POW_W-1:0] mon_err_pow_y = '0;
  logic [ZR_MON_POW_W-1:0] mon_sig_pow_x = '0;
  logic [ZR_MON_POW_W-1:0] mon_sig_pow_y = '0;
  logic [16-1:0] mon_tr_act = '0;
  logic [16-1:0] mon_blk_slips = '0;
  logic [ZR_MON_SNR_W-1:0] mon_snr_seq = '0;
  logic mon_eq_lock = 1'b0;
  logic mon_car_lock = 1'b0;
  logic mon_tim_lock = 1'b0;
  logic mon_sing_hold = 1'b1;
  logic mon_snr_stb = 1'b0;

  zr_csr dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .pready           (pready),
      .prdata           (prdata),
      .pslverr          (pslverr),
      .irq              (irq),
      .csr_sb           (csr_sb),
      .csr_fmt          (csr_fmt),
      .csr_dc_en        (csr_dc_en),
      .csr_dc_shift     (csr_dc_shift),
      .csr_tr_en        (csr_tr_en),
      .csr_tr_kp        (csr_tr_kp),
      .csr_tr_ki        (csr_tr_ki),
      .csr_tr_dly       (csr_tr_dly),
      .csr_tr_ivl       (csr_tr_ivl),
      .csr_cma_beats    (csr_cma_beats),
      .csr_cma_r2       (csr_cma_r2),
      .csr_qpsk_r2      (csr_qpsk_r2),
      .csr_qam_r2a      (csr_qam_r2a),
      .csr_qam_r2b      (csr_qam_r2b),
      .csr_qam_r2c      (csr_qam_r2c),
      .csr_qam_thr_lo   (csr_qam_thr_lo),
      .csr_qam_thr_hi   (csr_qam_thr_hi),
      .csr_upd_msel     (csr_upd_msel),
      .csr_upd_step     (csr_upd_step),
      .csr_upd_freeze   (csr_upd_freeze),
      .csr_upd_leak     (csr_upd_leak),
      .csr_upd_spike    (csr_upd_spike),
      .csr_foe_en       (csr_foe_en),
      .csr_foe_avg      (csr_foe_avg),
      .csr_foe_alpha    (csr_foe_alpha),
      .csr_cpr_en       (csr_cpr_en),
      .csr_slip_thr     (csr_slip_thr),
      .csr_llr_scale    (csr_llr_scale),
      .csr_snap         (csr_snap),
      .csr_tap_addr     (csr_tap_addr),
      .csr_tap_we       (csr_tap_we),
      .csr_tap_wdata    (csr_tap_wdata),
      .upd_tap_rdata    (upd_tap_rdata),
      .upd_snap_seq     (upd_snap_seq),
      .upd_epoch        (upd_epoch),
      .upd_sat_cnt      (upd_sat_cnt),
      .fe_pow           (fe_pow),
      .fe_sb            (fe_sb),
      .fe_sat           ('0),
      .tr_sat           (tr_sat),
      .tr_fine          (tr_fine),
      .err_rde          (err_rde),
      .foe_freq         (foe_freq),
      .cpr_slip_cnt     (cpr_slip_cnt),
      .cpr_slip_idx     (cpr_slip_idx),
      .dmap_sb          (dmap_sb),
      .csr_llr_auto     (csr_llr_auto),
      .csr_mon_blk      (csr_mon_blk),
      .csr_mon_los_en   (csr_mon_los_en),
      .csr_mon_sing_en  (csr_mon_sing_en),
      .csr_mon_lock_n   (csr_mon_lock_n),
      .csr_mon_unlock_n (csr_mon_unlock_n),
      .csr_mon_los_lo   (csr_mon_los_lo),
      .csr_mon_los_hi   (csr_mon_los_hi),
      .csr_mon_los_on   (csr_mon_los_on),
      .csr_mon_los_off  (csr_mon_los_off),
      .csr_mon_eq_thr   (csr_mon_eq_thr),
      .csr_mon_slip_max (csr_mon_slip_max),
      .csr_mon_tr_thr   (csr_mon_tr_thr),
      .csr_mon_sing_thr (csr_mon_sing_thr),
      .csr_mon_sing_hold(csr_mon_sing_hold),
      .csr_mon_llr_gain (csr_mon_llr_gain),
      .mon_llr_scale    (mon_llr_scale),
      .mon_los          (mon_los),
      .mon_sing_req     (mon_sing_req),
      .mon_snr_x        (mon_snr_x),
      .mon_snr_y        (mon_snr_y),
      .mon_err_pow_x    (mon_err_pow_x),
      .mon_err_pow_y    (mon_err_pow_y),
      .mon_sig_pow_x    (mon_sig_pow_x),
      .mon_sig_pow_y    (mon_sig_pow_y),
      .mon_tr_act       (mon_tr_act),
      .mon_blk_slips    (mon_blk_slips),
      .mon_snr_seq      (mon_snr_seq),
      .mon_eq_lock      (mon_eq_lock),
      .mon_car_lock     (mon_car_lock),
      .mon_tim_lock     (mon_tim_lock),
      .mon_sing_hold    (mon_sing_hold),
      .mon_snr_stb      (mon_snr_stb)
  );

  bind zr_csr zr_csr_chk u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .csr_sb(csr_sb),
      .dmap_sb(dmap_sb),
      .csr_snap(csr_snap),
      .csr_tap_we(csr_tap_we),
      .locked(locked),
      .cmt_idx({cmt_idx_hi_q, cmt_idx_lo_q}),
      .upd_msel(csr_upd_msel),
      .settings(512'({
        cmt_idx_hi_q,
        cmt_idx_lo_q,
        csr_fmt,
        csr_dc_en,
        csr_dc_shift,
        csr_tr_en,
        csr_tr_kp,
        csr_tr_ki,
        csr_tr_dly,
        csr_tr_ivl,
        csr_cma_beats,
        csr_cma_r2,
        csr_qpsk_r2,
        csr_qam_r2a,
        csr_qam_r2b,
        csr_qam_r2c,
        csr_qam_thr_lo,
        csr_qam_thr_hi,
        csr_upd_msel,
        csr_upd_step,
        csr_upd_freeze,
        csr_upd_leak,
        csr_upd_spike,
        csr_foe_en,
        csr_foe_avg,
        csr_foe_alpha,
        csr_cpr_en,
        csr_slip_thr,
        csr_llr_scale,
        csr_llr_auto,
        csr_mon_blk,
        csr_mon_los_en,
        csr_mon_sing_en,
        csr_mon_lock_n,
        csr_mon_unlock_n,
        csr_mon_los_lo,
        csr_mon_los_hi,
        csr_mon_los_on,
        csr_mon_los_off,
        csr_mon_eq_thr,
        csr_mon_slip_max,
        csr_mon_tr_thr,
        csr_mon_sing_thr,
        csr_mon_sing_hold,
        csr_mon_llr_gain
      })),
      .mon_los(mon_los)
  );

  // Snapshot buffer model: a pattern of the word index
  assign upd_tap_rdata = {csr_tap_addr, 9'h0AA, csr_tap_addr, 9'h155};

  // Pipeline model between csr_sb and fe_sb, dmap_sb
  logic [ZR_SB_W-1:0] pipe[PIPE_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < PIPE_LAT; i++) pipe[i] <= '0;
    end else begin
      pipe[0] <= csr_sb;
      for (int i = 1; i < PIPE_LAT; i++) pipe[i] <= pipe[i-1];
    end
  end

  // The commit gap test returns the marker early, as no full block can
  bit early_dmap = 1'b0;

  assign fe_sb   = pipe[ZR_LAT_FE-1];
  assign dmap_sb = early_dmap ? pipe[EARLY_LAT-1] : pipe[PIPE_LAT-1];

  // Bookkeeping
  int errors = 0;
  int cycle = 0;
  int idle_max = 3;
  bit fixed_timing = 1'b0;

  function automatic void fail(string message);
    errors++;
    $display("csr: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Beat index and marker scoreboard
  logic [63:0] next_idx = '0;
  bit idx_jump = 1'b0;
  logic [63:0] idx_jump_value = '0;
  bit exp_active = 1'b0;
  logic [63:0] exp_s = '0;
  bit exp_pre = 1'b0;
  int cmt_count = 0;
  int scmt_count = 0;
  int scmt_cycle = -1;
  int cmt_cycle = -1;
  bit reacq_pending = 1'b0;
  logic [63:0] reacq_idx = '0;
  int reacq_count = 0;
  int drain_cycle = -1;
  int done_cycle = -1;
  int snap_cycle = -1;
  int snap_count = 0;
  int tap_we_count = 0;
  int snap_commands = 0;
  int tap_writes = 0;
  logic [6:0] tap_we_addr = '0;
  logic [31:0] tap_we_data = '0;
  int tap_we_cycle = -1;
  logic [63:0] sum_tap_sat = '0;
  logic [63:0] sum_tr_sat = '0;
  logic [63:0] sum_slip = '0;
  bit car_last = 1'b0;
  bit car_acquired = 1'b0;
  bit los_d1 = 1'b0;
  bit los_d2 = 1'b0;
  bit los_carry = 1'b0;
  bit reacq_prev = 1'b0;
  logic [63:0] sym_count = '0;
  logic [63:0] reacq_runs = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_idx = '0;
      exp_active = 1'b0;
      reacq_pending = 1'b0;
      los_d1 = 1'b0;
      los_d2 = 1'b0;
      los_carry = 1'b0;
      reacq_prev = 1'b0;
      sym_count = '0;
      reacq_runs = '0;
      car_last = 1'b0;
      car_acquired = 1'b0;
    end else begin
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("TEST FAIL: watchdog after %0d cycles", cycle);
        $finish;
      end
      if (csr_sb[ZR_SB_VLD]) begin
        check_beat(next_idx);
        next_idx = idx_jump ? idx_jump_value : next_idx + 64'(L);
        idx_jump = 1'b0;
      end else if (csr_sb != '0) begin
        fail($sformatf("sideband 0x%0h without vld", csr_sb));
      end
      if (dmap_sb[ZR_SB_VLD] && dmap_sb[ZR_SB_CMT]) drain_cycle = cycle;
      if (dut.seq_done) done_cycle = cycle;
      if (csr_snap) begin
        snap_count++;
        snap_cycle = cycle;
      end
      if (csr_tap_we) begin
        tap_we_count++;
        tap_we_cycle = cycle;
        tap_we_addr  = csr_tap_addr;
        tap_we_data  = csr_tap_wdata;
      end
      sum_tap_sat += 64'(upd_sat_cnt);
      sum_tr_sat += 64'(tr_sat);
      if (car_acquired) sum_slip += 64'(cpr_slip_cnt);
      if (dmap_sb[ZR_SB_VLD] && dmap_sb[ZR_SB_REACQ]) car_acquired = 1'b0;
      else if (mon_car_lock && !car_last) car_acquired = 1'b1;
      car_last = mon_car_lock;
      if (dmap_sb[ZR_SB_VLD]) sym_count += 64'(L);
      los_d2 = los_d1;
      los_d1 = mon_los;
    end
  end

  // Compare one beat's markers with the commit in flight
  function automatic void check_beat(logic [63:0] idx);
    logic [63:0] point;
    bit want_cmt;
    bit want_scmt;
    bit want_reacq;
    int want_off;
    int want_soff;
    point = 2 * exp_s - 64'(SAMPLE_BACK);
    want_cmt = exp_active && idx <= exp_s && exp_s < idx + 64'(L);
    want_scmt = exp_active && 2 * idx <= point && point < 2 * idx + 64'(2 * L);
    want_off = want_cmt ? int'(exp_s - idx) : 0;
    want_soff = want_scmt ? int'(point - 2 * idx) : 0;
    if (csr_sb[ZR_SB_CMT] != want_cmt || int'(csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]) != want_off)
      fail($sformatf(
           "beat %0d: cmt %0d off %0d, want %0d off %0d",
           idx,
           csr_sb[ZR_SB_CMT],
           csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W],
           want_cmt,
           want_off
           ));
    if (csr_sb[ZR_SB_SCMT] != want_scmt || int'(csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]) != want_soff)
      fail($sformatf(
           "beat %0d: scmt %0d soff %0d, want %0d soff %0d",
           idx,
           csr_sb[ZR_SB_SCMT],
           csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W],
           want_scmt,
           want_soff
           ));
    if (csr_sb[ZR_SB_PRE] != (want_cmt && exp_pre))
      fail($sformatf("beat %0d: pre %0d, want %0d", idx, csr_sb[ZR_SB_PRE], want_cmt && exp_pre));
    if (csr_sb[ZR_SB_CMT]) begin
      cmt_count++;
      cmt_cycle = cycle;
    end
    if (csr_sb[ZR_SB_SCMT]) begin
      scmt_count++;
      scmt_cycle = cycle;
    end

    // Reacquisition moves off the commit beat
    want_reacq = 1'b0;
    if (reacq_pending && idx == reacq_idx) begin
      if (csr_sb[ZR_SB_CMT]) begin
        reacq_idx = reacq_idx + 64'(L);
      end else begin
        want_reacq = 1'b1;
        reacq_pending = 1'b0;
      end
    end
    // Loss of signal two cycles earlier sets reacq, and a commit beat passes it on
    if (los_d2 || los_carry) begin
      if (csr_sb[ZR_SB_CMT]) begin
        los_carry = 1'b1;
      end else begin
        want_reacq = 1'b1;
        los_carry  = 1'b0;
        if (reacq_pending && idx == reacq_idx) reacq_pending = 1'b0;
      end
    end
    if (csr_sb[ZR_SB_REACQ] != want_reacq)
      fail($sformatf("beat %0d: reacq %0d, want %0d", idx, csr_sb[ZR_SB_REACQ], want_reacq));
    if (csr_sb[ZR_SB_REACQ]) reacq_count++;

    // A reacquisition counts once per run of reacq beats
    if (csr_sb[ZR_SB_REACQ] && !reacq_prev) reacq_runs++;
    if (!csr_sb[ZR_SB_CMT]) reacq_prev = csr_sb[ZR_SB_REACQ];
  endfunction

  // pready must stay low through reset
  always @(negedge clk) begin
    if (!rst_n && pready) fail("pready high in reset");
    if (!rst_n && irq) fail("irq high in reset");
  end

  // APB transfer with random idle cycles
  task automatic apb(input bit write, input int unsigned addr, input int unsigned data,
                     input bit [3:0] strb, output int unsigned rdata, output bit err);
    int idle;
    idle = fixed_timing ? 0 : int'($urandom_range(0, idle_max));
    repeat (idle) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr[11:0];
    pwdata = write ? data : $urandom;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    #1;
    while (!pready) begin
      @(negedge clk);
      #1;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_strb(input int unsigned addr, input int unsigned data, input bit [3:0] strb,
                            input bit want_err = 1'b0);
    int unsigned rdata;
    bit err;
    apb(1'b1, addr, data, strb, rdata, err);
    if (!err && addr == ZR_CMD && strb[0] && (data & ZR_CMD_SNAP)) snap_commands++;
    if (!err && tap_word(addr)) tap_writes++;
    if (err != want_err)
      fail($sformatf(
           "write 0x%03h = 0x%08h strb %b: pslverr %0d, want %0d", addr, data, strb, err, want_err
           ));
  endtask

  task automatic write(input int unsigned addr, input int unsigned data, input bit want_err = 1'b0);
    write_strb(addr, data, 4'hF, want_err);
  endtask

  task automatic read(input int unsigned addr, output int unsigned data, input bit want_err = 1'b0);
    bit err;
    apb(1'b0, addr, 0, 4'h0, data, err);
    if (err != want_err) fail($sformatf("read 0x%03h: pslverr %0d, want %0d", addr, err, want_err));
  endtask

  task automatic expect_read(input int unsigned addr, input int unsigned want,
                             input int unsigned mask = 32'hFFFF_FFFF);
    int unsigned data;
    read(addr, data);
    if ((data & mask) != (want & mask))
      fail($sformatf("read 0x%03h = 0x%08h, want 0x%08h (mask 0x%08h)", addr, data, want, mask));
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_beats_seen(input logic [63:0] idx);
    if (next_idx > idx) fail($sformatf("beat %0d already passed, now at %0d", idx, next_idx));
    while (next_idx < idx) @(negedge clk);
  endtask

  task automatic apply_reset(input int cycles);
    #3 rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    @(posedge clk);
    #1 rst_n = 1'b1;
    @(negedge clk);
  endtask

  // Commit tasks
  task automatic set_index(input logic [63:0] s);
    write(ZR_CMT_IDX_LO, s[31:0]);
    write(ZR_CMT_IDX_HI, s[63:32]);
  endtask

  task automatic arm(input logic [63:0] s, input bit pre, input bit want_err = 1'b0);
    set_index(s);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_ARM | (pre ? ZR_CMT_CTRL_PRE : 0), want_err);
    if (!want_err) begin
      exp_s = s;
      exp_pre = pre;
      exp_active = 1'b1;
    end
  endtask

  task automatic wait_done(input int limit = 2000);
    int unsigned status;
    int waited;
    waited = 0;
    do begin
      read(ZR_STATUS, status);
      waited++;
      if (waited > limit) begin
        fail("commit did not complete");
        return;
      end
    end while (status & ZR_STATUS_LOCKED);
    exp_active = 1'b0;
    if (!(status & ZR_STATUS_DONE)) fail($sformatf("STATUS 0x%08h without DONE", status));
  endtask

  function automatic logic [63:0] beat_ahead(input int beats, input int offset);
    return next_idx + 64'(beats * L + offset);
  endfunction

  // Force the index counters to a new value at the next edge
  task automatic jump_index(input logic [63:0] value);
    logic [63:0] lead;
    lead = value + 64'(LEAD);
    force dut.u_seq.u_in_idx.low_q = value[31:0];
    force dut.u_seq.u_in_idx.high_q = value[63:32];
    force dut.u_seq.u_lead_idx.low_q = lead[31:0];
    force dut.u_seq.u_lead_idx.high_q = lead[63:32];
    #1;
    release dut.u_seq.u_in_idx.low_q;
    release dut.u_seq.u_in_idx.high_q;
    release dut.u_seq.u_lead_idx.low_q;
    release dut.u_seq.u_lead_idx.high_q;
    idx_jump_value = value;
    idx_jump = 1'b1;
    @(negedge clk);
  endtask

  // Register table from the C header
  int reg_count;
  int unsigned upd_ctrl_reset;

  function automatic int unsigned live_value(input string name);
    case (name)
      "SLIP_IDX_LO": return cpr_slip_idx[31:0];
      "TR_FINE": return 32'(tr_fine);
      "FOE_FREQ": return 32'(foe_freq);
      "SNAP_SEQ": return 32'(upd_snap_seq);
      "TAP_EPOCH": return 32'(upd_epoch);
      default: return 32'hDEAD_BEEF;
    endcase
  endfunction

  function automatic int table_index(input int unsigned addr);
    for (int i = 0; i < reg_count; i++) if (zr_reg_addr(i) == addr) return i;
    return -1;
  endfunction

  function automatic int unsigned tap_addr(input int index);
    return ZR_TAP_BASE + 4 * index;
  endfunction

  // First index of the beat that holds symbol x, counted from the next beat
  function automatic logic [63:0] beat_of(input logic [63:0] x);
    return next_idx + ((x - next_idx) / 64'(L)) * 64'(L);
  endfunction

  function automatic bit tap_word(input int unsigned addr);
    return addr >= ZR_TAP_BASE && addr < ZR_TAP_BASE + 4 * ZR_TAP_WORDS;
  endfunction

  //--------------------------------------------------------------------------
  // Tests

  task automatic test_reset_values();
    int unsigned data;
    $display("csr: reset values of %0d registers from the header", reg_count);
    for (int i = 0; i < reg_count; i++) begin
      int unsigned want;
      want = (zr_reg_flags(i) & ZR_FLAG_LIVE) ? live_value(zr_reg_name(i)) : zr_reg_reset(i);
      if (zr_reg_name(i) == "FE_POW") want = fe_pow;
      if (zr_reg_name(i) == "SLIP_IDX_HI") want = cpr_slip_idx[63:32];

      // The running index is checked exactly in test_index
      if (zr_reg_name(i) == "INDEX_LO" || zr_reg_name(i) == "CNT_SYM_LO") begin
        read(zr_reg_addr(i), data);
        continue;
      end
      read(zr_reg_addr(i), data);
      if (data != want)
        fail($sformatf(
             "%s at 0x%03h reads 0x%08h, want 0x%08h", zr_reg_name(i), zr_reg_addr(i), data, want));
      if ((data & ~zr_reg_bits(i)) != 0)
        fail($sformatf("%s sets bits outside 0x%08h", zr_reg_name(i), zr_reg_bits(i)));
    end
  endtask

  task automatic test_address_map();
    int unsigned data;
    int mapped;
    $display("csr: every word address, mapped or refused");
    mapped = 0;
    fixed_timing = 1'b1;
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      bit known;
      known = table_index(addr) >= 0 || tap_word(addr);
      read(addr, data, !known);
      if (!known && data != 0)
        fail($sformatf("refused read of 0x%03h returned 0x%08h", addr, data));
      if (known) mapped++;
    end
    for (int unsigned addr = 0; addr < 4096; addr += 4) begin
      if (table_index(addr) < 0 && !tap_word(addr)) write(addr, 32'hFFFF_FFFF, 1'b1);
    end
    fixed_timing = 1'b0;
    if (mapped != reg_count + ZR_TAP_WORDS)
      fail($sformatf("%0d mapped words, want %0d", mapped, reg_count + ZR_TAP_WORDS));

    // Byte address bits 1:0 are ignored
    expect_read(ZR_ID + 1, ZR_ID_VALUE);
    expect_read(ZR_ID + 3, ZR_ID_VALUE);
  endtask

  task automatic test_access_types();
    int unsigned data;
    int unsigned value;
    $display("csr: access types and byte strobes");
    for (int i = 0; i < reg_count; i++) begin
      int unsigned addr;
      int unsigned bits;
      int unsigned previous;
      addr = zr_reg_addr(i);
      bits = zr_reg_bits(i);
      case (zr_reg_access(
          i
      ))
        ZR_ACC_RO: begin
          read(addr, previous);
          write(addr, ~previous, 1'b1);
          if (!(zr_reg_flags(
                  i
              ) & ZR_FLAG_LIVE) && zr_reg_name(
                  i
              ) != "INDEX_LO" && zr_reg_name(
                  i
              ) != "CNT_SYM_HI")
            expect_read(addr, previous);
        end
        ZR_ACC_RW: begin
          if (addr == ZR_UPD_CTRL) continue;
          value = $urandom & bits;
          write(addr, $urandom & ~bits | value);
          expect_read(addr, value);

          // Merge one random strobe pattern
          for (int k = 0; k < 2; k++) begin
            bit [3:0] strb;
            int unsigned other;
            int unsigned mask;
            strb  = 4'($urandom);
            other = $urandom;
            mask  = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
            write_strb(addr, other, strb);
            value = ((value & ~mask) | (other & mask)) & bits;
            expect_read(addr, value);
          end
          write(addr, zr_reg_reset(i));
        end
        ZR_ACC_WO: begin
          expect_read(addr, 0);
        end
        default: begin
        end
      endcase
    end

    // Settings outputs follow the shadow registers
    write(ZR_TR_CTRL, 32'h0013_0A00);
    if (csr_tr_en !== 1'b0 || csr_tr_kp !== 5'h0A || csr_tr_ki !== 5'h13)
      fail("csr_tr_* do not follow TR_CTRL");
    write(ZR_ERR_QAM_THR_HI, 32'h0000_1357);
    if (csr_qam_thr_hi !== 16'h1357) fail("csr_qam_thr_hi does not follow ERR_QAM_THR_HI");
    write(ZR_TR_CTRL, ZR_TR_CTRL_RESET);
    write(ZR_ERR_QAM_THR_HI, ZR_ERR_QAM_THR_HI_RESET);
  endtask

  task automatic test_msel();
    $display("csr: update-lane count m = 2^MSEL against %0d update lanes", ZR_UPD_LANES);
    for (int msel = 0; msel < 4; msel++) begin
      bit refused;
      refused = (1 << msel) > ZR_UPD_LANES;
      write(ZR_UPD_CTRL, 32'h0000_0500 | msel, refused);
      expect_read(ZR_UPD_CTRL, refused ? upd_ctrl_reset : (32'h0000_0500 | msel));
      if (refused && csr_upd_msel != upd_ctrl_reset[1:0]) fail("refused MSEL reached csr_upd_msel");
      write(ZR_UPD_CTRL, upd_ctrl_reset);
    end

    // An MSEL byte with its strobe low is not checked
    write_strb(ZR_UPD_CTRL, 32'h0000_0703, 4'b0010);
    expect_read(ZR_UPD_CTRL, upd_ctrl_reset & 32'hFFFF_00FF | 32'h0000_0700);
    write(ZR_UPD_CTRL, upd_ctrl_reset);
  endtask

  task automatic test_index();
    int unsigned low;
    logic [63:0] want;
    $display("csr: input index and its high-word latch");
    fixed_timing = 1'b1;
    want = next_idx + 64'(2 * L);
    read(ZR_INDEX_LO, low);
    if (low != want[31:0]) fail($sformatf("INDEX_LO 0x%08h, want 0x%08h", low, want[31:0]));
    fixed_timing = 1'b0;

    // Cross the 32-bit boundary of the split counter
    jump_index(64'h0000_0007_0000_0000 - 64'(8 * L));
    wait_cycles(3);
    fixed_timing = 1'b1;
    want = next_idx + 64'(2 * L);
    read(ZR_INDEX_LO, low);
    fixed_timing = 1'b0;
    if (low != want[31:0]) fail($sformatf("INDEX_LO 0x%08h, want 0x%08h", low, want[31:0]));
    wait_cycles(10);
    expect_read(ZR_INDEX_HI, want[63:32]);
    wait_cycles(4);
    fixed_timing = 1'b1;
    want = next_idx + 64'(2 * L);
    read(ZR_INDEX_LO, low);
    fixed_timing = 1'b0;
    if (low != want[31:0]) fail($sformatf("INDEX_LO 0x%08h, want 0x%08h", low, want[31:0]));
    expect_read(ZR_INDEX_HI, want[63:32]);
    if (want[63:32] != 32'h7) fail($sformatf("index 0x%016h did not cross into word 7", want));
  endtask

  task automatic check_commit_status(input int unsigned want_int);
    int unsigned data;
    read(ZR_INT_STATUS, data);
    if ((data & (ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL)) != want_int)
      fail($sformatf("INT_STATUS 0x%08h, want commit bits 0x%0h", data, want_int));
    write(ZR_INT_STATUS, ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL);
  endtask

  task automatic test_commit(input int offset, input bit pre);
    logic [63:0] s;
    int unsigned status;
    int unsigned data;
    int cmts;
    int scmts;
    if (pre) $display("csr: commit at lane offset %0d with preload", offset);
    else $display("csr: commit at lane offset %0d", offset);
    cmts = cmt_count;
    scmts = scmt_count;
    s = beat_ahead(25, offset);
    arm(s, pre);
    read(ZR_STATUS, status);
    if ((status & 32'h5F) != (ZR_STATUS_ARMED | ZR_STATUS_LOCKED | (pre ? ZR_STATUS_PRE : 0)))
      fail($sformatf("STATUS 0x%08h after arm", status));

    // Locked bank refuses settings, tap writes and a second arm
    write(ZR_FE_CTRL, 32'h0000_0300, 1'b1);
    write(ZR_MON_LOS_THR, 32'h0001_0001, 1'b1);
    write(ZR_DMAP_CTRL, 32'h0000_0010, 1'b1);
    write(ZR_CMT_IDX_LO, 32'h1, 1'b1);
    write(ZR_TAP_BASE + 8, 32'h1111_2222, 1'b1);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_ARM, 1'b1);
    read(ZR_STATUS, status);
    if (!(status & ZR_STATUS_ARM_REFUSED)) fail("ARM_REFUSED not set by an arm in flight");
    check_commit_status(ZR_INT_CMT_FAIL);
    expect_read(ZR_FE_CTRL, ZR_FE_CTRL_RESET);
    expect_read(ZR_MON_LOS_THR, ZR_MON_LOS_THR_RESET);
    expect_read(ZR_DMAP_CTRL, ZR_DMAP_CTRL_RESET);
    expect_read(ZR_CMT_IDX_LO, s[31:0]);

    wait_done();
    if (cmt_count != cmts + 1 || scmt_count != scmts + 1)
      fail($sformatf(
           "%0d cmt and %0d scmt markers, want one each", cmt_count - cmts, scmt_count - scmts));
    check_commit_status(ZR_INT_CMT_DONE);

    // Unlocked again
    write(ZR_FE_CTRL, 32'h0000_0300);
    expect_read(ZR_FE_CTRL, 32'h0000_0300);
    write(ZR_FE_CTRL, ZR_FE_CTRL_RESET);
  endtask

  task automatic test_lead();
    logic [63:0] s;
    int unsigned status;
    $display("csr: arm lead of %0d symbols", LEAD);

    // One symbol short of the lead
    fixed_timing = 1'b1;
    s = next_idx + 64'(6 * L + LEAD - 1);
    arm(s, 1'b0, 1'b1);
    fixed_timing = 1'b0;
    read(ZR_STATUS, status);
    if ((status & (ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED)) != ZR_STATUS_ARM_REFUSED)
      fail($sformatf("STATUS 0x%08h after a late arm", status));
    check_commit_status(ZR_INT_CMT_FAIL);

    // Exactly the lead
    fixed_timing = 1'b1;
    s = next_idx + 64'(6 * L + LEAD);
    arm(s, 1'b1);
    fixed_timing = 1'b0;
    read(ZR_STATUS, status);
    if ((status & (ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED)) != ZR_STATUS_LOCKED)
      fail($sformatf("STATUS 0x%08h after an arm at the lead", status));
    wait_done();
    check_commit_status(ZR_INT_CMT_DONE);

    // An index in the past
    arm(64'd0, 1'b0, 1'b1);
    check_commit_status(ZR_INT_CMT_FAIL);
  endtask

  task automatic test_next_boundary();
    logic [63:0] s;
    int unsigned low;
    int unsigned high;
    $display("csr: arm at the next beat boundary");
    set_index(64'd0);
    fixed_timing = 1'b1;
    s = next_idx + 64'(2 * L + LEAD);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT);
    fixed_timing = 1'b0;
    exp_s = s;
    exp_pre = 1'b0;
    exp_active = 1'b1;
    read(ZR_CMT_IDX_LO, low);
    read(ZR_CMT_IDX_HI, high);
    if ({high, low} != s) fail($sformatf("CMT_IDX 0x%08h%08h, want 0x%016h", high, low, s));
    wait_done();
    check_commit_status(ZR_INT_CMT_DONE);
  endtask

  task automatic test_cancel();
    logic [63:0] s;
    int unsigned status;
    int unsigned previous;
    int cmts;
    $display("csr: cancel ahead of the first marker");

    // Nothing in flight
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_CANCEL, 1'b1);
    read(ZR_STATUS, status);
    if (!(status & ZR_STATUS_CANCEL_REFUSED)) fail("CANCEL_REFUSED not set with nothing in flight");

    // ARM and CANCEL together change nothing
    read(ZR_STATUS, previous);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_CANCEL, 1'b1);
    read(ZR_STATUS, status);
    if (status != previous) fail($sformatf("STATUS 0x%08h after ARM with CANCEL", status));

    // Strobe low: no command
    write_strb(ZR_CMT_CTRL, ZR_CMT_CTRL_ARM, 4'b1110);
    read(ZR_STATUS, status);
    if (status & ZR_STATUS_LOCKED) fail("arm acted with pstrb[0] low");

    cmts = cmt_count + scmt_count;
    s = beat_ahead(30, 3);
    arm(s, 1'b1);
    wait_cycles(5);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_CANCEL);
    exp_active = 1'b0;
    read(ZR_STATUS, status);
    if ((status & 32'h67) != 0) fail($sformatf("STATUS 0x%08h after a cancel", status));
    check_commit_status(ZR_INT_CMT_FAIL);
    write(ZR_FE_CTRL, 32'h0000_0301);
    write(ZR_FE_CTRL, ZR_FE_CTRL_RESET);
    while (next_idx < beat_of(s) + 64'(8 * L)) @(negedge clk);
    if (cmt_count + scmt_count != cmts) fail("marker set after a cancel");
  endtask

  // Cancel with its access edge a number of edges after the scmt edge
  task automatic test_cancel_at(input int offset, input int edges_after);
    logic [63:0] s;
    logic [63:0] point;
    logic [63:0] scmt_beat;
    int unsigned rdata;
    bit err;
    bit want_ok;
    $display("csr: cancel %0d edges from the scmt edge, offset %0d", edges_after, offset);
    s = beat_ahead(30, offset);
    point = 2 * s - 64'(SAMPLE_BACK);
    scmt_beat = beat_of(point / 2);
    arm(s, 1'b0);
    want_ok = edges_after < 0;

    // The access edge sets the beat shown two cycles after the setup cycle
    wait_beats_seen(scmt_beat + 64'(edges_after * L) - 64'(2 * L));
    fixed_timing = 1'b1;
    apb(1'b1, ZR_CMT_CTRL, ZR_CMT_CTRL_CANCEL, 4'hF, rdata, err);
    fixed_timing = 1'b0;
    if (err == want_ok) fail($sformatf("cancel pslverr %0d, want %0d", err, !want_ok));
    if (want_ok) begin
      exp_active = 1'b0;
      check_commit_status(ZR_INT_CMT_FAIL);
    end else begin
      read(ZR_STATUS, rdata);
      if (!(rdata & ZR_STATUS_CANCEL_REFUSED) || !(rdata & ZR_STATUS_LOCKED))
        fail($sformatf("STATUS 0x%08h after a refused cancel", rdata));
      wait_done();
      check_commit_status(ZR_INT_CMT_DONE);
    end
  endtask

  task automatic test_irq();
    int unsigned data;
    logic [63:0] s;
    $display("csr: interrupt status, enable and line");
    write(ZR_INT_STATUS, ZR_INT_ALL);
    expect_read(ZR_INT_STATUS, 0);
    write(ZR_INT_ENABLE, ZR_INT_CMT_DONE);
    wait_cycles(2);
    if (irq) fail("irq high with nothing pending");

    // Commit done raises irq one edge after the status
    s = beat_ahead(25, 5);
    arm(s, 1'b0);
    while (!(dmap_sb[ZR_SB_VLD] && dmap_sb[ZR_SB_CMT])) @(negedge clk);
    if (irq) fail("irq before the commit completed");
    @(negedge clk);
    if (irq) fail("irq in the cycle the status was set");
    @(negedge clk);
    if (!irq) fail("irq low one cycle after CMT_DONE");
    wait_done();

    // W1C honours the strobes
    write_strb(ZR_INT_STATUS, ZR_INT_ALL, 4'b1110);
    if (!irq) fail("W1C with pstrb[0] low cleared the status");
    write(ZR_INT_STATUS, ZR_INT_CMT_DONE);
    wait_cycles(1);
    if (irq) fail("irq still high after W1C");

    // Set wins over clear at the same edge
    write(ZR_INT_ENABLE, ZR_INT_TR_SAT);
    tr_sat = 1'b1;
    wait_cycles(2);
    tr_sat = 1'b0;
    fixed_timing = 1'b1;
    fork
      write(ZR_INT_STATUS, ZR_INT_TR_SAT);
      begin
        @(negedge clk);
        tr_sat = 1'b1;
        @(negedge clk);
        tr_sat = 1'b0;
      end
    join
    fixed_timing = 1'b0;
    expect_read(ZR_INT_STATUS, ZR_INT_TR_SAT);
    write(ZR_INT_STATUS, ZR_INT_TR_SAT);
    wait_cycles(1);
    if (irq) fail("irq high after clearing TR_SAT");

    // Each event sets its own bit
    write(ZR_INT_ENABLE, 0);
    upd_sat_cnt = 8'd2;
    @(negedge clk);
    upd_sat_cnt  = 8'd0;
    cpr_slip_cnt = 8'd1;
    @(negedge clk);
    cpr_slip_cnt = 8'd0;
    expect_read(ZR_INT_STATUS, ZR_INT_TAP_SAT);
    mon_car_lock = 1'b1;
    @(negedge clk);
    mon_car_lock = 1'b0;
    wait_cycles(2);
    cpr_slip_cnt = 8'd1;
    @(negedge clk);
    cpr_slip_cnt = 8'd0;
    write(ZR_INT_STATUS, ZR_INT_LOCK | ZR_INT_UNLOCK);
    expect_read(ZR_INT_STATUS, ZR_INT_TAP_SAT | ZR_INT_SLIP);
    clear_carrier();
    wait_cycles(2);
    if (irq) fail("irq high with every source disabled");
    write(ZR_INT_ENABLE, ZR_INT_SLIP);
    wait_cycles(2);
    if (!irq) fail("irq low with SLIP pending and enabled");
    write(ZR_INT_STATUS, ZR_INT_ALL);
    write(ZR_INT_ENABLE, 0);
  endtask

  task automatic test_commands();
    int unsigned data;
    int snaps;
    logic [63:0] s;
    $display("csr: snapshot, reacquire and counter clear");

    // Snapshot pulse in the cycle after the access edge
    snaps = snap_count;
    write(ZR_CMD, ZR_CMD_SNAP);
    if (!csr_snap) fail("csr_snap low in the cycle after the access edge");
    @(negedge clk);
    if (snap_count != snaps + 1) fail("csr_snap not exactly one cycle");
    write_strb(ZR_CMD, ZR_CMD_SNAP, 4'b0010);
    wait_cycles(2);
    if (snap_count != snaps + 1) fail("snapshot with pstrb[0] low");

    // Reacquire on the beat after the access edge
    write(ZR_CMD, ZR_CMD_REACQ);
    reacq_idx = next_idx + 64'(L);
    reacq_pending = 1'b1;
    wait_cycles(3);
    if (reacq_pending) fail("reacquisition not seen");

    // Reacquire aimed at the commit beat moves to the beat after it
    s = beat_ahead(24, 2);
    arm(s, 1'b0);
    wait_beats_seen(beat_of(s) - 64'(3 * L));
    fixed_timing = 1'b1;
    write(ZR_CMD, ZR_CMD_REACQ);
    fixed_timing = 1'b0;
    reacq_idx = next_idx + 64'(L);
    reacq_pending = 1'b1;
    if (reacq_idx != beat_of(s)) fail("reacquire test missed the commit beat");
    wait_cycles(4);
    if (reacq_pending) fail("reacquisition not seen after the commit beat");
    wait_done();
    check_commit_status(ZR_INT_CMT_DONE);
  endtask

  // Reacquire and wait for the marker on dmap_sb, which clears the carrier flag
  task automatic clear_carrier();
    write(ZR_CMD, ZR_CMD_REACQ);
    reacq_idx = next_idx + 64'(L);
    reacq_pending = 1'b1;
    wait_cycles(PIPE_LAT + 3);
    if (reacq_pending) fail("reacquisition not seen");
    if (car_acquired) fail("carrier flag of the testbench still set after the reacquisition");
  endtask

  task automatic test_counters();
    $display("csr: saturating counters");
    write(ZR_CMD, ZR_CMD_CNT_CLR);
    sum_tap_sat = '0;
    sum_tr_sat = '0;
    sum_slip = '0;
    for (int i = 0; i < 40; i++) begin
      upd_sat_cnt = 8'($urandom);
      tr_sat = 1'($urandom);
      cpr_slip_cnt = 8'($urandom_range(0, 3));
      mon_car_lock = 1'($urandom);
      @(negedge clk);
    end
    upd_sat_cnt = '0;
    tr_sat = 1'b0;
    cpr_slip_cnt = '0;
    mon_car_lock = 1'b1;
    expect_read(ZR_CNT_TAP_SAT, sum_tap_sat[31:0]);
    expect_read(ZR_CNT_TR_SAT, sum_tr_sat[31:0]);
    expect_read(ZR_CNT_SLIP, sum_slip[31:0]);
    if (sum_slip == 0) fail("no slip counted with the carrier acquired");

    // After a reacquisition the count waits for the next rising lock
    clear_carrier();
    write(ZR_CMD, ZR_CMD_CNT_CLR);
    sum_slip = '0;
    cpr_slip_cnt = 8'd3;
    wait_cycles(5);
    cpr_slip_cnt = 8'd0;
    expect_read(ZR_CNT_SLIP, 0);
    mon_car_lock = 1'b0;
    @(negedge clk);
    mon_car_lock = 1'b1;
    @(negedge clk);
    cpr_slip_cnt = 8'd2;
    @(negedge clk);
    cpr_slip_cnt = 8'd0;
    expect_read(ZR_CNT_SLIP, 2);
    write(ZR_CMD, ZR_CMD_CNT_CLR);
    expect_read(ZR_CNT_TAP_SAT, 0);
    expect_read(ZR_CNT_TR_SAT, 0);
    expect_read(ZR_CNT_SLIP, 0);

    // Saturate from just below all ones
    force dut.tap_sat_count_q = 32'hFFFF_FF80;
    force dut.tr_sat_count_q = 32'hFFFF_FFFF;
    force dut.slip_count_q = 32'hFFFF_FFFE;
    #1;
    release dut.tap_sat_count_q;
    release dut.tr_sat_count_q;
    release dut.slip_count_q;
    upd_sat_cnt = 8'hFF;
    tr_sat = 1'b1;
    cpr_slip_cnt = 8'h05;
    @(negedge clk);
    upd_sat_cnt = '0;
    tr_sat = 1'b0;
    cpr_slip_cnt = '0;
    expect_read(ZR_CNT_TAP_SAT, 32'hFFFF_FFFF);
    expect_read(ZR_CNT_TR_SAT, 32'hFFFF_FFFF);
    expect_read(ZR_CNT_SLIP, 32'hFFFF_FFFF);
    write(ZR_CMD, ZR_CMD_CNT_CLR);
    expect_read(ZR_CNT_TAP_SAT, 0);
    mon_car_lock = 1'b0;
    clear_carrier();
    write(ZR_INT_STATUS, ZR_INT_ALL);
  endtask

  task automatic test_taps();
    int unsigned data;
    int writes;
    $display("csr: tap window");
    for (int c = 0; c < ZR_TAP_WORDS; c += 1 + int'($urandom_range(0, 6))) begin
      logic [6:0] index;
      index = 7'(c);
      expect_read(tap_addr(c), {index, 9'h0AA, index, 9'h155});
    end
    expect_read(tap_addr(ZR_TAP_WORDS - 1), {
                7'(ZR_TAP_WORDS - 1), 9'h0AA, 7'(ZR_TAP_WORDS - 1), 9'h155});

    // Writes drive one csr_tap_we cycle after the access edge
    for (int k = 0; k < 6; k++) begin
      int c;
      int unsigned value;
      c = (k == 0) ? 0 : (k == 1) ? ZR_TAP_WORDS - 1 : int'($urandom_range(0, ZR_TAP_WORDS - 1));
      value = $urandom;
      writes = tap_we_count;
      write(tap_addr(c), value);
      if (!csr_tap_we || csr_tap_addr != 7'(c) || csr_tap_wdata != value)
        fail(
            $sformatf(
            "tap write %0d: we %0d addr %0d data 0x%08h", c, csr_tap_we, csr_tap_addr, csr_tap_wdata
            ));
      @(negedge clk);
      if (tap_we_count != writes + 1) fail("csr_tap_we not exactly one cycle");
    end

    // Refused: beyond word 83, partial strobes
    writes = tap_we_count;
    write(tap_addr(ZR_TAP_WORDS), 32'h1, 1'b1);
    write(tap_addr(127), 32'h1, 1'b1);
    read(tap_addr(ZR_TAP_WORDS), data, 1'b1);
    write_strb(tap_addr(3), 32'h1, 4'b0111, 1'b1);
    write_strb(tap_addr(3), 32'h1, 4'b0000, 1'b1);
    wait_cycles(2);
    if (tap_we_count != writes) fail("refused tap write drove csr_tap_we");
  endtask

  task automatic test_readouts();
    int unsigned low;
    $display("csr: monitor readouts and latches");
    expect_read(ZR_SLIP_IDX_LO, cpr_slip_idx[31:0]);
    cpr_slip_idx = 64'hFEDC_BA98_7654_3210;
    expect_read(ZR_SLIP_IDX_HI, 32'h0123_4567);
    expect_read(ZR_SLIP_IDX_LO, 32'h7654_3210);
    cpr_slip_idx = 64'h1111_2222_3333_4444;
    expect_read(ZR_SLIP_IDX_HI, 32'hFEDC_BA98);
    fe_pow = 24'h13579B;
    wait_cycles(2);
    expect_read(ZR_FE_POW, 32'h0013_579B);
    tr_fine = 16'h8123;
    foe_freq = 16'h7FFE;
    upd_snap_seq = 16'hBEEF;
    upd_epoch = 5'h0A;
    err_rde = 1'b1;
    expect_read(ZR_TR_FINE, 32'h0000_8123);
    expect_read(ZR_FOE_FREQ, 32'h0000_7FFE);
    expect_read(ZR_SNAP_SEQ, 32'h0000_BEEF);
    expect_read(ZR_TAP_EPOCH, 32'h0000_000A);
    expect_read(ZR_STATUS, ZR_STATUS_RDE, ZR_STATUS_RDE);
    err_rde = 1'b0;
    expect_read(ZR_STATUS, 0, ZR_STATUS_RDE);
  endtask

  task automatic expect_count(input int unsigned low_addr, input logic [63:0] want);
    int unsigned low;
    int unsigned high;
    read(low_addr, low);
    read(low_addr + 4, high);
    if ({high, low} != want)
      fail($sformatf("counter at 0x%03h reads 0x%08h%08h, want 0x%016h", low_addr, high, low, want
           ));
  endtask

  task automatic pulse(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic test_monitor();
    int unsigned data;
    int unsigned low;
    int unsigned high;
    logic [63:0] earlier;
    logic [63:0] later;
    $display("csr: monitor settings, estimates, status, interrupts and 64-bit counters");

    // Settings drive the csr_mon_* outputs
    write(ZR_MON_LOS_THR, 32'h0123_0045);
    write(ZR_MON_SING, 32'h0777_00C8);
    write(ZR_DMAP_CTRL, 32'h0000_0033);
    if (csr_mon_los_lo !== 16'h0045 || csr_mon_los_hi !== 16'h0123)
      fail("csr_mon_los_* do not follow MON_LOS_THR");
    if (csr_mon_sing_thr !== 8'hC8 || csr_mon_sing_hold !== 16'h0777)
      fail("csr_mon_sing_* do not follow MON_SING");
    if (csr_llr_auto !== 1'b0 || csr_llr_scale !== 8'h33) fail("DMAP_CTRL fields do not follow");
    write(ZR_MON_LOS_THR, ZR_MON_LOS_THR_RESET);
    write(ZR_MON_SING, ZR_MON_SING_RESET);
    write(ZR_DMAP_CTRL, ZR_DMAP_CTRL_RESET);
    if (csr_llr_auto !== 1'b1) fail("LLR_AUTO does not reset to 1");

    // Estimates show the monitor outputs
    mon_snr_x = 16'h1234;
    mon_snr_y = 16'h8765;
    mon_err_pow_x = 32'hDEAD_0001;
    mon_err_pow_y = 32'h0000_BEEF;
    mon_sig_pow_x = 32'h7000_0002;
    mon_sig_pow_y = 32'h0001_0003;
    mon_llr_scale = 8'hA5;
    mon_tr_act = 16'h4321;
    mon_blk_slips = 16'h0009;
    mon_snr_seq = 16'hFFFE;
    expect_read(ZR_MON_SNR_X, 32'h0000_1234);
    expect_read(ZR_MON_SNR_Y, 32'h0000_8765);
    expect_read(ZR_MON_ERR_POW_X, 32'hDEAD_0001);
    expect_read(ZR_MON_ERR_POW_Y, 32'h0000_BEEF);
    expect_read(ZR_MON_SIG_POW_X, 32'h7000_0002);
    expect_read(ZR_MON_SIG_POW_Y, 32'h0001_0003);
    expect_read(ZR_MON_LLR_SCALE, 32'h0000_00A5);
    expect_read(ZR_MON_ACT, 32'h0009_4321);
    expect_read(ZR_MON_SNR_SEQ, 32'h0000_FFFE);
    write(ZR_MON_SNR_X, 32'h0, 1'b1);
    write(ZR_CNT_SING_LO, 32'h0, 1'b1);
    write(ZR_CNT_SYM_HI, 32'h0, 1'b1);

    // Status bits follow the lock and loss-of-signal states
    write(ZR_INT_STATUS, ZR_INT_ALL);
    mon_sing_hold = 1'b0;
    mon_eq_lock   = 1'b1;
    expect_read(ZR_STATUS, ZR_STATUS_EQ_LOCK, 32'h3E00);
    mon_car_lock  = 1'b1;
    mon_tim_lock  = 1'b1;
    mon_sing_hold = 1'b1;
    expect_read(ZR_STATUS,
                ZR_STATUS_EQ_LOCK | ZR_STATUS_CAR_LOCK | ZR_STATUS_TIM_LOCK | ZR_STATUS_SING_HOLD,
                32'h3E00);

    // Lock changes, the singularity and a new estimate set their own bits
    expect_read(ZR_INT_STATUS, ZR_INT_LOCK);
    write(ZR_INT_STATUS, ZR_INT_ALL);
    mon_car_lock = 1'b0;
    wait_cycles(2);
    expect_read(ZR_INT_STATUS, ZR_INT_UNLOCK);
    write(ZR_INT_STATUS, ZR_INT_ALL);
    pulse(mon_snr_stb);
    wait_cycles(1);
    expect_read(ZR_INT_STATUS, ZR_INT_SNR);
    write(ZR_INT_ENABLE, ZR_INT_SING);
    pulse(mon_sing_req);
    wait_cycles(2);
    if (!irq) fail("irq low with SING pending and enabled");
    expect_read(ZR_INT_STATUS, ZR_INT_SNR | ZR_INT_SING);
    write(ZR_INT_STATUS, ZR_INT_ALL);
    write(ZR_INT_ENABLE, 0);
    pulse(mon_sing_req);
    pulse(mon_sing_req);
    expect_count(ZR_CNT_SING_LO, 64'd3);

    // Loss of signal: every beat carries reacq, and one reacquisition is counted
    earlier = reacq_runs;
    mon_los = 1'b1;
    wait_cycles(40);
    expect_read(ZR_STATUS, ZR_STATUS_LOS, ZR_STATUS_LOS);
    mon_los = 1'b0;
    wait_cycles(4);
    expect_read(ZR_INT_STATUS, ZR_INT_LOS | ZR_INT_LOS_END, ZR_INT_LOS | ZR_INT_LOS_END);
    write(ZR_INT_STATUS, ZR_INT_ALL);
    expect_count(ZR_CNT_LOS_LO, 64'd1);
    if (reacq_runs != earlier + 1)
      fail($sformatf("%0d reacquisition runs in a loss of signal", reacq_runs - earlier));
    expect_count(ZR_CNT_REACQ_LO, reacq_runs);

    // A host reacquisition counts once
    write(ZR_CMD, ZR_CMD_REACQ);
    reacq_idx = next_idx + 64'(L);
    reacq_pending = 1'b1;
    wait_cycles(4);
    expect_count(ZR_CNT_REACQ_LO, reacq_runs);

    // Loss of signal across a commit beat: the commit passes and reacq resumes
    begin
      logic [63:0] s;
      s = beat_ahead(24, 4);
      arm(s, 1'b1);
      wait_beats_seen(beat_of(s) - 64'(4 * L));
      mon_los = 1'b1;
      wait_beats_seen(beat_of(s) + 64'(3 * L));
      mon_los = 1'b0;
      wait_done();
      check_commit_status(ZR_INT_CMT_DONE);
    end
    expect_count(ZR_CNT_LOS_LO, 64'd2);
    expect_count(ZR_CNT_REACQ_LO, reacq_runs);
    write(ZR_INT_STATUS, ZR_INT_ALL);

    // Symbols delivered, read coherently
    fixed_timing = 1'b1;
    earlier = sym_count;
    read(ZR_CNT_SYM_LO, low);
    later = sym_count;
    fixed_timing = 1'b0;
    wait_cycles(20);
    read(ZR_CNT_SYM_HI, high);
    if ({high, low} < earlier || {high, low} > later || (low % L) != 0)
      fail($sformatf("CNT_SYM 0x%08h%08h outside %0d to %0d", high, low, earlier, later));

    // The high word is latched by the low-word read across the 32-bit carry
    force dut.u_mon.g_count[1].u_count.low_q = 32'hFFFF_FFFF;
    #1;
    release dut.u_mon.g_count[1].u_count.low_q;
    read(ZR_CNT_LOS_LO, low);
    mon_los = 1'b1;
    wait_cycles(3);
    mon_los = 1'b0;
    wait_cycles(4);
    read(ZR_CNT_LOS_HI, high);
    if (low != 32'hFFFF_FFFF || high != 0)
      fail($sformatf("CNT_LOS read 0x%08h%08h before the carry", high, low));
    expect_count(ZR_CNT_LOS_LO, 64'h0000_0001_0000_0000);
    write(ZR_INT_STATUS, ZR_INT_ALL);

    // Restore the monitor inputs
    mon_eq_lock = 1'b0;
    mon_tim_lock = 1'b0;
    mon_llr_scale = 8'd32;
    mon_snr_x = '0;
    mon_snr_y = '0;
    mon_err_pow_x = '0;
    mon_err_pow_y = '0;
    mon_sig_pow_x = '0;
    mon_sig_pow_y = '0;
    mon_tr_act = '0;
    mon_blk_slips = '0;
    mon_snr_seq = '0;
    wait_cycles(2);
    write(ZR_INT_STATUS, ZR_INT_ALL);
  endtask

  task automatic test_wide_index();
    logic [63:0] s;
    $display("csr: commits across the 32-bit boundary and far ahead");

    // Far ahead, then cancelled
    arm(next_idx + 64'h0000_0100_0000_0000, 1'b0);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_CANCEL);
    exp_active = 1'b0;
    check_commit_status(ZR_INT_CMT_FAIL);
    arm(64'hFFFF_FFFF_FFFF_FFFF, 1'b0);

    // Borrow from the high half of the distance counter
    force dut.u_seq.u_distance.high_q = 32'h1;
    force dut.u_seq.u_distance.low_q = 32'(L / 2);
    #1;
    release dut.u_seq.u_distance.high_q;
    release dut.u_seq.u_distance.low_q;
    @(negedge clk);
    if (dut.u_seq.distance != 64'h1_0000_0000 + 64'(L / 2) - 64'(L))
      fail($sformatf("distance 0x%016h after a borrow", dut.u_seq.distance));
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_CANCEL);
    exp_active = 1'b0;
    check_commit_status(ZR_INT_CMT_FAIL);

    // Low word wraps between the arm and the marker
    jump_index(64'h0000_0041_0000_0000 - 64'(40 * L));
    wait_cycles(2);
    s = 64'h0000_0041_0000_0000 + 64'(L / 2);
    arm(s, 1'b1);
    wait_done();
    check_commit_status(ZR_INT_CMT_DONE);

    // High word one below S
    jump_index(64'h0000_0042_0000_0000 - 64'(40 * L));
    wait_cycles(2);
    arm(64'h0000_0042_0000_0000 - 64'(L) + 1, 1'b0);
    wait_done();
    check_commit_status(ZR_INT_CMT_DONE);
  endtask

  // A marker that returns on dmap_sb EARLY_LAT cycles after the cmt beat does
  // not end the commit before ZR_LAT_TOTAL cycles. The next arm has its
  // access phase arm_after cycles after the completing cycle.
  task automatic test_early_drain(input int arm_after);
    logic [63:0] first;
    logic [63:0] s;
    int unsigned status;
    $display("csr: marker back after %0d cycles, arm %0d cycles after the completion", EARLY_LAT,
             arm_after);
    early_dmap = 1'b1;
    apply_reset(2);
    check_commit_status(0);

    // First commit after reset, at the next boundary
    fixed_timing = 1'b1;
    first = next_idx + 64'(2 * L + LEAD);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT);
    fixed_timing = 1'b0;
    exp_s = first;
    exp_pre = 1'b0;
    exp_active = 1'b1;

    // Still locked after the marker has returned
    wait_beats_seen(first + 64'((EARLY_LAT + 2) * L));
    write(ZR_FE_CTRL, 32'h0000_0300, 1'b1);
    write(ZR_TAP_BASE + 8, 32'h1111_2222, 1'b1);
    read(ZR_STATUS, status);
    if ((status & 32'h0F) != (ZR_STATUS_MARKED | ZR_STATUS_LOCKED))
      fail($sformatf("STATUS 0x%08h after the marker returned early", status));

    // The arm whose access phase is in cycle c1 + ZR_LAT_TOTAL + arm_after
    wait_beats_seen(first + 64'((PIPE_LAT + arm_after - 1) * L));
    fixed_timing = 1'b1;
    s = next_idx + 64'(2 * L + LEAD);
    write(ZR_CMT_CTRL, ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT, arm_after == 0);
    fixed_timing = 1'b0;
    if (done_cycle - cmt_cycle != PIPE_LAT)
      fail($sformatf("commit completed %0d cycles after its cmt beat", done_cycle - cmt_cycle));
    if (arm_after == 0) begin
      read(ZR_STATUS, status);
      if ((status & (ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED | ZR_STATUS_DONE))
          != (ZR_STATUS_ARM_REFUSED | ZR_STATUS_DONE))
        fail($sformatf("STATUS 0x%08h after an arm in the completing cycle", status));
      check_commit_status(ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL);
    end else begin
      exp_s = s;
      exp_active = 1'b1;
      if (s != first + 64'((PIPE_LAT + arm_after + 4) * L))
        fail($sformatf("second arm at S = %0d, want %0d", s,
                       first + 64'((PIPE_LAT + arm_after + 4) * L)));
      read(ZR_STATUS, status);
      if ((status & (ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED)) != ZR_STATUS_LOCKED)
        fail($sformatf("STATUS 0x%08h after the arm after the completion", status));
      expect_read(ZR_CMT_IDX_LO, s[31:0]);
      wait_done();
      if (done_cycle - cmt_cycle != PIPE_LAT)
        fail($sformatf("second commit completed %0d cycles after its cmt beat",
                       done_cycle - cmt_cycle));
      check_commit_status(ZR_INT_CMT_DONE);
    end

    early_dmap = 1'b0;
    apply_reset(2);
  endtask

  task automatic test_reset_cases();
    int unsigned data;
    logic [63:0] s;
    $display("csr: reset in mid-transfer, in mid-commit and first access after reset");

    // Reset between setup and access
    write(ZR_DMAP_CTRL, 32'h0000_0055);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b1;
    paddr  = 12'(ZR_DMAP_CTRL);
    pwdata = 32'h0000_00AA;
    pstrb  = 4'hF;
    #2 rst_n = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready) fail("pready high in reset");
    apply_reset(3);
    expect_read(ZR_DMAP_CTRL, ZR_DMAP_CTRL_RESET);

    // Reset with a commit in flight unlocks the bank
    s = beat_ahead(25, 1);
    arm(s, 1'b1);
    wait_cycles(4);
    apply_reset(2);
    expect_read(ZR_STATUS, 0, 32'h7F);
    write(ZR_FE_CTRL, 32'h0000_0201);
    expect_read(ZR_FE_CTRL, 32'h0000_0201);
    wait_cycles(30 * ZR_CMT_LEAD);

    // Access in the first cycle after reset ends
    #3 rst_n = 1'b0;
    wait_cycles(3);
    @(posedge clk);
    #1 rst_n = 1'b1;
    fixed_timing = 1'b1;
    write(ZR_ERR_CMA_BEATS, 32'h0000_4321);
    read(ZR_FE_POW, data);
    if (data != 0) fail($sformatf("FE_POW 0x%08h before a valid beat reached it", data));
    read(ZR_ID, data);
    fixed_timing = 1'b0;
    if (data != ZR_ID_VALUE) fail($sformatf("ID 0x%08h after reset", data));
    expect_read(ZR_ERR_CMA_BEATS, 32'h0000_4321);
    expect_read(ZR_FE_CTRL, ZR_FE_CTRL_RESET);
    expect_read(ZR_INDEX_HI, 0);
  endtask

  //--------------------------------------------------------------------------

  // Test groups
  task automatic run_regs();
    test_reset_values();
    test_address_map();
    test_access_types();
    test_index();
    test_readouts();
    test_taps();
    test_counters();
    test_commands();
    test_irq();
    test_monitor();
    idle_max = 0;
    test_access_types();
    idle_max = 3;
  endtask

  task automatic run_pslverr();
    test_reset_values();
    test_address_map();
    test_access_types();
    test_msel();
    test_taps();
    test_lead();
    test_commit(1, 1'b0);
    test_cancel();
    test_monitor();
  endtask

  task automatic run_commit();
    int offsets[$];
    offsets = '{0, 1, 7, 51, L - 1};
    foreach (offsets[i]) begin
      if (offsets[i] < L) test_commit(offsets[i], i % 2 == 1);
    end
    for (int i = 0; i < 3; i++) test_commit(int'($urandom_range(0, L - 1)), 1'($urandom));
    test_lead();
    test_next_boundary();
    test_irq();
    test_wide_index();
    idle_max = 0;
    test_commit(L / 2, 1'b1);
    idle_max = 3;
    test_early_drain(0);
    test_early_drain(1);
  endtask

  task automatic run_cancel();
    test_cancel();
    test_cancel_at(1, -1);
    test_cancel_at(1, 0);
    test_cancel_at(1, 1);
    test_cancel_at(0, 1);
    test_cancel_at(L - 1, 1);
    test_commit(0, 1'b0);
  endtask

  task automatic run_reset();
    apply_reset(2);
    test_reset_values();
    test_reset_cases();
    apply_reset(2);
    test_reset_values();
  endtask

  initial begin
    int seed;
    string group;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", group)) group = "all";
    void'($urandom(seed));
    $display("csr: test %s at %0d lanes, seed %0d, pipeline model %0d cycles", group, L, seed,
             PIPE_LAT);
    reg_count = zr_reg_count(L);
    upd_ctrl_reset = zr_reg_reset(table_index(ZR_UPD_CTRL));

    apply_reset(4);
    case (group)
      "regs": run_regs();
      "pslverr": run_pslverr();
      "commit": run_commit();
      "cancel": run_cancel();
      "reset": run_reset();
      "all": begin
        run_regs();
        test_msel();
        run_commit();
        run_cancel();
        run_reset();
      end
      default: fail($sformatf("unknown test group %s", group));
    endcase

    // No pulse without its command
    wait_cycles(4);
    if (snap_count != snap_commands)
      fail($sformatf("%0d csr_snap pulses for %0d SNAP commands", snap_count, snap_commands));
    if (tap_we_count != tap_writes)
      fail($sformatf("%0d csr_tap_we pulses for %0d tap writes", tap_we_count, tap_writes));
    if (errors == 0) $display("TEST PASS csr %s at %0d lanes, %0d cycles", group, L, cycle);
    else $display("TEST FAIL csr %s at %0d lanes: %0d errors", group, L, errors);
    $finish;
  end

endmodule
