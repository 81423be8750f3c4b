// Coarse interval commits met by a reacquisition, included in zr_tb_top

// Loss of signal after 8 dark beats and its release after 32 bright ones,
// committed with the first interval
localparam int TRIVL_LOS_ON = 8;
localparam int TRIVL_LOS_OFF = 32;
localparam int TRIVL_DARK = 48;

// Cycles from the first dark beat on the ADC port to the first reacq beat on
// csr_sb: zr_fe latency, the run of dark beats, one cycle for the decision
// and two for zr_csr
localparam int TRIVL_LOS_LAT = ZR_LAT_FE + TRIVL_LOS_ON + 2;

// zr_tr clears in cycle m + 9 for a reacq beat on fe_* in cycle m
localparam int TRIVL_CLEAR = 9;

// Cycles a decision takes to its strobe
localparam int TRIVL_STB = 3;

// Cycles watched after the last clear, and cycles to settle after a pass
localparam int TRIVL_WATCH = 300;
localparam int TRIVL_SETTLE = 1200;
localparam int TRIVL_RING = 1024;

// Phase word by cycle, strobes and marked beats of the watched stretch
bit [ZR_SYN_W-1:0] trivl_phase[TRIVL_RING];
longint trivl_strobes[$];
longint trivl_csr_reacq[$];
longint trivl_fe_reacq[$];
longint trivl_scmt_cycle = -1;
int trivl_scmt_soff = 0;
bit trivl_watch = 1'b0;
int trivl_close = 0;

// Attempts of a pass until a strobe follows the reacquisition strobe sooner
// than the old interval
localparam int TRIVL_TRIES = 3;

always @(negedge clk) begin : trivl_monitor
  if (rst_n) begin
    trivl_phase[trivl_slot(now())] = syn_phase;
    if (trivl_watch) begin
      if (syn_stb) trivl_strobes.push_back(now());
      if (dut.csr_sb[ZR_SB_VLD] && dut.csr_sb[ZR_SB_REACQ]) trivl_csr_reacq.push_back(now());
      if (dut.fe_sb[ZR_SB_VLD] && dut.fe_sb[ZR_SB_REACQ]) trivl_fe_reacq.push_back(now());
      if (dut.csr_sb[ZR_SB_VLD] && dut.csr_sb[ZR_SB_SCMT]) begin
        trivl_scmt_cycle = now();
        trivl_scmt_soff  = int'(dut.csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]);
      end
    end
  end
end

function automatic int trivl_slot(longint cycle);
  return int'(cycle % longint'(TRIVL_RING));
endfunction

function automatic int trivl_ceil(int num, int den);
  return (num + den - 1) / den;
endfunction

// Beats from the scmt beat to the first beat that begins at or after Q
function automatic int trivl_scmt_to_switch(int soff);
  return trivl_ceil(soff + ZR_DUAL_SPAN, 2 * L);
endfunction

// Beats from the cmt beat of a commit on lane 0 to the switch beat of zr_tr
function automatic int trivl_cmt_to_switch();
  int scmt_beats = trivl_ceil(10 + ZR_SMP_LOOKBACK, 2 * L);
  return trivl_scmt_to_switch(2 * L * scmt_beats - 10 - ZR_SMP_LOOKBACK) - scmt_beats;
endfunction

function automatic bit [31:0] trivl_syn_word(int ivl);
  return (32'(ivl) << ZR_TR_SYN_IVL_SHIFT) | 32'(syn_delay);
endfunction

// Wait at falling edges for the next strobe
task automatic trivl_wait_strobe(int limit, output longint strobe);
  strobe = -1;
  for (int i = 0; i < limit && strobe < 0; i++) begin
    @(negedge clk);
    if (syn_stb) strobe = now();
  end
endtask

// Check the strobes of a pass against the interval counter of the chapter:
// the old grid up to the clear, the reacquisition strobe in the cycle after
// the first clear, nothing during the clears, the new grid after the last
task automatic trivl_check_strobes(string tag, int old_ivl, int new_ivl, longint decided,
                                   longint old_end, longint first_clear, longint last_clear,
                                   int beats, output longint gap);
  bit reacq_strobe = 1'b0;
  longint next_strobe = -1;
  longint s;
  foreach (trivl_strobes[i]) begin
    s = trivl_strobes[i];
    if (s <= old_end) begin
      if ((s - decided - longint'(TRIVL_STB)) % longint'(old_ivl) != 0)
        fail($sformatf("%s: strobe in cycle %0d is off the grid of interval %0d", tag, s, old_ivl));
    end else if (s <= first_clear) begin
      continue;
    end else if (s == first_clear + 1) begin
      reacq_strobe = 1'b1;
      if (trivl_phase[trivl_slot(s)] != 0)
        fail($sformatf(
             "%s: the reacquisition strobe shows word %0d", tag, trivl_phase[trivl_slot(s)]));
    end else if (s < last_clear + new_ivl + TRIVL_STB) begin
      fail($sformatf("%s: strobe in cycle %0d, %0d after the last clear", tag, s, s - last_clear));
    end else if ((s - last_clear - longint'(TRIVL_STB)) % longint'(new_ivl) != 0) begin
      fail($sformatf(
           "%s: strobe in cycle %0d, %0d after the last clear, is off the grid of interval %0d",
           tag,
           s,
           s - last_clear,
           new_ivl
           ));
    end else if (next_strobe < 0) begin
      next_strobe = s;
    end
  end
  if (!reacq_strobe)
    fail($sformatf("%s: no strobe in cycle %0d after the clear", tag, first_clear + 1));
  if (next_strobe < 0) begin
    fail($sformatf("%s: no strobe within %0d cycles after the last clear", tag, TRIVL_WATCH));
    gap = -1;
    return;
  end
  gap = next_strobe - first_clear - 1;
  $display(
      "%s: reacquisition strobe in cycle %0d, the next %0d cycles later (interval %0d before the commit, %0d after, %0d reacq beats)",
      tag, first_clear + 1, gap, old_ivl, new_ivl, beats);
endtask

// One pass: the old interval in force, the new one armed with NEXT right
// after a coarse decision, and a reacquisition on beat m + beat, from the
// host or from a loss of signal whose first reacq beat is aimed at m
task automatic trivl_pass(int old_ivl, int new_ivl, int beat, bit los, string tag,
                          output bit reached);
  longint strobe;
  longint arm;
  longint dark;
  longint marks;
  longint dones;
  longint predicted;
  longint observed;
  longint first_clear;
  longint last_clear;
  longint gap;
  longint start;
  bit [31:0] status;
  reached = 1'b1;

  // the old interval, with at least one of its decisions behind it
  $display("%s: interval %0d committed", tag, old_ivl);
  host.write(12'(ZR_TR_SYN), trivl_syn_word(old_ivl));
  arm_next_and_wait($sformatf("%s interval %0d", tag, old_ivl));
  run(old_ivl + 50);

  // stage the new interval and find a decision by its strobe
  host.write(12'(ZR_TR_SYN), trivl_syn_word(new_ivl));
  trivl_wait_strobe(4 * old_ivl + 64, strobe);
  if (strobe < 0) begin
    fail($sformatf("%s: no strobe within %0d cycles at interval %0d", tag, 4 * old_ivl + 64, old_ivl
         ));
    return;
  end
  @(posedge clk);
  trivl_strobes.delete();
  trivl_csr_reacq.delete();
  trivl_fe_reacq.delete();
  trivl_scmt_cycle = -1;
  trivl_watch = 1'b1;
  marks = cmt_count;
  dones = done_count;

  // arm at once, or so that the first reacq beat of the loss meets m
  arm = now();
  dark = -1;
  if (los) begin
    dark = now();
    tb_chan_set_los(1);
    arm = dark + TRIVL_LOS_LAT - 5 - trivl_cmt_to_switch();
  end
  run_until(arm);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_NEXT, 1'b0, 4'hf, 0);
  predicted = arm + 5 + trivl_cmt_to_switch();
  $display("%s: decision in cycle %0d, arm in cycle %0d, switch beat m on csr_sb in cycle %0d",
           tag, strobe - TRIVL_STB, arm, predicted);

  // REACQ reaches csr_sb three cycles after its write starts
  if (!los) begin
    run_until(predicted + beat - 3);
    host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  end else begin
    run_until(dark + TRIVL_DARK);
    tb_chan_set_los(0);
    start = now();
    do begin
      run(16);
      host.read(12'(ZR_STATUS), status);
    end while ((status & ZR_STATUS_LOS) != 0 && now() - start < 2000);
    if ((status & ZR_STATUS_LOS) != 0) fail($sformatf("%s: loss of signal not released", tag));
    run(64);
  end
  wait_done(dones + 1, ZR_LAT_TOTAL + 16 * L, $sformatf("%s interval %0d", tag, new_ivl));
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // the markers where the arm put them, and m from the scmt beat
  if (cmt_count != marks + 1 || cmt_cycle != arm + 5 || cmt_symbol % L != 0)
    fail($sformatf(
         "%s: %0d cmt beats, the last in cycle %0d, expected one in cycle %0d",
         tag,
         cmt_count - marks,
         cmt_cycle,
         arm + 5
         ));
  if (trivl_scmt_cycle < 0) begin
    fail($sformatf("%s: no scmt beat on csr_sb", tag));
    trivl_watch = 1'b0;
    return;
  end
  observed = trivl_scmt_cycle + trivl_scmt_to_switch(trivl_scmt_soff);
  if (observed != predicted)
    fail($sformatf(
         "%s: scmt in cycle %0d with soff %0d puts m in cycle %0d, not %0d",
         tag,
         trivl_scmt_cycle,
         trivl_scmt_soff,
         observed,
         predicted
         ));

  // the reacq beats on csr_sb and fe_*
  if (trivl_csr_reacq.size() == 0 || trivl_fe_reacq.size() != trivl_csr_reacq.size()) begin
    fail($sformatf(
         "%s: %0d reacq beats on csr_sb and %0d on fe_sb",
         tag,
         trivl_csr_reacq.size(),
         trivl_fe_reacq.size()
         ));
    trivl_watch = 1'b0;
    return;
  end
  if (trivl_fe_reacq[0] != trivl_csr_reacq[0] + ZR_LAT_FE)
    fail($sformatf(
         "%s: reacq beat on csr_sb in cycle %0d and on fe_sb in cycle %0d",
         tag,
         trivl_csr_reacq[0],
         trivl_fe_reacq[0]
         ));
  if (!los && (trivl_csr_reacq.size() != 1 || trivl_csr_reacq[0] != predicted + beat))
    fail($sformatf(
         "%s: REACQ on csr_sb in cycle %0d, expected m + %0d in cycle %0d",
         tag,
         trivl_csr_reacq[0],
         beat,
         predicted + beat
         ));
  if (los) begin
    $display(
        "%s: first dark beat in cycle %0d, first reacq beat on csr_sb in cycle %0d (m %s), %0d reacq beats",
        tag, dark, trivl_csr_reacq[0], review_sgn(trivl_csr_reacq[0] - predicted),
        trivl_csr_reacq.size());
    if (trivl_csr_reacq[0] < predicted || trivl_csr_reacq[0] > predicted + 2)
      fail($sformatf(
           "%s: the loss of signal reached csr_sb at m %s, not at m to m + 2",
           tag,
           review_sgn(
               trivl_csr_reacq[0] - predicted
           )
           ));
  end

  // the word must be off 0 at the first clear, or no reacquisition strobe follows
  first_clear = trivl_fe_reacq[0] + TRIVL_CLEAR;
  last_clear  = trivl_fe_reacq[$] + TRIVL_CLEAR;
  if (trivl_phase[trivl_slot(first_clear)] == 0) begin
    fail($sformatf(
         "%s: syn_phase is 0 at the clear in cycle %0d, no reacquisition strobe", tag, first_clear
         ));
    trivl_watch = 1'b0;
    return;
  end
  run_until(last_clear + TRIVL_WATCH);
  trivl_watch = 1'b0;
  trivl_check_strobes(tag, old_ivl, new_ivl, strobe - TRIVL_STB,
                      predicted + ZR_LAT_FE + TRIVL_CLEAR - 1, first_clear, last_clear,
                      trivl_csr_reacq.size(), gap);

  // a pass whose next strobe keeps the old interval misses the case, and a
  // pass without a next strobe has failed already
  reached = gap < old_ivl;
  if (!reached)
    $display(
        "%s: the strobe after the reacquisition strobe kept the old interval of %0d", tag, old_ivl
    );

  // let the loop settle on the new interval
  run_report(TRIVL_SETTLE, tag);
endtask

// Repeat a pass until it reaches the case, which depends on the data
task automatic trivl_try(int old_ivl, int new_ivl, int beat, bit los, string tag);
  bit reached;
  for (int attempt = 1; attempt <= TRIVL_TRIES; attempt++) begin
    trivl_pass(old_ivl, new_ivl, beat, los, tag, reached);
    if (reached) begin
      trivl_close++;
      return;
    end
    $display("%s: attempt %0d of %0d missed the case", tag, attempt, TRIVL_TRIES);
  end
  fail($sformatf(
       "%s: no strobe within the old interval of the reacquisition strobe in %0d attempts",
       tag,
       TRIVL_TRIES
       ));
endtask

// Interval commits with a reacquisition at and after the switch beat, in
// lockstep on a clock offset, so that every decision moves the word
task automatic test_tr_reacq_ivl();
  lock_start();
  run_report(TRIVL_SETTLE, "tr-reacq-ivl");
  host.write(12'(ZR_MON_LOS_BEATS),
             (32'(TRIVL_LOS_OFF) << ZR_MON_LOS_BEATS_OFF_SHIFT) | 32'(TRIVL_LOS_ON));
  trivl_try(200, 5, 0, 1'b0, "tr-reacq-ivl 200 to 5, REACQ on m");
  trivl_try(200, 5, 1, 1'b0, "tr-reacq-ivl 200 to 5, REACQ on m + 1");
  trivl_try(200, 5, 2, 1'b0, "tr-reacq-ivl 200 to 5, REACQ on m + 2");
  trivl_try(8, 3, 0, 1'b0, "tr-reacq-ivl 8 to 3, REACQ on m");
  trivl_try(245, 7, 0, 1'b0, "tr-reacq-ivl 245 to 7, REACQ on m");
  trivl_try(200, 5, 0, 1'b1, "tr-reacq-ivl 200 to 5, loss of signal at m");
  $display(
      "tr-reacq-ivl: %0d of 6 passes had a strobe sooner than the old interval after the reacquisition strobe",
      trivl_close);
endtask
