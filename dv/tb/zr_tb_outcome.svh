// Receiver outcome at the FEC port, included in zr_tb_top

import "DPI-C" function real tb_chan_snr_db();
import "DPI-C" function void tb_fec_beat(
  input longint index,
  input int lanes,
  input bit [MAX_LANES*8-1:0] scales,
  input bit [MAX_LANES-1:0] fmts,
  input bit [MAX_LANES*4-1:0] x_hard,
  input bit [MAX_LANES*24-1:0] x_llr,
  input bit [MAX_LANES*4-1:0] y_hard,
  input bit [MAX_LANES*24-1:0] y_llr
);
import "DPI-C" function int tb_fec_snr(
  input  int  count,
  input  int  lanes,
  input  int  qpsk,
  output real snr_x,
  output real snr_y,
  output int  delay,
  output int  swap,
  output int  changes_x,
  output int  changes_y,
  output real gain_x,
  output real gain_y,
  output int  used,
  output int  clipped
);

// The output SNR of a converged run may sit at most this far below the
// channel's Es/N0: 0.3 dB of target 4, 0.4 dB of target 1, 0.5 dB of target
// 3, and 0.3 dB for the window of 8192 symbols and the LLR quantization.
localparam real OUTCOME_MARGIN_DB = 1.5;

// Symbols per polarization scored at the end of a run
localparam int OUTCOME_SYMBOLS = 8192;

// Beats between the last disturbing event of a test and the scored window.
// 32,768 symbols at 8 lanes, an eighth of the 262,144 of target 3.
localparam int OUTCOME_SETTLE = 4096;

// At 18 dB a quadrant change within the window costs about 64 bit errors.
// Target 4 leaves room for about one per 270,000 symbols, so none is
// allowed in 8192.
localparam int OUTCOME_CHANGES = 0;

// Format and LLR scale of every symbol, as zr_dmap selects them. On the beat
// on cpr_* that carries cmt, lanes from the offset on take the csr_* values,
// which the locked bank holds from the arm to the commit, and the active
// copies take them for every later beat. A lane with LLR_AUTO takes
// mon_llr_scale_cmt on that beat and mon_llr_scale on every other. The
// csr_* ports follow a write at once, so they are read on commit beats only.
bit outcome_fmt_active = 1'(ZR_RST_FMT);
bit outcome_auto_active = 1'(ZR_RST_LLR_AUTO);
int outcome_scale_active = ZR_RST_LLR_SCALE;
bit [MAX_LANES*8-1:0] outcome_scale_pipe[ZR_LAT_DMAP];
bit [MAX_LANES-1:0] outcome_fmt_pipe[ZR_LAT_DMAP];

// Keep every FEC beat of a channel run
always @(negedge clk) begin : fec_capture
  bit [MAX_LANES*4-1:0] x_hard;
  bit [MAX_LANES*24-1:0] x_llr;
  bit [MAX_LANES*4-1:0] y_hard;
  bit [MAX_LANES*24-1:0] y_llr;
  bit [MAX_LANES*8-1:0] scales;
  bit [MAX_LANES-1:0] fmts;
  bit marked;
  bit auto_scale;
  int off;

  // take the settings of the beat now on the FEC port
  scales = outcome_scale_pipe[ZR_LAT_DMAP-1];
  fmts   = outcome_fmt_pipe[ZR_LAT_DMAP-1];
  for (int i = ZR_LAT_DMAP - 1; i > 0; i--) begin
    outcome_scale_pipe[i] = outcome_scale_pipe[i-1];
    outcome_fmt_pipe[i]   = outcome_fmt_pipe[i-1];
  end

  // select the settings of each lane of the beat now on cpr_*
  outcome_scale_pipe[0] = '0;
  outcome_fmt_pipe[0]   = '0;
  if (!rst_n) begin
    outcome_fmt_active   = 1'(ZR_RST_FMT);
    outcome_auto_active  = 1'(ZR_RST_LLR_AUTO);
    outcome_scale_active = ZR_RST_LLR_SCALE;
  end else if (dut.cpr_sb[ZR_SB_VLD]) begin
    off = dut.cpr_sb[ZR_SB_CMT] ? int'(dut.cpr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]) : L;
    for (int j = 0; j < L; j++) begin
      marked = j >= off;
      auto_scale = marked ? dut.csr_llr_auto : outcome_auto_active;
      outcome_fmt_pipe[0][j] = marked ? dut.csr_fmt : outcome_fmt_active;
      if (auto_scale)
        outcome_scale_pipe[0][8*j+:8] = marked ? dut.mon_llr_scale_cmt : dut.mon_llr_scale;
      else outcome_scale_pipe[0][8*j+:8] = marked ? dut.csr_llr_scale : 8'(outcome_scale_active);
    end
    if (dut.cpr_sb[ZR_SB_CMT]) begin
      outcome_fmt_active   = dut.csr_fmt;
      outcome_auto_active  = dut.csr_llr_auto;
      outcome_scale_active = int'(dut.csr_llr_scale);
    end
  end

  if (rst_n && fec_vld && src_kind == SRC_CHAN) begin
    x_hard = '0;
    x_llr = '0;
    y_hard = '0;
    y_llr = '0;
    x_hard[L*4-1:0] = fec_x_hard;
    x_llr[L*24-1:0] = fec_x_llr;
    y_hard[L*4-1:0] = fec_y_hard;
    y_llr[L*24-1:0] = fec_y_llr;
    tb_fec_beat(longint'(fec_idx), L, scales, fmts, x_hard, x_llr, y_hard, y_llr);
  end
end

// Run until the scored window starts far enough after an event
task automatic outcome_settle(longint event_cycle, string tag);
  longint window_cycle = event_cycle + OUTCOME_SETTLE + OUTCOME_SYMBOLS / L + ZR_LAT_TOTAL;
  if (now() < window_cycle) begin
    $display("outcome: %s, running %0d more cycles so the window starts %0d beats after cycle %0d",
             tag, window_cycle - now(), OUTCOME_SETTLE, event_cycle);
    run_report(int'(window_cycle - now()), tag);
  end
endtask

// Score the last symbols of the FEC port against the transmitter, the
// 16QAM symbols or the QPSK symbols of the window
task automatic check_outcome(string tag, longint event_cycle = 0, real floor_db = -1.0,
                             int max_changes = OUTCOME_CHANGES, bit qpsk = 1'b0);
  real snr_x;
  real snr_y;
  real gain_x;
  real gain_y;
  int delay;
  int swap;
  int changes_x;
  int changes_y;
  int used;
  int clipped;
  string format = qpsk ? "QPSK" : "16QAM";
  if (src_kind != SRC_CHAN) begin
    fail($sformatf("outcome: %s has no channel to score against", tag));
    return;
  end
  if (floor_db < 0.0) floor_db = tb_chan_snr_db() - OUTCOME_MARGIN_DB;
  outcome_settle(event_cycle, tag);
  if (tb_fec_snr(
          OUTCOME_SYMBOLS,
          L,
          int'(qpsk),
          snr_x,
          snr_y,
          delay,
          swap,
          changes_x,
          changes_y,
          gain_x,
          gain_y,
          used,
          clipped
      ) != 0) begin
    fail($sformatf("outcome: %s, no %s symbols to score on the FEC port", tag, format));
    return;
  end
  $display(
      "outcome: %s, FEC port, %0d %s symbols of the last %0d: X %.2f dB, Y %.2f dB (floor %.2f dB), quadrant changes %0d and %0d (bound %0d), amplitude %.3f and %.3f, delay %0d, swap %0d",
      tag, used, format, OUTCOME_SYMBOLS, snr_x, snr_y, floor_db, changes_x, changes_y,
      max_changes, gain_x, gain_y, delay, swap);
  report_snr($sformatf("%s, same window at the zr_dmap input", tag), OUTCOME_SYMBOLS / L);

  // A window cut short by a format change or a saturated LLR cannot give the
  // SNR. Symbols sent in one format and demapped in the other are left out,
  // which near a format switch can be some beats of the window.
  if (used < OUTCOME_SYMBOLS - OUTCOME_SYMBOLS / 8)
    fail($sformatf(
         "outcome: %s, only %0d of the last %0d symbols were sent and demapped in %s",
         tag,
         used,
         OUTCOME_SYMBOLS,
         format
         ));
  if (clipped != 0)
    fail($sformatf(
         "outcome: %s, %0d %s symbols with a saturated LLR, whose value cannot be rebuilt",
         tag,
         clipped,
         format
         ));
  if (snr_x < floor_db || snr_y < floor_db)
    fail($sformatf(
         "outcome: %s, output SNR %.2f / %.2f dB below the floor of %.2f dB",
         tag,
         snr_x,
         snr_y,
         floor_db
         ));
  if (changes_x + changes_y > max_changes)
    fail($sformatf(
         "outcome: %s, %0d quadrant changes in the last %0d symbols, bound %0d",
         tag,
         changes_x + changes_y,
         OUTCOME_SYMBOLS,
         max_changes
         ));
endtask

// m changes while the polarization turns fast, with no freeze
task automatic test_lock_mrot();
  longint symbol;
  lock_start();
  run_report(4000, "lock-mrot");
  report_snr("lock-mrot converged", 1024);
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | 0);
  commit_at(2, 3, 1'b0, "lock-mrot m 8 to 1", symbol);
  run_report(1000, "lock-mrot");
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | 2);
  commit_at(1, L - 1, 1'b0, "lock-mrot m 1 to 4", symbol);
  run_report(1000, "lock-mrot");
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | 1);
  commit_at(0, 5, 1'b0, "lock-mrot m 4 to 2", symbol);
  run_report(1000, "lock-mrot");
  host.write(12'(ZR_UPD_CTRL), (32'(ZR_RST_STEP) << ZR_UPD_CTRL_STEP_SHIFT) | 3);
  commit_at(0, 0, 1'b0, "lock-mrot m 2 to 8", symbol);
  check_outcome("lock-mrot", now());
endtask
