// Timing-recovery dual path, one lane

module zr_tr_dual_lane (
    clk,
    lane_vld,
    lane_in_s3,
    lane_in_s4,
    lane_in_s5,
    lane_smp,
    lane_coef_s3,
    lane_y
);

  `include "zr_params.vh"
  `include "zr_farrow.vh"

  localparam integer SLOTS = ZR_DUAL_SLOTS;
  localparam integer SLOT_BUS_W = SLOTS * ZR_SMP_W;
  localparam integer FIRST = ZR_DUAL_ALT_FIRST;
  localparam integer LAST = ZR_DUAL_ALT_LAST;

  input wire clk;
  input wire [SLOTS-1:0] lane_vld;
  // Only the slots that zr_win can read are interpolated.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOTS-1:0] lane_in_s3;
  input wire [SLOTS-1:0] lane_in_s4;
  input wire [SLOTS-1:0] lane_in_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOT_BUS_W-1:0] lane_smp;
  input wire [COEF_BUS_W-1:0] lane_coef_s3;
  output wire [SLOT_BUS_W-1:0] lane_y;

  reg signed [ZR_SMP_W-1:0] smp_q[0:SLOTS-1];

  integer c;

  // Zero the slots of invalid beats into a register, so that the slot
  // multipliers start from a flop and not from the input port. A slot holds
  // its sample until the next commit and is multiplied at stage 4, so the
  // register costs no cycle.
  always @(posedge clk) begin
    for (c = 0; c < SLOTS; c = c + 1) begin
      smp_q[c] <= lane_vld[c] ? $signed(lane_smp[ZR_SMP_W*c+:ZR_SMP_W]) : {ZR_SMP_W{1'b0}};
    end
  end

  genvar slot;
  genvar t;
  generate
    for (slot = FIRST; slot <= LAST; slot = slot + 1) begin : g_slot
      wire [TAPS*ZR_SMP_W-1:0] window;
      for (t = 0; t < TAPS; t = t + 1) begin : g_tap
        assign window[ZR_SMP_W*t+:ZR_SMP_W] = smp_q[slot-1+t];
      end

      zr_tr_dual_slot u_slot (
          .clk         (clk),
          .slot_in_s3  (lane_in_s3[slot]),
          .slot_in_s4  (lane_in_s4[slot]),
          .slot_in_s5  (lane_in_s5[slot]),
          .slot_smp    (window),
          .slot_coef_s3(lane_coef_s3),
          .slot_y      (lane_y[ZR_SMP_W*slot+:ZR_SMP_W])
      );
    end
  endgenerate

  assign lane_y[ZR_SMP_W*FIRST-1:0] = {(ZR_SMP_W * FIRST) {1'b0}};
  assign lane_y[SLOT_BUS_W-1:ZR_SMP_W*(LAST+1)] = {(ZR_SMP_W * (SLOTS - 1 - LAST)) {1'b0}};

endmodule
