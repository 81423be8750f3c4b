// Timing-recovery dual path, one lane

module zr_tr_dual_lane (
    clk,
    lane_vld,
    lane_in_s2,
    lane_in_s5,
    lane_smp,
    lane_coef_s2,
    lane_y
);

  `include "zr_params.vh"

  localparam integer SLOTS = ZR_DUAL_SLOTS;
  localparam integer SLOT_BUS_W = SLOTS * ZR_SMP_W;
  localparam integer TAPS = 4;
  localparam integer COEF_W = 18;
  localparam integer COEF_BUS_W = TAPS * COEF_W;
  localparam integer COEF_FRAC = 16;
  localparam integer PROD_W = COEF_W + ZR_SMP_W;
  localparam integer SUM_W = PROD_W + 2;
  localparam integer ROUND_W = SUM_W - COEF_FRAC;
  localparam integer SUM_HALF = 1 << (COEF_FRAC - 1);
  localparam integer FIRST = ZR_DUAL_ALT_FIRST;
  localparam integer LAST = ZR_DUAL_ALT_LAST;
  localparam integer SMP_MAX = (1 << (ZR_SMP_W - 1)) - 1;
  localparam integer SMP_MIN = -(1 << (ZR_SMP_W - 1));

  input wire clk;
  input wire [SLOTS-1:0] lane_vld;
  // Only the slots that zr_win can read are interpolated.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOTS-1:0] lane_in_s2;
  input wire [SLOTS-1:0] lane_in_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOT_BUS_W-1:0] lane_smp;
  input wire [COEF_BUS_W-1:0] lane_coef_s2;
  output wire [SLOT_BUS_W-1:0] lane_y;

  reg signed [ZR_SMP_W-1:0] smp[0:SLOTS-1];
  reg signed [ZR_SMP_W-1:0] y_q[FIRST:LAST];

  integer c;

  // zero the slots of invalid beats
  always @* begin
    for (c = 0; c < SLOTS; c = c + 1) begin
      smp[c] = lane_vld[c] ? $signed(lane_smp[ZR_SMP_W*c+:ZR_SMP_W]) : {ZR_SMP_W{1'b0}};
    end
  end

  genvar slot;
  generate
    for (slot = FIRST; slot <= LAST; slot = slot + 1) begin : g_slot
      reg signed [PROD_W-1:0] prod_s3[0:TAPS-1];
      reg signed [SUM_W-1:0] sum;
      reg signed [ROUND_W-1:0] rounded;
      reg signed [ZR_SMP_W-1:0] y_next;
      integer t;

      // multiply when the slot's beat passes
      always @(posedge clk) begin
        if (lane_in_s2[slot]) begin
          for (t = 0; t < TAPS; t = t + 1) begin
            prod_s3[t] <= $signed(lane_coef_s2[COEF_W*t+:COEF_W]) * smp[slot-1+t];
          end
        end
      end

      // sum, round and saturate
      always @* begin
        sum = SUM_HALF[SUM_W-1:0];
        for (t = 0; t < TAPS; t = t + 1) begin
          sum = sum + {{(SUM_W - PROD_W) {prod_s3[t][PROD_W-1]}}, prod_s3[t]};
        end
        rounded = sum[SUM_W-1:COEF_FRAC];
        if (rounded > $signed(SMP_MAX[ROUND_W-1:0])) begin
          y_next = SMP_MAX[ZR_SMP_W-1:0];
        end else if (rounded < $signed(SMP_MIN[ROUND_W-1:0])) begin
          y_next = SMP_MIN[ZR_SMP_W-1:0];
        end else begin
          y_next = rounded[ZR_SMP_W-1:0];
        end
      end

      // show the slot with its beat on tr_*
      always @(posedge clk) begin
        if (lane_in_s5[slot]) begin
          y_q[slot] <= y_next;
        end
      end

      assign lane_y[ZR_SMP_W*slot+:ZR_SMP_W] = y_q[slot];
    end
  endgenerate

  assign lane_y[ZR_SMP_W*FIRST-1:0] = {(ZR_SMP_W * FIRST) {1'b0}};
  assign lane_y[SLOT_BUS_W-1:ZR_SMP_W*(LAST+1)] = {(ZR_SMP_W * (SLOTS - 1 - LAST)) {1'b0}};

endmodule
