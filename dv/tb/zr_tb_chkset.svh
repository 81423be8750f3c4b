// Checker settings around commits and reacquisitions, included in zr_tb_top

// Strobe intervals before and after the commit, and the scout window
localparam int CHKSET_IVL_OLD = 200;
localparam int CHKSET_IVL_NEW = 8;
localparam int CHKSET_FIRST = 1500;
localparam int CHKSET_LAST = 12000;

// Beat offset of the sample switch in the scmt beat, so that the commit
// symbol is lane 0 of the next beat at 8 lanes
localparam int CHKSET_SOFF = 2;

// Cycles from the REACQ write to its beat on csr_sb, and the beats from the
// scmt beat to that beat
localparam int CHKSET_REACQ_LAT = 3;
localparam int CHKSET_REACQ_BEATS = 4;

// Strobes of the running pass
longint chkset_stb_cycle[$];
int chkset_stb_phase[$];
longint chkset_scmt_fe = -1;
bit chkset_watch = 1'b0;

always @(negedge clk) begin : chkset_monitor
  if (rst_n && chkset_watch) begin
    if (syn_stb) begin
      chkset_stb_cycle.push_back(now());
      chkset_stb_phase.push_back(int'(syn_phase));
    end
    if (dut.fe_sb[ZR_SB_VLD] && dut.fe_sb[ZR_SB_SCMT]) chkset_scmt_fe = now();
  end
end

// Reset, then commit the old interval with the delay of the synthesizer
task automatic chkset_start(output longint start);
  chkset_stb_cycle.delete();
  chkset_stb_phase.delete();
  chkset_scmt_fe = -1;
  review_restart(start);
  host.write(12'(ZR_TR_SYN), (32'(CHKSET_IVL_OLD) << ZR_TR_SYN_IVL_SHIFT) | 32'(syn_delay), 1'b0,
             4'hf, 0);
  arm_next_and_wait("old interval");
  chkset_watch = 1'b1;
endtask

// A strobe to word 0 on the scmt beat of a commit that shortens the interval,
// then a reacquisition that reloads the interval counter with the new value.
// No strobe marks the clear because the word is already 0, so the next
// strobe follows the first by less than the old interval.
task automatic test_chk_ivl_reacq();
  longint start;
  longint strobe = -1;
  longint next = -1;
  longint beat;
  longint symbol;
  longint wrote;
  longint reacqs;
  longint dones;
  int zeros = 0;
  bit zero_seen = 1'b0;

  host.gap_max = 0;
  score_on = 1'b0;

  // scout: find a strobe to word 0
  chkset_start(start);
  run_until(start + CHKSET_LAST);
  for (int i = 0; i < chkset_stb_cycle.size(); i++) begin
    if (chkset_stb_phase[i] != 0) continue;
    zeros++;
    if (strobe < 0 && chkset_stb_cycle[i] - start >= CHKSET_FIRST &&
        chkset_stb_cycle[i] - start + CHKSET_IVL_OLD < CHKSET_LAST)
      strobe = chkset_stb_cycle[i] - start;
  end
  $display("chk-ivl-reacq scout: %0d strobes in %0d cycles, %0d of them to word 0",
           chkset_stb_cycle.size(), CHKSET_LAST, zeros);
  if (strobe < 0) begin
    fail($sformatf(
         "chk-ivl-reacq scout: no strobe to word 0 from cycle %0d to %0d",
         CHKSET_FIRST,
         CHKSET_LAST - CHKSET_IVL_OLD
         ));
    return;
  end
  $display("chk-ivl-reacq scout: strobe to word 0 at cycle %0d after reset", strobe);

  // pass: the scmt beat on fe_sb in the cycle of that strobe
  chkset_start(start);
  run_until(start + strobe - ZR_LAT_FE - 40);
  beat   = in_beats + (start + strobe - ZR_LAT_FE - now());
  symbol = beat * L + (CHKSET_SOFF + 10 + ZR_SMP_LOOKBACK) / 2;
  host.write(12'(ZR_TR_SYN), (32'(CHKSET_IVL_NEW) << ZR_TR_SYN_IVL_SHIFT) | 32'(syn_delay), 1'b0,
             4'hf, 0);
  dones = done_count;
  review_arm(symbol, 1'b0);
  $display("chk-ivl-reacq: interval %0d committed at symbol %0d, scmt beat %0d", CHKSET_IVL_NEW,
           symbol, beat);

  // the REACQ beat follows the switch beat of the interval
  reacqs = reacq_count;
  run_until(start + strobe - ZR_LAT_FE + CHKSET_REACQ_BEATS - CHKSET_REACQ_LAT);
  wrote = now();
  host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'hf, 0);
  run_until(start + strobe + CHKSET_IVL_OLD);

  // the case must have been reached
  if (chkset_scmt_fe != start + strobe)
    fail($sformatf(
         "chk-ivl-reacq: scmt on fe_sb at cycle %0d, the strobe at %0d",
         chkset_scmt_fe - start,
         strobe
         ));
  if (reacq_count != reacqs + 1 || reacq_cycle != wrote + CHKSET_REACQ_LAT)
    fail($sformatf(
         "chk-ivl-reacq: REACQ written at cycle %0d reached csr_sb at %0d",
         wrote - start,
         reacq_cycle - start
         ));
  for (int i = 0; i < chkset_stb_cycle.size(); i++) begin
    if (chkset_stb_cycle[i] == start + strobe && chkset_stb_phase[i] == 0) zero_seen = 1'b1;
    if (chkset_stb_cycle[i] > start + strobe && next < 0) next = chkset_stb_cycle[i] - start;
  end
  if (!zero_seen) fail($sformatf("chk-ivl-reacq: no strobe to word 0 at cycle %0d", strobe));
  if (next < 0) fail("chk-ivl-reacq: no strobe within the old interval after the scmt strobe");
  else
    $display(
        "chk-ivl-reacq: strobes at cycles %0d and %0d, %0d apart, reacq on fe_sb at %0d",
        strobe,
        next,
        next - strobe,
        reacq_cycle + ZR_LAT_FE - start
    );
  wait_done(dones + 1, ZR_LAT_TOTAL + 8 * L, "new interval");
  run_report(1000, "chk-ivl-reacq");
  chkset_watch = 1'b0;
endtask

