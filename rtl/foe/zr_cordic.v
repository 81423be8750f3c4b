// Pipelined vectoring CORDIC

module zr_cordic (
    clk,
    rst_n,
    cordic_flush,
    cordic_in_vld,
    cordic_in_x,
    cordic_in_y,
    cordic_in_tag,
    cordic_out_vld,
    cordic_out_tag,
    cordic_out_angle
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer IN_W = 27;
  localparam integer GUARD = 4;
  localparam integer CORE_W = IN_W + GUARD + 2;
  localparam integer ANGLE_W = 20;
  localparam integer OUT_W = 16;
  localparam integer ITERATIONS = 16;
  localparam integer TAG_W = ZR_FOE_ALPHA_W + 2;
  localparam [ANGLE_W-1:0] HALF_TURN = 1 << (ANGLE_W - 1);
  localparam [ANGLE_W-1:0] OUT_HALF = 1 << (ANGLE_W - OUT_W - 1);

  input wire clk;
  input wire rst_n;
  input wire cordic_flush;
  input wire cordic_in_vld;
  input signed [IN_W-1:0] cordic_in_x;
  input signed [IN_W-1:0] cordic_in_y;
  input wire [TAG_W-1:0] cordic_in_tag;
  output wire cordic_out_vld;
  output wire [TAG_W-1:0] cordic_out_tag;
  output wire [OUT_W-1:0] cordic_out_angle;

  reg signed [CORE_W-1:0] x_q[0:ITERATIONS];
  reg signed [CORE_W-1:0] y_q[0:ITERATIONS];
  reg [ANGLE_W-1:0] z_q[0:ITERATIONS];
  reg [ITERATIONS:0] vld_q;
  reg [TAG_W-1:0] tag_q[0:ITERATIONS];
  wire signed [CORE_W-1:0] x_scaled;
  wire signed [CORE_W-1:0] y_scaled;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ANGLE_W-1:0] z_round;
  /* verilator lint_on UNUSEDSIGNAL */

  // arctangent of 2^-i in units of 2^-20 turn
  function automatic [ANGLE_W-1:0] atan_step;
    input integer index;
    begin
      case (index)
        0: atan_step = 20'd131072;
        1: atan_step = 20'd77376;
        2: atan_step = 20'd40884;
        3: atan_step = 20'd20753;
        4: atan_step = 20'd10417;
        5: atan_step = 20'd5213;
        6: atan_step = 20'd2607;
        7: atan_step = 20'd1304;
        8: atan_step = 20'd652;
        9: atan_step = 20'd326;
        10: atan_step = 20'd163;
        11: atan_step = 20'd81;
        12: atan_step = 20'd41;
        13: atan_step = 20'd20;
        14: atan_step = 20'd10;
        default: atan_step = 20'd5;
      endcase
    end
  endfunction

  // scale up and fold into the right half plane
  assign x_scaled = {{2{cordic_in_x[IN_W-1]}}, cordic_in_x, {GUARD{1'b0}}};
  assign y_scaled = {{2{cordic_in_y[IN_W-1]}}, cordic_in_y, {GUARD{1'b0}}};

  always @(posedge clk) begin
    if (cordic_in_x[IN_W-1]) begin
      x_q[0] <= -x_scaled;
      y_q[0] <= -y_scaled;
      z_q[0] <= HALF_TURN;
    end else begin
      x_q[0] <= x_scaled;
      y_q[0] <= y_scaled;
      z_q[0] <= {ANGLE_W{1'b0}};
    end
  end

  // rotate towards the x axis, one iteration per stage
  always @(posedge clk) begin : rotate_seq
    integer stage;
    for (stage = 0; stage < ITERATIONS; stage = stage + 1) begin
      if (y_q[stage][CORE_W-1]) begin
        x_q[stage+1] <= x_q[stage] - (y_q[stage] >>> stage);
        y_q[stage+1] <= y_q[stage] + (x_q[stage] >>> stage);
        z_q[stage+1] <= z_q[stage] - atan_step(stage);
      end else begin
        x_q[stage+1] <= x_q[stage] + (y_q[stage] >>> stage);
        y_q[stage+1] <= y_q[stage] - (x_q[stage] >>> stage);
        z_q[stage+1] <= z_q[stage] + atan_step(stage);
      end
    end
  end

  // valid and tag
  always @(posedge clk or negedge rst_n) begin : vld_seq
    integer stage;
    if (!rst_n) begin
      vld_q <= {(ITERATIONS + 1) {1'b0}};
      for (stage = 0; stage <= ITERATIONS; stage = stage + 1) begin
        tag_q[stage] <= {TAG_W{1'b0}};
      end
    end else begin
      if (cordic_flush) begin
        vld_q <= {(ITERATIONS + 1) {1'b0}};
      end else begin
        vld_q <= {vld_q[ITERATIONS-1:0], cordic_in_vld};
      end
      tag_q[0] <= cordic_in_tag;
      for (stage = 0; stage < ITERATIONS; stage = stage + 1) begin
        tag_q[stage+1] <= tag_q[stage];
      end
    end
  end

  // round to 16 bits
  assign z_round = z_q[ITERATIONS] + OUT_HALF;
  assign cordic_out_angle = z_round[ANGLE_W-1:ANGLE_W-OUT_W];
  assign cordic_out_vld = vld_q[ITERATIONS];
  assign cordic_out_tag = tag_q[ITERATIONS];

endmodule
