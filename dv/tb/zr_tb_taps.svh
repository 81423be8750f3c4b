// Narrow tap saturation tests, included in zr_tb_top

// Stored tap from a Q0.15 host value, and whether it saturated
function automatic int taps_store(input int value, input int bw, input int d, output bit sat);
  int shift = 15 - bw;
  int top = (1 << (bw - d)) - 1;
  int rounded;
  if (shift == 0) rounded = value;
  else rounded = (value + (1 << (shift - 1)) - ((value < 0) ? 1 : 0)) >>> shift;
  sat = (rounded > top) || (rounded < -top - 1);
  if (rounded > top) rounded = top;
  if (rounded < -top - 1) rounded = -top - 1;
  return rounded;
endfunction

// Host values of the k-th one-bit tap, around its rounding and saturation points
function automatic bit [31:0] taps_edge_word(int c, int k);
  int bw = int'(ZR_TAP_BW[4*c+:4]);
  int lsb = 1 << (15 - bw);
  int half = lsb / 2;
  case (k % 4)
    0: return {16'sd32767, 16'(half)};
    1: return {16'(-half), 16'(half - 1)};
    2: return {16'(half), -16'sd32768};
    default: return {-16'sd1, (bw == 0) ? -16'sd16385 : 16'(-lsb - half)};
  endcase
endfunction

// Saturation bookkeeping from the ports and the tap register
bit taps_watch = 1'b0;
longint taps_sat_sum = 0;
longint taps_edge_sat = 0;
int taps_edge_list[$];

always @(negedge clk) begin : taps_monitor
  int c;
  if (taps_watch && rst_n) begin
    taps_sat_sum += longint'(dut.upd_sat_cnt);
    foreach (taps_edge_list[i]) begin
      c = taps_edge_list[i];
      if (dut.u_upd.tap_sat[2*c+:2] != 2'b00) taps_edge_sat++;
      for (int part = 0; part < 2; part++)
      if (dut.upd_taps[32*c+16*part+:16] != 16'h0000 && dut.upd_taps[32*c+16*part+:16] != 16'hffff)
        fail($sformatf(
             "taps-sat: %s part %0d holds 0x%04h, outside its one stored bit",
             filter_name(
                 c
             ),
             part,
             dut.upd_taps[32*c+16*part+:16]
             ));
    end
  end
end

// Commit an UPD_CTRL word at the next beat
task automatic taps_upd_ctrl(bit [31:0] word, string what);
  host.write(12'(ZR_UPD_CTRL), word);
  arm_next_and_wait(what);
endtask

// Read CNT_TAP_SAT and compare it with the count seen on upd_sat_cnt
task automatic taps_check_count(string when);
  bit [31:0] count;
  host.read(12'(ZR_CNT_TAP_SAT), count);
  $display("taps-sat: CNT_TAP_SAT %0d %s, %0d seen on upd_sat_cnt", count, when, taps_sat_sum);
  if (longint'(count) != taps_sat_sum)
    fail($sformatf(
         "taps-sat: CNT_TAP_SAT is %0d %s, upd_sat_cnt summed to %0d", count, when, taps_sat_sum));
endtask

// One-bit taps of the cross filters pushed past their range by a preload and by updates
task automatic test_taps_sat();
  bit [31:0] upd_reset;
  bit [31:0] frozen;
  bit [31:0] data;
  bit [31:0] seq;
  bit [31:0] seq_after;
  bit [31:0] word;
  bit sat;
  int bw;
  int d;
  int stored[2];
  int expect_sat;
  int waited;
  longint symbol;

  // find the one-bit taps of the cross filters, bw = d
  for (int c = ZR_NTAPS * ZR_FILT_XY; c < ZR_NTAPS * (ZR_FILT_YX + 1); c++)
    if (ZR_TAP_BW[4*c+:4] == ZR_TAP_D[4*c+:4]) taps_edge_list.push_back(c);
  if (taps_edge_list.size() == 0) begin
    fail("taps-sat: the tap table has no cross-filter tap with one stored bit");
    return;
  end
  $display("taps-sat: %0d cross-filter taps with one stored bit", taps_edge_list.size());

  // converge, then freeze every filter so that only host writes saturate
  lock_start();
  run_report(2000, "taps-sat");
  host.read(12'(ZR_UPD_CTRL), upd_reset);
  frozen = upd_reset | ZR_UPD_CTRL_FREEZE_MASK;
  taps_upd_ctrl(frozen, "freeze");
  host.write(12'(ZR_CMD), ZR_CMD_CNT_CLR);
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  run(20);
  taps_watch = 1'b1;
  taps_check_count("after the clear");

  // write the preload with the centre spike and the edge values
  expect_sat   = 0;
  preload_taps = '0;
  for (int c = 0; c < ZR_NCOEF; c++) begin
    bw = int'(ZR_TAP_BW[4*c+:4]);
    d = int'(ZR_TAP_D[4*c+:4]);
    word = (c == 10 || c == 73) ? 32'h0000_6000 : 32'h0;
    foreach (taps_edge_list[i]) if (taps_edge_list[i] == c) word = taps_edge_word(c, i);
    host.write(12'(ZR_TAP_BASE + 4 * c), word);
    for (int part = 0; part < 2; part++) begin
      stored[part] = taps_store(int'($signed(word[16*part+:16])), bw, d, sat);
      expect_sat += int'(sat);
    end
    preload_taps[32*c+:32] = {16'(stored[1]), 16'(stored[0])};
  end
  run(8);
  $display("taps-sat: preload written, %0d parts saturate", expect_sat);
  if (expect_sat == 0) fail("taps-sat: no written part saturates");
  if (taps_sat_sum != longint'(expect_sat))
    fail($sformatf(
         "taps-sat: upd_sat_cnt summed to %0d after the writes, expected %0d",
         taps_sat_sum,
         expect_sat
         ));
  taps_check_count("after the preload writes");
  host.check(12'(ZR_INT_STATUS), ZR_INT_TAP_SAT, ZR_INT_TAP_SAT, "INT_STATUS.TAP_SAT");

  // load the preload and check that nothing wrapped
  preload_ep = (int'(dut.upd_taps_ep) + 1) % (1 << ZR_EPOCH_W);
  preload_watch = 1'b1;
  preload_cycle = -1;
  arm_commit(1, 3, 1'b1, 1'b0, symbol);
  wait_done(done_count + 1, ZR_LAT_TOTAL + 16 * L, "taps-sat preload");
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
  if (preload_watch) fail("taps-sat: the preload never reached the equalizer");
  foreach (taps_edge_list[i]) begin
    int c = taps_edge_list[i];
    if (dut.upd_taps[32*c+:32] != preload_taps[32*c+:32])
      fail($sformatf(
           "taps-sat: %s holds 0x%08h after the preload, expected 0x%08h",
           filter_name(
               c
           ),
           dut.upd_taps[32*c+:32],
           preload_taps[32*c+:32]
           ));
  end

  // read the one-bit taps back through a snapshot
  host.read(12'(ZR_SNAP_SEQ), seq);
  host.write(12'(ZR_CMD), ZR_CMD_SNAP);
  waited = 0;
  do begin
    host.read(12'(ZR_SNAP_SEQ), seq_after);
    waited++;
  end while (seq_after == seq && waited < 16);
  foreach (taps_edge_list[i]) begin
    int c = taps_edge_list[i];
    host.read(12'(ZR_TAP_BASE + 4 * c), data);
    bw = int'(ZR_TAP_BW[4*c+:4]);
    word = {
      16'($signed(preload_taps[32*c+16+:16]) <<< (15 - bw)),
      16'($signed(preload_taps[32*c+:16]) <<< (15 - bw))
    };
    $display("taps-sat: %s wrote 0x%08h, reads 0x%08h", filter_name(c), taps_edge_word(c, i), data);
    if (data != word)
      fail($sformatf("taps-sat: %s reads 0x%08h, expected 0x%08h", filter_name(c), data, word));
  end

  // let xy alone adapt at step 2^0, which pushes its one-bit taps past their range
  taps_upd_ctrl(
      (upd_reset & ~(ZR_UPD_CTRL_STEP_MASK | ZR_UPD_CTRL_FREEZE_MASK)) |
                  (32'hd << ZR_UPD_CTRL_FREEZE_SHIFT),
      "xy at step 1");
  run_report(run_cycles, "taps-sat");
  taps_upd_ctrl(frozen, "freeze again");
  run(ZR_LAT_TOTAL + 40);
  $display("taps-sat: %0d saturating writes of the one-bit taps under adaptation", taps_edge_sat);
  if (taps_edge_sat == 0) fail("taps-sat: no one-bit tap saturated under adaptation");
  taps_check_count("after adaptation");
  if (taps_sat_sum <= longint'(expect_sat)) fail("taps-sat: adaptation added no saturation");
endtask
