// Timing-recovery dual path, one slot

module zr_tr_dual_slot (
    clk,
    slot_in_s3,
    slot_in_s4,
    slot_in_s5,
    slot_smp,
    slot_coef_s3,
    slot_y
);

  `include "zr_params.vh"
  `include "zr_farrow.vh"

  input wire clk;
  input wire slot_in_s3;
  input wire slot_in_s4;
  input wire slot_in_s5;
  input wire [TAPS*ZR_SMP_W-1:0] slot_smp;
  input wire [COEF_BUS_W-1:0] slot_coef_s3;
  output wire [ZR_SMP_W-1:0] slot_y;

  reg [COEF_BUS_W-1:0] coef_s4;
  reg signed [PROD_W-1:0] prod_s5[0:TAPS-1];
  reg signed [SUM_W-1:0] sum;
  reg signed [ZR_SMP_W-1:0] y_next;
  reg signed [ZR_SMP_W-1:0] y_q;


  // Keep a copy of the beat's weights in every slot, so that the weight
  // register drives one flop per slot and not every multiplier. The samples
  // of the slot hold until the next commit, so the multiply can wait for
  // the copy.
  always @(posedge clk) begin
    if (slot_in_s3) begin
      coef_s4 <= slot_coef_s3;
    end
  end

  // multiply, sample n - 1 first
  always @(posedge clk) begin : multiply_seq
    integer t;
    if (slot_in_s4) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        prod_s5[t] <= $signed(coef_s4[COEF_W*t+:COEF_W]) * $signed(slot_smp[ZR_SMP_W*t+:ZR_SMP_W]);
      end
    end
  end

  // sum, round and saturate
  always @* begin : round_comb
    integer t;
    sum = SUM_HALF[SUM_W-1:0];
    for (t = 0; t < TAPS; t = t + 1) begin
      sum = sum + {{(SUM_W - PROD_W) {prod_s5[t][PROD_W-1]}}, prod_s5[t]};
    end
    y_next = farrow_sample(sum);
  end

  // show the slot with its beat on tr_*
  always @(posedge clk) begin
    if (slot_in_s5) begin
      y_q <= y_next;
    end
  end

  assign slot_y = y_q;

endmodule
