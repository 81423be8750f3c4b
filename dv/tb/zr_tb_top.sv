// Zaratite-DSP top-level testbench

module zr_tb_top;

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  import zr_tb_pkg::*;

  localparam int L = ZR_LANES;
  localparam int PERIOD = 2080;
  localparam int MAX_LANES = 52;
  localparam int MAX_SMP_W = 2 * MAX_LANES * 8;
  localparam int TAPS_W = ZR_NCOEF * 32;

  // Reference model and channel over DPI-C
  import "DPI-C" function int tb_model_open(
    input string path,
    input int lanes,
    input bit [ZR_NCOEF*4-1:0] bw,
    input bit [ZR_NCOEF*4-1:0] d
  );
  import "DPI-C" function void tb_model_reset();
  import "DPI-C" function int tb_model_apb(
    input  int write,
    input  int addr,
    input  int wdata,
    input  int strb,
    output int rdata
  );
  import "DPI-C" function void tb_model_step(
    input bit [MAX_SMP_W-1:0] xi,
    input bit [MAX_SMP_W-1:0] xq,
    input bit [MAX_SMP_W-1:0] yi,
    input bit [MAX_SMP_W-1:0] yq,
    output bit fec_vld,
    output bit [63:0] fec_idx,
    output bit [MAX_LANES*4-1:0] x_hard,
    output bit [MAX_LANES*24-1:0] x_llr,
    output bit [MAX_LANES*4-1:0] y_hard,
    output bit [MAX_LANES*24-1:0] y_llr,
    output int syn_phase,
    output bit syn_stb,
    output bit irq,
    output bit [TAPS_W-1:0] taps,
    output int taps_ep
  );
  import "DPI-C" function int tb_chan_open(
    input string lib,
    input string set_path,
    input string name,
    input string overrides,
    input int lanes
  );
  import "DPI-C" function void tb_chan_beat(
    input real phase_samples,
    input int lanes,
    output bit [MAX_SMP_W-1:0] xi,
    output bit [MAX_SMP_W-1:0] xq,
    output bit [MAX_SMP_W-1:0] yi,
    output bit [MAX_SMP_W-1:0] yq,
    output real tx_pos
  );
  import "DPI-C" function void tb_chan_set_los(input int los);
  import "DPI-C" function int tb_chan_set_switch(
    input int fmt,
    input longint k
  );
  import "DPI-C" function void tb_noise_seed(input int seed);
  import "DPI-C" function void tb_noise_beat(
    input int lanes,
    input int amplitude,
    output bit [MAX_SMP_W-1:0] xi,
    output bit [MAX_SMP_W-1:0] xq,
    output bit [MAX_SMP_W-1:0] yi,
    output bit [MAX_SMP_W-1:0] yq
  );
  import "DPI-C" function void tb_score_beat(
    input longint beat,
    input real tx_pos
  );
  import "DPI-C" function void tb_score_symbols(
    input longint index,
    input int lanes,
    input bit [MAX_LANES*12-1:0] xi,
    input bit [MAX_LANES*12-1:0] xq,
    input bit [MAX_LANES*12-1:0] yi,
    input bit [MAX_LANES*12-1:0] yq
  );
  import "DPI-C" function void tb_score_clear();
  import "DPI-C" function void tb_exit_status(input int status);
  import "DPI-C" function int tb_reg_count(input int lanes);
  import "DPI-C" function string tb_reg_name(input int i);
  import "DPI-C" function int tb_reg_addr(input int i);
  import "DPI-C" function int tb_reg_access(input int i);
  import "DPI-C" function int tb_reg_flags(input int i);
  import "DPI-C" function int tb_reg_reset(input int i);
  import "DPI-C" function int tb_reg_bits(input int i);
  import "DPI-C" function int tb_score_snr(
    input  int  count,
    input  int  lanes,
    output real snr_x,
    output real snr_y,
    output int  delay,
    output int  swap,
    output int  slips_x,
    output int  slips_y
  );

  // Clock and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint live_cycles = 0;
  longint watchdog = 200000;

  always #(PERIOD / 2) clk = ~clk;

  // Count rising edges from the time, so every process sees the same number
  function automatic longint now();
    return ($time < 64'(PERIOD / 2)) ? 0 : longint'(($time - 64'(PERIOD / 2)) / 64'(PERIOD)) + 1;
  endfunction

  always @(posedge clk) live_cycles <= rst_n ? live_cycles + 1 : 0;

  // Stop a hung run
  always @(posedge clk) begin
    if (now() >= watchdog) begin
      $display("TEST FAIL: watchdog expired after %0d cycles", now());
      $finish;
    end
  end

  // Ports
  logic [ZR_SMPS*ZR_ADC_W-1:0] adc_xi;
  logic [ZR_SMPS*ZR_ADC_W-1:0] adc_xq;
  logic [ZR_SMPS*ZR_ADC_W-1:0] adc_yi;
  logic [ZR_SMPS*ZR_ADC_W-1:0] adc_yq;
  wire fec_vld;
  wire [ZR_IDX_W-1:0] fec_idx;
  wire [L*ZR_HARD_W-1:0] fec_x_hard;
  wire [L*4*ZR_LLR_W-1:0] fec_x_llr;
  wire [L*ZR_HARD_W-1:0] fec_y_hard;
  wire [L*4*ZR_LLR_W-1:0] fec_y_llr;
  wire [ZR_SYN_W-1:0] syn_phase;
  wire syn_stb;
  wire irq;

  zr_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  zr_top dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_xi    (adc_xi),
      .adc_xq    (adc_xq),
      .adc_yi    (adc_yi),
      .adc_yq    (adc_yq),
      .psel      (apb.psel),
      .penable   (apb.penable),
      .pwrite    (apb.pwrite),
      .paddr     (apb.paddr),
      .pwdata    (apb.pwdata),
      .pstrb     (apb.pstrb),
      .pprot     (apb.pprot),
      .pready    (apb.pready),
      .prdata    (apb.prdata),
      .pslverr   (apb.pslverr),
      .fec_vld   (fec_vld),
      .fec_idx   (fec_idx),
      .fec_x_hard(fec_x_hard),
      .fec_x_llr (fec_x_llr),
      .fec_y_hard(fec_y_hard),
      .fec_y_llr (fec_y_llr),
      .syn_phase (syn_phase),
      .syn_stb   (syn_stb),
      .irq       (irq)
  );

  // Settings from plusargs
  string test_name = "smoke";
  int seed = 1;
  string source = "noise";
  int noise_amp = 40;
  string chan_lib = "build/chan/libzr_chan.so";
  string chan_set = "dv/tests/cases/channels.txt";
  string chan_name = "";
  string chan_over = "";
  string model_lib = "build/model/libzr_model.so";
  bit lockstep = 1'b0;
  int syn_delay = ZR_RST_TR_DLY;
  int syn_ivl = ZR_RST_TR_IVL;
  int syn_bits = 8;
  int syn_sign = 1;
  int syn_start = 0;
  int run_cycles = 2000;

  zr_apb_host host;
  zr_syn_model syn;

  // ADC driver
  typedef enum int {
    SRC_ZERO,
    SRC_NOISE,
    SRC_CHAN
  } source_e;
  source_e src_kind = SRC_NOISE;
  bit impulse_armed = 1'b0;
  int impulse_smp = 0;
  int impulse_value = 0;
  longint impulse_cycle = -1;
  longint in_beats = 0;
  bit [MAX_SMP_W-1:0] beat_xi;
  bit [MAX_SMP_W-1:0] beat_xq;
  bit [MAX_SMP_W-1:0] beat_yi;
  bit [MAX_SMP_W-1:0] beat_yq;
  real beat_tx_pos;

  // Produce the beat that the next rising edge samples
  task automatic drive_beat();
    beat_tx_pos = 0.0;
    case (src_kind)
      SRC_NOISE: tb_noise_beat(L, noise_amp, beat_xi, beat_xq, beat_yi, beat_yq);
      SRC_CHAN:
      tb_chan_beat(real'(syn_sign * syn.phase + syn_start) / 256.0, L, beat_xi, beat_xq, beat_yi,
                   beat_yq, beat_tx_pos);
      default: begin
        beat_xi = '0;
        beat_xq = '0;
        beat_yi = '0;
        beat_yq = '0;
      end
    endcase

    carrier_turn_beat();

    // place a one-sample impulse on XI when a test asks for it
    if (impulse_armed && rst_n) begin
      beat_xi[8*impulse_smp+:8] = 8'(impulse_value);
      impulse_armed = 1'b0;
      impulse_cycle = now();
    end

    adc_xi = beat_xi[ZR_SMPS*8-1:0];
    adc_xq = beat_xq[ZR_SMPS*8-1:0];
    adc_yi = beat_yi[ZR_SMPS*8-1:0];
    adc_yq = beat_yq[ZR_SMPS*8-1:0];
  endtask

  // Commit markers at both ends of the pipeline
  longint cmt_count = 0;
  longint cmt_symbol = -1;
  longint cmt_cycle = -1;
  bit cmt_pre = 1'b0;
  longint scmt_count = 0;
  longint scmt_point = -1;
  longint reacq_count = 0;
  longint reacq_cycle = -1;
  longint done_count = 0;
  longint done_cycle = -1;
  longint irq_rise_cycle = -1;
  bit irq_last = 1'b0;

  // Sampling phase of the last input beats in samples, coarse part as applied
  localparam int PHASE_RING = 1024;
  real beat_phase[PHASE_RING];

  // Number the beat now on the port as csr_sb does, and log its markers
  task automatic count_input_beat();
    longint index;
    if (!rst_n) begin
      in_beats = 0;
      irq_last = 1'b0;
      return;
    end
    if (irq && !irq_last) irq_rise_cycle = now();
    irq_last = irq;
    if (dut.dmap_sb[ZR_SB_VLD] && dut.dmap_sb[ZR_SB_CMT]) begin
      done_count++;
      done_cycle = now();
    end
    if (!dut.csr_sb[ZR_SB_VLD]) return;
    index = in_beats * L;
    if (dut.csr_sb[ZR_SB_CMT]) begin
      cmt_count++;
      cmt_symbol = index + longint'(dut.csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]);
      cmt_cycle = now();
      cmt_pre = dut.csr_sb[ZR_SB_PRE];
    end
    if (dut.csr_sb[ZR_SB_SCMT]) begin
      scmt_count++;
      scmt_point = 2 * index + longint'(dut.csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]);
    end
    if (dut.csr_sb[ZR_SB_REACQ]) begin
      reacq_count++;
      reacq_cycle = now();
    end
    if (src_kind == SRC_CHAN) tb_score_beat(in_beats, beat_tx_pos);
    beat_phase[in_beats%PHASE_RING] = real'(longint'(syn_start) + longint'(syn_sign) * syn.phase) / 256.0;
    in_beats++;
  endtask

  // FEC sink
  bit sink_started = 1'b0;
  longint sink_next = 0;
  longint sink_beats = 0;
  longint sink_first_cycle = -1;
  longint sink_resets = 0;

  task automatic sink_check();
    if (!rst_n) begin
      if (sink_started) sink_resets++;
      sink_started = 1'b0;
      sink_next = 0;
      return;
    end
    if (fec_vld) begin
      if (!sink_started) begin
        sink_first_cycle = now();
        if (fec_idx != 0) fail($sformatf("sink: first index after reset is %0d", fec_idx));
        sink_started = 1'b1;
        sink_next = fec_idx;
      end
      if (fec_idx != sink_next)
        fail($sformatf(
             "sink: cycle %0d index %0d, expected %0d (drop, duplicate or reorder)",
             now(),
             fec_idx,
             sink_next
             ));
      sink_next = fec_idx + 64'(L);
      sink_beats++;
    end else if (sink_started) begin
      fail($sformatf("sink: fec_vld fell at cycle %0d after index %0d", now(), sink_next - 64'(L)));
      sink_started = 1'b0;
    end
  endtask

  // Lockstep comparator against the reference model
  bit model_open = 1'b0;
  bit exp_ok = 1'b0;
  bit model_in_reset = 1'b0;
  longint lock_cycles = 0;
  longint lock_apb = 0;
  bit exp_fec_vld;
  bit [63:0] exp_fec_idx;
  bit [MAX_LANES*4-1:0] exp_x_hard;
  bit [MAX_LANES*24-1:0] exp_x_llr;
  bit [MAX_LANES*4-1:0] exp_y_hard;
  bit [MAX_LANES*24-1:0] exp_y_llr;
  int exp_syn_phase;
  bit exp_syn_stb;
  bit exp_irq;
  bit [TAPS_W-1:0] exp_taps;
  int exp_taps_ep;

  function automatic string filter_name(int c);
    string names[4] = '{"xx", "xy", "yx", "yy"};
    return $sformatf("h%s[%0d]", names[c/ZR_NTAPS], c % ZR_NTAPS);
  endfunction

  // Print one mismatch and end the run
  int lock_max = 1;
  int lock_mismatches = 0;

  task automatic lock_stop(string what, int lane, longint expected, longint seen);
    if (lock_mismatches >= lock_max) return;
    $display("lockstep: mismatch at cycle %0d (%0d after reset), output beat %0d", now(),
             live_cycles, fec_vld ? longint'(fec_idx / 64'(L)) : -1);
    $display("lockstep:   output %s lane %0d: expected %0d (0x%0h), seen %0d (0x%0h)", what, lane,
             expected, expected, seen, seen);
    lock_mismatches++;
    if (lock_mismatches < lock_max) return;
    $display("TEST FAIL: lockstep mismatch on %s after %0d compared cycles", what, lock_cycles);
    $finish;
  endtask

  task automatic lock_compare();
    if (fec_vld !== exp_fec_vld) lock_stop("fec_vld", 0, longint'(exp_fec_vld), longint'(fec_vld));
    if (exp_fec_vld) begin
      if (fec_idx !== exp_fec_idx)
        lock_stop("fec_idx", 0, longint'(exp_fec_idx), longint'(fec_idx));
      if (fec_x_hard !== exp_x_hard[L*4-1:0] || fec_x_llr !== exp_x_llr[L*24-1:0] ||
          fec_y_hard !== exp_y_hard[L*4-1:0] || fec_y_llr !== exp_y_llr[L*24-1:0]) begin
        for (int j = 0; j < L; j++) begin
          if (fec_x_hard[4*j+:4] !== exp_x_hard[4*j+:4])
            lock_stop("fec_x_hard", j, longint'(exp_x_hard[4*j+:4]), longint'(fec_x_hard[4*j+:4]));
          if (fec_y_hard[4*j+:4] !== exp_y_hard[4*j+:4])
            lock_stop("fec_y_hard", j, longint'(exp_y_hard[4*j+:4]), longint'(fec_y_hard[4*j+:4]));
          for (int i = 0; i < 4; i++) begin
            if (fec_x_llr[24*j+6*i+:6] !== exp_x_llr[24*j+6*i+:6])
              lock_stop($sformatf("fec_x_llr bit %0d", i), j, longint'($signed(
                        exp_x_llr[24*j+6*i+:6])), longint'($signed(fec_x_llr[24*j+6*i+:6])));
            if (fec_y_llr[24*j+6*i+:6] !== exp_y_llr[24*j+6*i+:6])
              lock_stop($sformatf("fec_y_llr bit %0d", i), j, longint'($signed(
                        exp_y_llr[24*j+6*i+:6])), longint'($signed(fec_y_llr[24*j+6*i+:6])));
          end
        end
      end
    end
    if (syn_phase !== 8'(exp_syn_phase))
      lock_stop("syn_phase", 0, longint'(exp_syn_phase), longint'(syn_phase));
    if (syn_stb !== exp_syn_stb) lock_stop("syn_stb", 0, longint'(exp_syn_stb), longint'(syn_stb));
    if (irq !== exp_irq) lock_stop("irq", 0, longint'(exp_irq), longint'(irq));
    if (dut.upd_taps_ep !== 5'(exp_taps_ep))
      lock_stop("upd_taps_ep", 0, longint'(exp_taps_ep), longint'(dut.upd_taps_ep));
    if (dut.upd_taps !== exp_taps) begin
      for (int c = 0; c < ZR_NCOEF; c++) begin
        if (dut.upd_taps[32*c+:16] !== exp_taps[32*c+:16])
          lock_stop($sformatf("upd_taps %s re", filter_name(c)), c, longint'($signed(
                    exp_taps[32*c+:16])), longint'($signed(dut.upd_taps[32*c+:16])));
        if (dut.upd_taps[32*c+16+:16] !== exp_taps[32*c+16+:16])
          lock_stop($sformatf("upd_taps %s im", filter_name(c)), c, longint'($signed(
                    exp_taps[32*c+16+:16])), longint'($signed(dut.upd_taps[32*c+16+:16])));
      end
    end
    lock_cycles++;
  endtask

  // Step the model over the edge that comes next
  task automatic lock_advance();
    int rdata;
    int err;
    if (apb.psel && apb.penable && apb.pready) begin
      err =
          tb_model_apb(int'(apb.pwrite), int'(apb.paddr), int'(apb.pwdata), int'(apb.pstrb), rdata);
      lock_apb++;
      if (err != int'(apb.pslverr))
        lock_stop($sformatf("pslverr at 0x%03h", apb.paddr), 0, longint'(err),
                  longint'(apb.pslverr));
      if (!apb.pwrite && err == 0 && rdata != int'(apb.prdata))
        lock_stop($sformatf("prdata at 0x%03h", apb.paddr), 0, longint'(unsigned'(rdata)),
                  longint'(apb.prdata));
    end
    tb_model_step(beat_xi, beat_xq, beat_yi, beat_yq, exp_fec_vld, exp_fec_idx, exp_x_hard,
                  exp_x_llr, exp_y_hard, exp_y_llr, exp_syn_phase, exp_syn_stb, exp_irq, exp_taps,
                  exp_taps_ep);
    exp_ok = 1'b1;
  endtask

  task automatic lockstep_tick();
    if (!rst_n) begin
      if (!model_in_reset) tb_model_reset();
      model_in_reset = 1'b1;
      exp_ok = 1'b0;
      return;
    end
    model_in_reset = 1'b0;
    if (exp_ok && lock_mismatches < lock_max) lock_compare();
  endtask

  // Equalized symbols for scoring, taken where zr_dmap receives them
  bit score_on = 1'b0;
  longint score_beats = 0;
  bit [MAX_LANES*12-1:0] sym_xi;
  bit [MAX_LANES*12-1:0] sym_xq;
  bit [MAX_LANES*12-1:0] sym_yi;
  bit [MAX_LANES*12-1:0] sym_yq;

  task automatic score_tick();
    if (!rst_n) begin
      score_beats = 0;
      return;
    end
    if (score_on && dut.cpr_sb[ZR_SB_VLD]) begin
      sym_xi = '0;
      sym_xq = '0;
      sym_yi = '0;
      sym_yq = '0;
      sym_xi[L*12-1:0] = dut.cpr_xi;
      sym_xq[L*12-1:0] = dut.cpr_xq;
      sym_yi[L*12-1:0] = dut.cpr_yi;
      sym_yq[L*12-1:0] = dut.cpr_yq;
      tb_score_symbols(score_beats * L, L, sym_xi, sym_xq, sym_yi, sym_yq);
    end
    if (dut.cpr_sb[ZR_SB_VLD]) score_beats++;
  endtask

  // Print the top-level wires of a range of cycles after reset
  longint trace_first = -1;
  longint trace_last = -1;

  task automatic trace_tick();
    string text;
    logic signed [11:0] sample;
    logic signed [ZR_ERR_W-1:0] error;
    if (live_cycles < trace_first || live_cycles > trace_last) return;
    $display("trace: %0d sb %h/%h/%h/%h syn %0d/%0d fine %0d/%0d ep %0d fec %0d/%0d", live_cycles,
             dut.csr_sb, dut.fe_sb, dut.tr_sb, dut.dmap_sb, syn_phase, syn_stb,
             $signed(dut.tr_fine), dut.tr_sat, dut.upd_taps_ep, fec_vld, fec_idx);
    if (dut.tr_sb[ZR_SB_VLD]) begin
      text = "trace:   tr xi";
      for (int s = 0; s < 2 * L; s++) begin
        sample = 12'(dut.tr_xi >> (12 * s));
        text   = {text, $sformatf(" %0d", sample)};
      end
      $display("%s", text);
    end
    text = $sformatf("trace:   win_sb %h mimo_sb %h mimo_ep", dut.win_sb, dut.mimo_sb);
    for (int j = 0; j < L; j++)
      text = {text, $sformatf(" %0d", dut.mimo_ep[ZR_EPOCH_W*j+:ZR_EPOCH_W])};
    $display("%s pre %0d off %0d", text, dut.upd_taps_pre, dut.upd_taps_off);
    if (dut.err_sb[ZR_SB_VLD]) begin
      text = "trace:   err xi";
      for (int j = 0; j < ZR_UPD_LANES; j++) begin
        error = ZR_ERR_W'(dut.err_xi >> (ZR_ERR_W * j));
        text  = {text, $sformatf(" %0d", error)};
      end
      $display("%s", text);
    end
    if (dut.mimo_sb[ZR_SB_VLD]) begin
      text = "trace:   mimo xi";
      for (int j = 0; j < L; j++) begin
        sample = 12'(dut.mimo_xi >> (12 * j));
        text   = {text, $sformatf(" %0d", sample)};
      end
      $display("%s", text);
    end
  endtask

  // Everything that looks at outputs and drives inputs runs at the falling edge
  always @(negedge clk) begin
    if (lockstep && model_open) lockstep_tick();
    trace_tick();
    sink_check();
    score_tick();
    if (!rst_n) syn.reset();
    else syn.clock(now(), syn_stb, syn_phase);
    drive_beat();
    count_input_beat();
    if (lockstep && model_open && rst_n) lock_advance();
  end

  // Reset for a number of cycles, asserted and released away from the edges
  task automatic apply_reset(int cycles);
    @(posedge clk);
    #(PERIOD / 4);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #(PERIOD / 4);
    rst_n = 1'b1;
    @(posedge clk);
  endtask

  // Wait a number of rising edges
  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Summary lines shared by every test
  bit test_passed = 1'b0;

  task automatic finish_test();
    $display("sink: %0d beats, %0d symbols per polarization, last index %0d, %0d resets",
             sink_beats, sink_beats * L, sink_next - 64'(L), sink_resets);
    if (lockstep)
      $display("lockstep: %0d cycles and %0d APB transfers matched", lock_cycles, lock_apb);
    $display("apb: %0d transfers, %0d wait states, %0d back-to-back, %0d cut by reset",
             host.transfers, host.wait_states, host.back_to_back, host.aborted);
    $display("synthesizer: %0d strobes, %0d steps applied, phase %0d/256 sample", syn.strobes,
             syn.applied_steps, syn.phase);
    if (sink_beats == 0) fail("sink: no FEC beat was seen");
    if (errors == 0) begin
      $display("TEST PASS: %s", test_name);
      test_passed = 1'b1;
    end else $display("TEST FAIL: %s with %0d errors", test_name, errors);
    $finish;
  endtask

  // Exit with status 1 unless the run ended on TEST PASS with no error
  // since. The watchdog, a lockstep stop, a setup failure and the error
  // limit end the run without passing it.
  final begin
    if (test_passed && errors != 0)
      $display("TEST FAIL: %s, %0d errors after the verdict", test_name, errors);
    tb_exit_status((test_passed && errors == 0) ? 0 : 1);
  end

  `include "zr_regs.svh"
  `include "zr_tb_host.svh"
  `include "zr_tb_lock.svh"
  `include "zr_tb_outcome.svh"
  `include "zr_tb_slip.svh"
  `include "zr_tb_commit.svh"
  `include "zr_tb_fe.svh"
  `include "zr_tb_taps.svh"
  `include "zr_tb_mon.svh"
  `include "zr_tb_review.svh"
  `include "zr_tb_cover.svh"
  `include "zr_tb_slots.svh"
  `include "zr_tb_losreinit.svh"
  `include "zr_tb_chkset.svh"
  `include "zr_tb_trivl.svh"
  `include "zr_tb_tests.svh"
  `include "zr_tb_cov2.svh"
`ifdef ZR_TB_COV
  `include "zr_tb_cov.svh"
`endif

  initial begin
    string text;
    bit found;

    // read the run settings
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", run_cycles));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("source=%s", source));
    void'($value$plusargs("noise_amp=%d", noise_amp));
    void'($value$plusargs("chan_lib=%s", chan_lib));
    void'($value$plusargs("chan_set=%s", chan_set));
    void'($value$plusargs("chan=%s", chan_name));
    void'($value$plusargs("chan_over=%s", chan_over));
    void'($value$plusargs("model_lib=%s", model_lib));
    void'($value$plusargs("syn_delay=%d", syn_delay));
    void'($value$plusargs("syn_ivl=%d", syn_ivl));
    void'($value$plusargs("syn_bits=%d", syn_bits));
    void'($value$plusargs("syn_sign=%d", syn_sign));
    void'($value$plusargs("syn_start=%d", syn_start));
    void'($value$plusargs("lock_max=%d", lock_max));
    if ($value$plusargs("trace=%s", text)) begin
      int colon;
      colon = 0;
      for (int i = 0; i < text.len(); i++) if (text[i] == ":") colon = i;
      trace_first = text.substr(0, colon - 1).atoi();
      trace_last  = text.substr(colon + 1, text.len() - 1).atoi();
    end
    lockstep = $test$plusargs("lockstep");
    void'($urandom(seed));
    tb_noise_seed(seed);

    $display("tb: test %s, %0d lanes, seed %0d, source %s, lockstep %0d", test_name, L, seed,
             source, lockstep);

    // build the outside world
    host = new(apb);
    syn  = new(syn_delay, syn_bits);
    host.idle();
    adc_xi = '0;
    adc_xq = '0;
    adc_yi = '0;
    adc_yq = '0;
    case (source)
      "zero":  src_kind = SRC_ZERO;
      "noise": src_kind = SRC_NOISE;
      "chan":  src_kind = SRC_CHAN;
      default: begin
        $display("TEST FAIL: unknown source %s", source);
        $finish;
      end
    endcase
    if (src_kind == SRC_CHAN) begin
      if (tb_chan_open(chan_lib, chan_set, chan_name, chan_over, L) != 0) begin
        $display("TEST FAIL: channel %s could not be opened", chan_name);
        $finish;
      end
      $display("tb: channel %s from %s, overrides '%s'", chan_name, chan_set, chan_over);
    end
    if (lockstep) begin
      if (tb_model_open(model_lib, L, ZR_TAP_BW, ZR_TAP_D) != 0) begin
        $display("TEST FAIL: reference model %s could not be loaded", model_lib);
        $finish;
      end
      model_open = 1'b1;
      $display("tb: reference model %s", model_lib);
    end

    run_cov2_test(test_name, found);
    if (!found) run_cover_test(test_name, found);
    if (!found) run_test(test_name);
    finish_test();
  end

endmodule

// Port checker. The unit checkers bind themselves, from the files of
// dv/checkers that the file list names.
bind zr_top zr_top_chk u_top_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rst_sync_n  (rst_sync_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .fec_vld     (fec_vld),
    .fec_idx     (fec_idx),
    .fec_x_llr   (fec_x_llr),
    .fec_y_llr   (fec_y_llr),
    .syn_phase   (syn_phase),
    .syn_stb     (syn_stb),
    .irq         (irq),
    .csr_tr_ivl  (csr_tr_ivl),
    .csr_sb      (csr_sb),
    .fe_sb       (fe_sb),
    .tr_sb       (tr_sb),
    .win_sb      (win_sb),
    .mimo_sb     (mimo_sb),
    .dmap_sb     (dmap_sb),
    .mimo_ep     (mimo_ep),
    .upd_taps_ep (upd_taps_ep),
    .upd_taps_pre(upd_taps_pre),
    .upd_taps_off(upd_taps_off)
);
