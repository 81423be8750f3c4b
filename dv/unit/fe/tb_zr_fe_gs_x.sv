// zr_fe Gram-Schmidt stage in four-state simulation

`timescale 1ns / 1ps

module tb_zr_fe_gs_x;

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SmpBusW = ZR_SMPS * ZR_SMP_W;
  localparam integer CrossW = 18;
  localparam integer AccW = 48;
  localparam integer ShiftW = 5;
  localparam integer BlkLog = 4;
  localparam integer Step = 10;
  localparam integer Power = 400;
  localparam integer Amp = 600;
  localparam integer Blocks = 24;
  localparam integer ResetCycles = 6;
  localparam integer FillCycles = 8;

  reg clk;
  reg rst_n;
  reg [SmpBusW-1:0] gs_a;
  reg [SmpBusW-1:0] gs_b;
  reg [ZR_SMPS-1:0] gs_sel;
  reg gs_vld;
  reg gs_clr;
  reg gs_done_s12;
  reg gs_done_s13;
  reg [ShiftW-1:0] gs_shift;
  reg [AccW-1:0] gs_target;
  reg gs_upd;
  wire [SmpBusW-1:0] gs_i;
  wire [SmpBusW-1:0] gs_q;
  wire [ZR_GAIN_W-1:0] gs_gi;
  wire [ZR_GAIN_W-1:0] gs_gq;
  wire [CrossW-1:0] gs_cross;

  integer seed;
  integer cycle;
  integer beat;
  integer block;
  integer checks;
  integer errors;
  integer moved;
  integer s;

  zr_fe_gs dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .gs_a_s7      (gs_a),
      .gs_b_s7      (gs_b),
      .gs_sel_s7    (gs_sel),
      .gs_vld_s12   (gs_vld),
      .gs_clr_s12   (gs_clr),
      .gs_done_s12  (gs_done_s12),
      .gs_done_s13  (gs_done_s13),
      .gs_shift_s12 (gs_shift),
      .gs_target_s13(gs_target),
      .gs_upd_s14   (gs_upd),
      .gs_i_s9      (gs_i),
      .gs_q_s9      (gs_q),
      .gs_gi_s7     (gs_gi),
      .gs_gq_s7     (gs_gq),
      .gs_cross_s7  (gs_cross)
  );

  // draw the samples of one beat, I and Q with a common part
  task draw_beat;
    integer common;
    begin
      for (s = 0; s < ZR_SMPS; s = s + 1) begin
        common = $random(seed) % Amp;
        gs_a[ZR_SMP_W*s+:ZR_SMP_W] = common + $random(seed) % (Amp / 2);
        gs_b[ZR_SMP_W*s+:ZR_SMP_W] = common / 2 + $random(seed) % Amp;
      end
      gs_sel = {ZR_SMPS{1'b1}};
    end
  endtask

  // check that the outputs hold no x or z
  task check_known;
    begin
      checks = checks + 1;
      if (^{gs_i, gs_q, gs_gi, gs_gq, gs_cross, dut.u_acc.acc_gi, dut.u_acc.acc_gq,
            dut.u_acc.acc_cross} === 1'bx) begin
        errors = errors + 1;
        if (errors <= 5) begin
          $display("tb_zr_fe_gs_x: cycle %0d block %0d unknown output, gi %h gq %h cross %h",
                   cycle, block, dut.u_acc.acc_gi, dut.u_acc.acc_gq, dut.u_acc.acc_cross);
        end
      end
    end
  endtask

  // step one cycle and drive the block controls of zr_fe
  task step;
    begin
      @(posedge clk);
      #1;
      cycle = cycle + 1;
      gs_upd = gs_done_s13;
      gs_done_s13 = gs_done_s12;
      gs_clr = 1'b0;
      gs_done_s12 = 1'b0;
      draw_beat;
    end
  endtask

  always #5 clk = ~clk;

  initial begin
    seed = 86;
    cycle = 0;
    checks = 0;
    errors = 0;
    moved = 0;
    block = 0;
    clk = 1'b0;
    rst_n = 1'b0;
    gs_vld = 1'b0;
    gs_clr = 1'b0;
    gs_done_s12 = 1'b0;
    gs_done_s13 = 1'b0;
    gs_upd = 1'b0;
    gs_shift = BlkLog + Step;
    gs_target = (Power << 8) * ZR_SMPS << BlkLog;
    draw_beat;
    $display("tb_zr_fe_gs_x: %0d lanes, %0d samples a beat, %0d blocks of %0d beats", ZR_LANES,
             ZR_SMPS, Blocks, 1 << BlkLog);

    // reset, then fill the pipeline registers that have no reset
    repeat (ResetCycles) step;
    rst_n = 1'b1;
    repeat (FillCycles) step;

    // run the blocks and check every cycle
    for (block = 0; block < Blocks; block = block + 1) begin
      for (beat = 0; beat < (1 << BlkLog); beat = beat + 1) begin
        gs_vld = 1'b1;
        gs_clr = (block == 0) && (beat == 0);
        gs_done_s12 = (beat == (1 << BlkLog) - 1);
        @(negedge clk);
        check_known;
        step;
      end
      if (dut.u_acc.acc_gi !== ZR_RST_GAIN[ZR_GAIN_W-1:0]) moved = moved + 1;
      if (block % 8 == 7) begin
        $display("tb_zr_fe_gs_x: block %0d gi %0d gq %0d cross %0d", block, dut.u_acc.acc_gi,
                 dut.u_acc.acc_gq, $signed(dut.u_acc.acc_cross));
      end
    end
    gs_vld = 1'b0;
    repeat (4) begin
      @(negedge clk);
      check_known;
      step;
    end

    $display("tb_zr_fe_gs_x: %0d cycles checked, %0d with an unknown output", checks, errors);
    if (moved == 0) begin
      errors = errors + 1;
      $display("tb_zr_fe_gs_x: the gain of I never left its reset value");
    end
    if (errors == 0) $display("TEST PASS");
    else $display("TEST FAIL");
    $finish;
  end

endmodule
