// Cover points of the test plan, included in zr_tb_top

// Commit position in the beat, preload and a slip symbol
covergroup zr_cg_commit with function sample (int lane, bit pre, bit on_slip);
  position: coverpoint lane {
    bins first = {0};
    bins middle = {[1 : L - 2]};
    bins last = {L - 1};
  }
  preload: coverpoint pre {bins plain = {0}; bins preload = {1};}
  slip: coverpoint on_slip {bins on_slip = {1};}
endgroup

// Setting classes that a commit changed
covergroup zr_cg_setting with function sample (bit sample_domain, bit symbol_domain, bit format,
                                               bit msel, bit step, bit freeze, bit llr);
  sample_domain: coverpoint sample_domain {bins changed = {1};}
  symbol_domain: coverpoint symbol_domain {bins changed = {1};}
  format: coverpoint format {bins changed = {1};}
  m: coverpoint msel {bins changed = {1};}
  step: coverpoint step {bins changed = {1};}
  freeze: coverpoint freeze {bins changed = {1};}
  llr: coverpoint llr {bins changed = {1};}
endgroup

// m changes from one value to another, as 4 * from + to with msel = log2(m)
covergroup zr_cg_m with function sample (int change);
  change: coverpoint change {
    bins m1_to_m2 = {1};
    bins m1_to_m4 = {2};
    bins m1_to_m8 = {3};
    bins m2_to_m1 = {4};
    bins m2_to_m4 = {6};
    bins m2_to_m8 = {7};
    bins m4_to_m1 = {8};
    bins m4_to_m2 = {9};
    bins m4_to_m8 = {11};
    bins m8_to_m1 = {12};
    bins m8_to_m2 = {13};
    bins m8_to_m4 = {14};
  }
endgroup

// Host commands, refused transfers and wait states
covergroup zr_cg_apb with function sample (int cause, bit cancel, bit cancel_ok, bit waited);
  pslverr: coverpoint cause {
    bins unmapped = {1};
    bins read_only = {2};
    bins shadow_locked = {3};
    bins tap_locked_or_partial = {4};
    bins msel_bad = {5};
    bins ctrl_bad = {6};
  }
  cancel: coverpoint {cancel, cancel_ok} {bins accepted = {2'b11}; bins refused = {2'b10};}
  wait_state: coverpoint waited {bins waited = {1};}
endgroup

// Loss of signal by its length, the Y reinit and how it ended, edge tap saturation
covergroup zr_cg_event with function sample (int los, int reinit, bit edge_sat);
  los: coverpoint los {bins short = {1}; bins long = {2};}
  reinit: coverpoint reinit {
    bins started = {1};
    bins done = {2};
    bins cancel_preload = {3};
    bins cancel_reacq = {4};
  }
  edge_sat: coverpoint edge_sat {bins edge_tap = {1};}
endgroup

zr_cg_commit cov_commit = new;
zr_cg_setting cov_setting = new;
zr_cg_m cov_m = new;
zr_cg_apb cov_apb = new;
zr_cg_event cov_event = new;

// Settings of both domains as one word each, to see what a commit changed
function automatic bit [511:0] cov_sample_settings();
  return {dut.csr_dc_en, dut.csr_dc_shift, dut.csr_gs_en, dut.csr_gs_frz, dut.csr_gs_blk,
          dut.csr_gs_step, dut.csr_gs_pwr, dut.csr_gain_xi, dut.csr_gain_xq, dut.csr_gain_yi,
          dut.csr_gain_yq, dut.csr_skew_x, dut.csr_skew_y, dut.csr_tr_en, dut.csr_tr_kp,
          dut.csr_tr_ki, dut.csr_tr_dly, dut.csr_tr_ivl};
endfunction

function automatic bit [511:0] cov_symbol_settings();
  return {dut.csr_cma_beats, dut.csr_cma_r2, dut.csr_qpsk_r2, dut.csr_qam_r2a, dut.csr_qam_r2b,
          dut.csr_qam_r2c, dut.csr_qam_thr_lo, dut.csr_qam_thr_hi, dut.csr_upd_leak,
          dut.csr_upd_spike, dut.csr_amp_shift, dut.csr_amp_qam, dut.csr_amp_qpsk,
          dut.csr_rung_beats, dut.csr_upd_start, dut.csr_foe_en, dut.csr_foe_avg,
          dut.csr_foe_alpha, dut.csr_cpr_en, dut.csr_slip_thr};
endfunction

// Read the slip symbol that the scout run left for lock-slip
longint cov_slip_symbol = -1;
initial begin
  string path;
  int fd;
  int unused[3];
  if ($value$plusargs("slip_file=%s", path) && $test$plusargs("test=lock-slip")) begin
    fd = $fopen(path, "r");
    if (fd != 0) begin
      if ($fscanf(fd, "%d %d %d %d", cov_slip_symbol, unused[0], unused[1], unused[2]) != 4)
        cov_slip_symbol = -1;
      $fclose(fd);
    end
  end
end

// Sample once per cycle, after the DUT has settled
always @(negedge clk) begin : cov_monitor
  static bit [511:0] last_sample = '0;
  static bit [511:0] last_symbol = '0;
  static bit last_fmt = 1'b0;
  static int last_msel = -1;
  static bit [ZR_STEP_W-1:0] last_step = '0;
  static bit [ZR_NFILT-1:0] last_freeze = '0;
  static bit [ZR_LLR_SCALE_W-1:0] last_llr = '0;
  static bit settled = 1'b0;
  static longint beats = 0;
  static int loss_beats = 0;
  static bit loss_los = 1'b0;
  static bit reinit_busy = 1'b0;
  static bit reinit_pre = 1'b0;
  static bit reinit_reacq = 1'b0;
  bit [511:0] now_sample;
  bit [511:0] now_symbol;
  longint symbol;
  int cause;

  if (!rst_n) begin
    settled = 1'b0;
    beats = 0;
    loss_beats = 0;
    reinit_busy = 1'b0;
  end else begin
    // The csr_* ports follow every write, so compare the settings of one
    // commit marker with those of the one before, or with the reset values.
    now_sample = cov_sample_settings();
    now_symbol = cov_symbol_settings();
    if (!settled) begin
      last_sample = now_sample;
      last_symbol = now_symbol;
      last_fmt = dut.csr_fmt;
      last_msel = int'(dut.csr_upd_msel);
      last_step = dut.csr_upd_step;
      last_freeze = dut.csr_upd_freeze;
      last_llr = dut.csr_llr_scale;
      settled = 1'b1;
    end

    // commits on the input side, numbered here to avoid racing the bench's own count
    if (dut.csr_sb[ZR_SB_VLD] && dut.csr_sb[ZR_SB_CMT]) begin
      symbol = beats * L + longint'(dut.csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]);
      cov_commit.sample(int'(dut.csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]), dut.csr_sb[ZR_SB_PRE],
                        cov_slip_symbol >= 0 && symbol == cov_slip_symbol);
      cov_setting.sample(now_sample != last_sample, now_symbol != last_symbol,
                         dut.csr_fmt != last_fmt, int'(dut.csr_upd_msel) != last_msel,
                         dut.csr_upd_step != last_step, dut.csr_upd_freeze != last_freeze,
                         dut.csr_llr_scale != last_llr);
      if (int'(dut.csr_upd_msel) != last_msel) cov_m.sample(4 * last_msel + int'(dut.csr_upd_msel));
      last_sample = now_sample;
      last_symbol = now_symbol;
      last_fmt = dut.csr_fmt;
      last_msel = int'(dut.csr_upd_msel);
      last_step = dut.csr_upd_step;
      last_freeze = dut.csr_upd_freeze;
      last_llr = dut.csr_llr_scale;
    end
    if (dut.csr_sb[ZR_SB_VLD]) beats++;

    // refused transfers by their first cause, cancels, wait states
    cause = 0;
    if (dut.u_csr.access && dut.u_csr.refuse) begin
      if (!dut.u_csr.mapped) cause = 1;
      else if (apb.pwrite && dut.u_csr.kind == 3'd0) cause = 2;
      else if (apb.pwrite && dut.u_csr.kind == 3'd2 && dut.u_csr.locked) cause = 3;
      else if (apb.pwrite && dut.u_csr.kind == 3'd5) cause = 4;
      else if (apb.pwrite && dut.u_csr.msel_bad) cause = 5;
      else if (dut.u_csr.ctrl_bad) cause = 6;
    end
    cov_apb.sample(cause, dut.u_csr.ctrl_write && dut.u_csr.pwdata[1]
                   && !dut.u_csr.pwdata[0], dut.u_csr.cancel_ok,
                   apb.psel && apb.penable && !apb.pready);

    // loss of signal: input power under the low threshold of zr_mon, long once LOS rose
    if (dut.u_mon.u_los.low) begin
      loss_beats++;
      loss_los |= dut.mon_los;
    end else if (loss_beats > 0 && !dut.mon_los) begin
      cov_event.sample(loss_los ? 2 : 1, 0, 1'b0);
      loss_beats = 0;
      loss_los = 1'b0;
    end

    // Y reinit start, completion, and cancel by a preload commit or a reacquisition
    if (dut.upd_reinit_busy && !reinit_busy) cov_event.sample(0, 1, 1'b0);
    if (dut.upd_reinit_busy) begin
      reinit_pre |= dut.u_upd.ev_pre;
      reinit_reacq |= dut.u_upd.ev_reacq;
    end
    if (dut.upd_reinit_done) cov_event.sample(0, 2, 1'b0);
    if (!dut.upd_reinit_busy && reinit_busy && !dut.upd_reinit_done && !dut.u_upd.reinit_write)
      cov_event.sample(0, reinit_reacq ? 4 : reinit_pre ? 3 : 0, 1'b0);
    if (!dut.upd_reinit_busy) begin
      reinit_pre = 1'b0;
      reinit_reacq = 1'b0;
    end
    reinit_busy = dut.upd_reinit_busy;

    // saturation on a tap of the table's narrowest width
    foreach (taps_edge_list[i])
    if (dut.u_upd.tap_sat[2*taps_edge_list[i]+:2] != 2'b00) cov_event.sample(0, 0, 1'b1);
  end
end
