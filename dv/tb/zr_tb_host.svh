// Register access helpers and the APB and commit tests, included in zr_tb_top

// Byte-lane mask of a write strobe
function automatic bit [31:0] strb_mask(bit [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

// Index that INDEX_LO must return for a read whose access edge just passed
function automatic longint index_after_access();
  return in_beats * L;
endfunction

// Read and check STATUS under a mask
task automatic expect_status(bit [31:0] exp, bit [31:0] mask, string when);
  host.check(12'(ZR_STATUS), exp, mask, $sformatf("STATUS %s", when));
endtask

// Wait at falling edges until a condition holds, failing after a limit
task automatic wait_cmt(longint count, int limit, string what);
  int waited = 0;
  while (cmt_count < count && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (cmt_count < count) fail($sformatf("commit: no marker for %s within %0d cycles", what, limit));
endtask

task automatic wait_done(longint count, int limit, string what);
  int waited = 0;
  while (done_count < count && waited < limit) begin
    @(negedge clk);
    waited++;
  end
  if (done_count < count)
    fail($sformatf("commit: %s did not reach zr_dmap within %0d cycles", what, limit));
  @(posedge clk);
endtask

// Arm a commit at beats_ahead beats and lane off past the earliest S
task automatic arm_commit(input int beats_ahead, input int off, input bit pre, input bit exp_err,
                          output longint symbol, input int adjust = 0, input bit next = 1'b0);
  bit [31:0] index_lo;
  longint arm_index;

  // read the index, then three transfers back to back
  host.read(12'(ZR_INDEX_LO), index_lo);
  if (longint'(index_lo) != (index_after_access() & 64'hffffffff))
    fail($sformatf("INDEX_LO reads %0d, expected %0d", index_lo, index_after_access()));
  arm_index = longint'(index_lo) + 6 * L;
  symbol = arm_index + 3 * L + beats_ahead * L + off + adjust;
  host.write(12'(ZR_CMT_IDX_LO), symbol[31:0], 1'b0, 4'hf, 0);
  host.write(12'(ZR_CMT_IDX_HI), symbol[63:32], 1'b0, 4'hf, 0);
  host.write(12'(ZR_CMT_CTRL),
             ZR_CMT_CTRL_ARM | (pre ? ZR_CMT_CTRL_PRE : 0) | (next ? ZR_CMT_CTRL_NEXT : 0), exp_err,
             4'hf, 0);
  if (next) symbol = arm_index + 3 * L;
endtask

// Every setting port of zr_csr, to prove it holds still while the bank is locked
function automatic bit [255:0] csr_settings();
  return {
    dut.csr_fmt,
    dut.csr_dc_en,
    dut.csr_dc_shift,
    dut.csr_tr_en,
    dut.csr_tr_kp,
    dut.csr_tr_ki,
    dut.csr_tr_dly,
    dut.csr_tr_ivl,
    dut.csr_cma_beats,
    dut.csr_cma_r2,
    dut.csr_qpsk_r2,
    dut.csr_qam_r2a,
    dut.csr_qam_r2b,
    dut.csr_qam_r2c,
    dut.csr_qam_thr_lo,
    dut.csr_qam_thr_hi,
    dut.csr_upd_msel,
    dut.csr_upd_step,
    dut.csr_upd_freeze,
    dut.csr_upd_leak,
    dut.csr_upd_spike,
    dut.csr_foe_en,
    dut.csr_foe_avg,
    dut.csr_foe_alpha,
    dut.csr_cpr_en,
    dut.csr_slip_thr,
    dut.csr_llr_scale
  };
endfunction

bit settings_watch = 1'b0;
bit [255:0] settings_held;

always @(negedge clk) begin
  if (settings_watch && rst_n && csr_settings() != settings_held) begin
    fail($sformatf("commit: a csr_* setting changed at cycle %0d while the bank was locked", now()
         ));
    settings_watch = 1'b0;
  end
end

// Register reset values, access types, strobes and refusals
task automatic test_apb();
  int count;
  bit [31:0] data;
  bit [31:0] old_value;
  bit [31:0] value;
  bit [31:0] expected;
  bit [3:0] strb;
  bit [11:0] addr;
  longint symbol;
  bit [11:0] unmapped[$] = '{
      12'h008,
      12'h00C,
      12'h02C,
      12'h038,
      12'h040,
      12'h0FC,
      12'h104,
      12'h128,
      12'h15C,
      12'h16C,
      12'h174,
      12'h184,
      12'h194,
      12'h1FC,
      12'h20C,
      12'h400,
      12'h7FC,
      12'hA00,
      12'hFFC
  };

  // reset values with a quiet input, so no counter or readout moves
  src_kind = SRC_ZERO;
  apply_reset(4);
  count = tb_reg_count(L);
  $display("apb: %0d registers in the header table", count);
  for (int i = 0; i < count; i++) begin
    addr = 12'(tb_reg_addr(i));
    host.read(addr, data);
    if ((data & ~tb_reg_bits(i)) != 0)
      fail($sformatf("apb: %s reads 0x%08h with unimplemented bits set", tb_reg_name(i), data));
    if (tb_reg_name(i) == "INDEX_LO") begin
      if (longint'(data) != index_after_access())
        fail($sformatf("apb: INDEX_LO reads %0d, expected %0d", data, index_after_access()));
    end else if ((tb_reg_flags(i) & ZR_FLAG_LIVE) != 0) begin
      $display("apb: %s reads 0x%08h (live readout, reset value not checked)", tb_reg_name(i),
               data);
    end else if (data != tb_reg_reset(i)) begin
      fail($sformatf(
           "apb: %s resets to 0x%08h, expected 0x%08h", tb_reg_name(i), data, tb_reg_reset(i)));
    end
  end
  $display("apb: reset values checked, %0d wait states on the first access after reset",
           host.wait_states);
  if (host.wait_states > 1) fail("apb: more than one wait state after reset");
  host.wait_states = 0;

  // access types, with random strobes on the writable registers
  for (int i = 0; i < count; i++) begin
    addr  = 12'(tb_reg_addr(i));
    value = $urandom;
    strb  = 4'($urandom_range(15, 1));
    case (tb_reg_access(
        i
    ))
      ZR_ACC_RO: begin
        host.write(addr, value, 1'b1);
        if (tb_reg_name(i) == "ID" || tb_reg_name(i) == "CONFIG")
          host.check(addr, tb_reg_reset(i), 32'hffffffff, $sformatf(
                     "%s after a refused write", tb_reg_name(i)));
      end
      ZR_ACC_RW: begin
        host.read(addr, old_value);
        if (tb_reg_name(i) == "UPD_CTRL") value[1:0] = 2'($urandom_range(3, 0));
        host.write(addr, value, 1'b0, strb);
        expected = ((old_value & ~strb_mask(strb)) | (value & strb_mask(strb))) & tb_reg_bits(i);
        host.check(addr, expected, 32'hffffffff, $sformatf(
                   "%s after a write with strobes %04b", tb_reg_name(i), strb));
        host.write(addr, old_value);
        host.check(addr, old_value, 32'hffffffff, $sformatf("%s restored", tb_reg_name(i)));
      end
      ZR_ACC_W1C: begin
        host.write(addr, 32'hffffffff);
        host.check(addr, 0, 32'hffffffff, $sformatf("%s after writing ones", tb_reg_name(i)));
      end
      ZR_ACC_WO: begin
        host.write(addr, 32'h0);
        host.check(addr, 0, 32'hffffffff, $sformatf("%s read back", tb_reg_name(i)));
      end
      default: fail($sformatf("apb: %s has an unknown access type", tb_reg_name(i)));
    endcase
  end
  $display("apb: access types checked");

  // the low address bits and pprot are ignored
  for (int b = 1; b < 4; b++)
    host.check(12'(ZR_ID + b), ZR_ID_VALUE, 32'hffffffff, "ID, unaligned");
  host.write(12'(ZR_DMAP_CTRL + 2), 32'h55);
  host.check(12'(ZR_DMAP_CTRL), 32'h55, 32'hffffffff, "DMAP_CTRL written at an unaligned address");
  host.write(12'(ZR_DMAP_CTRL), ZR_DMAP_CTRL_RESET);

  // byte strobes one at a time
  host.write(12'(ZR_CMT_IDX_LO), 32'h0);
  for (int b = 0; b < 4; b++) host.write(12'(ZR_CMT_IDX_LO), 32'h11223344, 1'b0, 4'(1 << b));
  host.check(12'(ZR_CMT_IDX_LO), 32'h11223344, 32'hffffffff, "CMT_IDX_LO built byte by byte");
  host.write(12'(ZR_CMT_IDX_LO), 32'hffffffff, 1'b0, 4'h0);
  host.check(12'(ZR_CMT_IDX_LO), 32'h11223344, 32'hffffffff, "CMT_IDX_LO after empty strobes");
  host.write(12'(ZR_CMT_IDX_LO), 32'h0);
  $display("apb: strobes and unaligned addresses checked");

  // unmapped addresses, read and write
  foreach (unmapped[k]) begin
    host.read(unmapped[k], data, 1'b1);
    if (data != 0)
      fail($sformatf("apb: refused read of 0x%03h returned 0x%08h", unmapped[k], data));
    host.write(unmapped[k], $urandom, 1'b1);
  end

  // tap window bounds and strobes
  host.read(12'(ZR_TAP_BASE + 4 * (ZR_TAP_WORDS - 1)), data);
  for (int c = ZR_TAP_WORDS; c < ZR_TAP_SPAN_WORDS; c += 13) begin
    host.read(12'(ZR_TAP_BASE + 4 * c), data, 1'b1);
    host.write(12'(ZR_TAP_BASE + 4 * c), $urandom, 1'b1);
  end
  host.read(12'(ZR_TAP_BASE + 4 * (ZR_TAP_SPAN_WORDS - 1)), data, 1'b1);
  host.write(12'(ZR_TAP_BASE), 32'h0000_1000, 1'b1, 4'b0011);
  host.write(12'(ZR_TAP_BASE), 32'h0000_1000, 1'b1, 4'b0111);
  host.write(12'(ZR_TAP_BASE), 32'h0000_1000, 1'b0, 4'b1111);
  $display("apb: unmapped addresses and tap window bounds refused");

  // refused commands
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_CANCEL, 1'b1);
  expect_status(0, ZR_STATUS_LOCKED | ZR_STATUS_ARM_REFUSED | ZR_STATUS_CANCEL_REFUSED,
                "after ARM with CANCEL");
  host.check(12'(ZR_INT_STATUS), 0, ZR_INT_CMT_FAIL, "CMT_FAIL after ARM with CANCEL");
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL, 1'b1);
  expect_status(ZR_STATUS_CANCEL_REFUSED, ZR_STATUS_CANCEL_REFUSED | ZR_STATUS_LOCKED,
                "after a cancel with nothing armed");
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM | ZR_CMT_CTRL_CANCEL, 1'b0, 4'b1110);
  host.write(12'(ZR_CMD), ZR_CMD_REACQ, 1'b0, 4'b1110);
  arm_commit(0, 0, 1'b0, 1'b1, symbol, -1);
  expect_status(ZR_STATUS_ARM_REFUSED, ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED,
                "after an arm one symbol too close");
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_FAIL, ZR_INT_CMT_FAIL, "CMT_FAIL after a refused arm");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);

  // locked bank: every shadowed register and the tap window refuse writes
  arm_commit(1000, 3, 1'b0, 1'b0, symbol);
  expect_status(ZR_STATUS_ARMED | ZR_STATUS_LOCKED,
                ZR_STATUS_ARMED | ZR_STATUS_LOCKED | ZR_STATUS_MARKED | ZR_STATUS_ARM_REFUSED,
                "after an accepted arm");
  for (int i = 0; i < count; i++) begin
    if ((tb_reg_flags(i) & ZR_FLAG_SHADOW) == 0) continue;
    addr = 12'(tb_reg_addr(i));
    host.read(addr, old_value);
    host.write(addr, ~old_value, 1'b1);
    host.check(addr, old_value, 32'hffffffff, $sformatf("%s after a refused write", tb_reg_name(i)
               ));
  end
  host.write(12'(ZR_TAP_BASE + 4), 32'h0100_0100, 1'b1);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM, 1'b1);
  expect_status(ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED, ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED,
                "after an arm while armed");
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL);
  expect_status(0, ZR_STATUS_ARMED | ZR_STATUS_LOCKED | ZR_STATUS_CANCEL_REFUSED,
                "after an accepted cancel");
  host.write(12'(ZR_MODE), ZR_MODE_RESET);
  host.write(12'(ZR_TAP_BASE + 4), 32'h0100_0100);
  $display("apb: locked bank, refused arms and cancels checked");
  if (L < 8) begin
    host.write(12'(ZR_UPD_CTRL), 32'h0000_0603, 1'b1);
  end else begin
    $display("apb: an MSEL above the update lanes cannot occur at %0d lanes", L);
  end

  // wait states and back-to-back transfers
  host.gap_max = 0;
  for (int k = 0; k < 64; k++) begin
    if (k % 2 == 0) host.check(12'(ZR_ID), ZR_ID_VALUE, 32'hffffffff, "ID back to back");
    else host.write(12'(ZR_INT_ENABLE), k & ZR_INT_ALL);
  end
  host.write(12'(ZR_INT_ENABLE), 0);
  host.gap_max = 4;
  for (int k = 0; k < 32; k++)
    host.check(12'(ZR_CONFIG), tb_reg_reset(1), 32'hffffffff, "CONFIG with random gaps");
  if (host.wait_states != 0)
    fail($sformatf("apb: %0d wait states outside reset", host.wait_states));
  $display("apb: %0d transfers, %0d back to back", host.transfers, host.back_to_back);
  run(run_cycles);
endtask

// One commit from arm to completion, with its timing at the top
task automatic commit_once(int beats_ahead, int off, string what);
  longint symbol;
  longint marks;
  longint dones;
  bit [31:0] data;

  marks = cmt_count;
  dones = done_count;
  host.write(12'(ZR_DMAP_CTRL), 32'($urandom_range(255, 1)));
  arm_commit(beats_ahead, off, 1'b0, 1'b0, symbol);
  settings_held  = csr_settings();
  settings_watch = 1'b1;
  expect_status(ZR_STATUS_LOCKED, ZR_STATUS_LOCKED | ZR_STATUS_DONE, $sformatf("armed, %s", what));
  host.write(12'(ZR_DMAP_CTRL), 32'h7, 1'b1);

  // marker on the beat that holds S, at the right lane
  wait_cmt(marks + 1, 20 * L, what);
  if (cmt_symbol != symbol)
    fail($sformatf("commit: %s marker at symbol %0d, armed for %0d", what, cmt_symbol, symbol));
  if (scmt_point != 2 * symbol - 10 - ZR_SMP_LOOKBACK)
    fail($sformatf(
         "commit: %s sample switch at %0d, expected %0d",
         what,
         scmt_point,
         2 * symbol - 10 - ZR_SMP_LOOKBACK
         ));
  @(posedge clk);
  expect_status(ZR_STATUS_MARKED | ZR_STATUS_LOCKED,
                ZR_STATUS_MARKED | ZR_STATUS_LOCKED | ZR_STATUS_ARMED, $sformatf("marked, %s", what
                ));

  // completion, ZR_LAT_TOTAL after the marker, then the interrupt
  wait_done(dones + 1, ZR_LAT_TOTAL + 8, what);
  settings_watch = 1'b0;
  if (done_cycle - cmt_cycle != ZR_LAT_TOTAL)
    fail($sformatf("commit: %s marker took %0d cycles to zr_dmap", what, done_cycle - cmt_cycle));
  run(2);
  if (irq_rise_cycle != done_cycle + 2)
    fail($sformatf(
         "commit: %s irq rose at cycle %0d, marker left zr_dmap in cycle %0d",
         what,
         irq_rise_cycle,
         done_cycle
         ));
  expect_status(ZR_STATUS_DONE,
                ZR_STATUS_DONE | ZR_STATUS_LOCKED | ZR_STATUS_MARKED | ZR_STATUS_ARMED, $sformatf(
                "done, %s", what));
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE, ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL, $sformatf(
             "INT_STATUS, %s", what));
  host.write(12'(ZR_INT_STATUS), ZR_INT_CMT_DONE);
  run(2);
  if (irq) fail($sformatf("commit: irq still high after clearing CMT_DONE, %s", what));

  // the bank is open again
  host.write(12'(ZR_DMAP_CTRL), ZR_DMAP_CTRL_RESET);
  host.read(12'(ZR_DMAP_CTRL), data);
  if (data != ZR_DMAP_CTRL_RESET) fail($sformatf("commit: bank still locked after %s", what));
  $display("commit: %s at symbol %0d (beat %0d lane %0d) done", what, symbol, symbol / L,
           symbol % L);
endtask

// Commits at the top: offsets, lead, in-flight refusals, cancel, interrupt, unlock
task automatic test_commit();
  longint symbol;
  longint marks;
  bit [31:0] data;

  apply_reset(4);
  wait_fec();
  host.write(12'(ZR_INT_ENABLE), ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL);

  // offsets within a beat
  commit_once(0, 0, "offset 0");
  commit_once(2, 1, "offset 1");
  commit_once(1, L - 1, $sformatf("offset %0d", L - 1));
  commit_once(0, 6, "offset 6");
  commit_once(0, 5, "offset 5");

  // the lead: one symbol too close is refused, the earliest S is taken
  arm_commit(0, 0, 1'b0, 1'b1, symbol, -1);
  expect_status(ZR_STATUS_ARM_REFUSED, ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED, "too-late arm");
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_FAIL, ZR_INT_CMT_FAIL, "CMT_FAIL after a too-late arm");
  run(1);
  if (!irq) fail("commit: no interrupt for a refused arm");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  commit_once(0, 0, "earliest symbol");

  // arm and shadow writes while in flight
  marks = cmt_count;
  arm_commit(4, 2, 1'b0, 1'b0, symbol);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_ARM, 1'b1);
  host.write(12'(ZR_MODE), 0, 1'b1);
  host.check(12'(ZR_MODE), ZR_MODE_RESET, 32'hffffffff, "MODE after a refused write");
  expect_status(ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED, ZR_STATUS_ARM_REFUSED | ZR_STATUS_LOCKED,
                "arm while in flight");
  wait_cmt(marks + 1, 20 * L, "the commit that stayed armed");
  if (cmt_symbol != symbol) fail("commit: a refused arm moved the commit in flight");
  wait_done(done_count + 1, ZR_LAT_TOTAL + 8, "commit in flight");
  run(2);
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  $display("commit: arm and shadow write while in flight refused");

  // cancel before the marker: nothing is marked and the bank opens
  marks = cmt_count;
  arm_commit(6, 3, 1'b0, 1'b0, symbol);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL);
  expect_status(0, ZR_STATUS_LOCKED | ZR_STATUS_ARMED | ZR_STATUS_CANCEL_REFUSED, "cancelled");
  host.check(12'(ZR_INT_STATUS), ZR_INT_CMT_FAIL, ZR_INT_CMT_DONE | ZR_INT_CMT_FAIL,
             "CMT_FAIL after a cancel");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  host.write(12'(ZR_MODE), ZR_MODE_RESET);
  run(12 * L);
  if (cmt_count != marks) fail("commit: a cancelled commit set a marker");
  $display("commit: cancel before the marker accepted");

  // cancel after the sample marker and before the commit marker is refused
  marks = scmt_count;
  arm_commit(0, 1, 1'b0, 1'b0, symbol);
  while (scmt_count == marks) @(negedge clk);
  @(posedge clk);
  host.write(12'(ZR_CMT_CTRL), ZR_CMT_CTRL_CANCEL, 1'b1, 4'hf, 0);
  expect_status(ZR_STATUS_CANCEL_REFUSED | ZR_STATUS_LOCKED,
                ZR_STATUS_CANCEL_REFUSED | ZR_STATUS_LOCKED, "late cancel");
  wait_done(done_count + 1, ZR_LAT_TOTAL + 4 * L, "commit after a refused cancel");
  run(2);
  expect_status(ZR_STATUS_DONE, ZR_STATUS_DONE | ZR_STATUS_LOCKED, "after a refused cancel");
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  $display("commit: cancel after the marker refused, commit completed");

  // NEXT takes the earliest symbol and writes it back
  marks = cmt_count;
  arm_commit(0, 0, 1'b0, 1'b0, symbol, 0, 1'b1);
  host.check(12'(ZR_CMT_IDX_LO), symbol[31:0], 32'hffffffff, "CMT_IDX_LO after a NEXT arm");
  wait_cmt(marks + 1, 20 * L, "NEXT arm");
  if (cmt_symbol != symbol)
    fail($sformatf("commit: NEXT marker at %0d, expected %0d", cmt_symbol, symbol));
  wait_done(done_count + 1, ZR_LAT_TOTAL + 8, "NEXT arm");
  run(2);
  host.write(12'(ZR_INT_STATUS), ZR_INT_ALL);
  $display("commit: NEXT arm at symbol %0d", symbol);

  // reset with a commit in flight unlocks the bank
  arm_commit(2, 4, 1'b0, 1'b0, symbol);
  apply_reset(3);
  host.write(12'(ZR_MODE), 0);
  host.check(12'(ZR_MODE), 0, 32'hffffffff, "MODE written after a reset in flight");
  expect_status(ZR_STATUS_SING_HOLD, 32'hffffffff & ~ZR_STATUS_RDE, "after a reset in flight");
  host.write(12'(ZR_MODE), ZR_MODE_RESET);
  host.write(12'(ZR_INT_ENABLE), ZR_INT_CMT_DONE);
  commit_once(0, 2, "after reset");
  run(run_cycles);
endtask
