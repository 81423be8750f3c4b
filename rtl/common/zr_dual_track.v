// Slots of a sample-domain commit

module zr_dual_track (
    clk,
    rst_n,
    dual_sb,
    dual_in_s0,
    dual_pos_s0,
    dual_in_q,
    dual_vld
);

  parameter integer STAGES = 8;

  `include "zr_params.vh"

  localparam integer SLOTS = ZR_DUAL_SLOTS;
  localparam integer BASE_W = 9;
  localparam integer POS_W = 8;
  localparam [BASE_W-1:0] BEAT_SMPS = ZR_SMPS[BASE_W-1:0];
  localparam [BASE_W-1:0] LAST_SLOT = SLOTS[BASE_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire [ZR_SB_W-1:0] dual_sb;
  output reg [SLOTS-1:0] dual_in_s0;
  output reg [SLOTS*POS_W-1:0] dual_pos_s0;
  output reg [SLOTS*STAGES-1:0] dual_in_q;
  output reg [SLOTS-1:0] dual_vld;

  reg signed [BASE_W-1:0] dual_base_q;
  reg dual_act_q;

  reg signed [BASE_W-1:0] dual_base_now;
  reg dual_act_now;
  reg signed [BASE_W-1:0] dual_base_next;
  reg signed [BASE_W-1:0] dual_pos_wide;


  // find the slots of the beat on the input
  always @* begin : dual_base_comb
    integer c;
    dual_base_now = dual_sb[ZR_SB_SCMT] ?
        $signed({{(BASE_W - ZR_SOFF_W) {1'b0}}, dual_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]}) : dual_base_q;
    dual_act_now = dual_sb[ZR_SB_SCMT] || dual_act_q;
    dual_base_next = dual_base_now - $signed(BEAT_SMPS);
    for (c = 0; c < SLOTS; c = c + 1) begin
      dual_pos_wide = dual_base_now + $signed(c[BASE_W-1:0]);
      dual_in_s0[c] = dual_act_now && !dual_pos_wide[BASE_W-1] &&
          (dual_pos_wide < $signed(BEAT_SMPS));
      dual_pos_s0[POS_W*c+:POS_W] = dual_in_s0[c] ? dual_pos_wide[POS_W-1:0] : {POS_W{1'b0}};
    end
  end

  // delay the slot flags, stage k at bits SLOTS * (k - 1)
  always @(posedge clk or negedge rst_n) begin : dual_base_seq
    integer c;
    if (!rst_n) begin
      dual_base_q <= {BASE_W{1'b0}};
      dual_act_q  <= 1'b0;
      dual_in_q   <= {(SLOTS * STAGES) {1'b0}};
      dual_vld    <= {SLOTS{1'b0}};
    end else begin
      dual_base_q <= dual_base_next;
      dual_act_q  <= dual_act_now && ((dual_base_next + $signed(LAST_SLOT)) >= 0);
      dual_in_q   <= {dual_in_q[SLOTS*(STAGES-1)-1:0], dual_in_s0};
      for (c = 0; c < SLOTS; c = c + 1) begin
        if (dual_in_s0[c]) begin
          dual_vld[c] <= dual_sb[ZR_SB_VLD];
        end
      end
    end
  end

endmodule
