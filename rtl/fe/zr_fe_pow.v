// Front-end beat power

module zr_fe_pow (
    clk,
    rst_n,
    pow_xi_s2,
    pow_xq_s2,
    pow_yi_s2,
    pow_yq_s2,
    vld_s5,
    pow_s6
);

  `include "zr_params.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer ADC_LANES = 4;
  localparam integer SQ_W = 2 * ZR_SMP_W - 1;
  localparam integer GROUP = 16;
  localparam integer GROUPS = (ZR_SMPS + GROUP - 1) / GROUP;
  localparam integer GROUP_SUM_W = SQ_W + 4;
  localparam integer LANE_SUM_W = SQ_W + 7;
  localparam integer BEAT_SUM_W = LANE_SUM_W + 2;
  localparam integer POW_SHIFT = 8;
  localparam integer POW_HALF = 1 << (POW_SHIFT - 1);

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] pow_xi_s2;
  input wire [SMP_BUS_W-1:0] pow_xq_s2;
  input wire [SMP_BUS_W-1:0] pow_yi_s2;
  input wire [SMP_BUS_W-1:0] pow_yq_s2;
  input wire vld_s5;
  output reg [ZR_POW_W-1:0] pow_s6;

  wire [SMP_BUS_W-1:0] lane_bus[0:ADC_LANES-1];
  wire [ADC_LANES*ZR_SMPS*SQ_W-1:0] sq_s3;
  reg [GROUP_SUM_W-1:0] group_s4[0:ADC_LANES*GROUPS-1];
  reg [LANE_SUM_W-1:0] lane_s5[0:ADC_LANES-1];

  reg [GROUP_SUM_W-1:0] group_sum[0:ADC_LANES*GROUPS-1];
  reg [LANE_SUM_W-1:0] lane_sum[0:ADC_LANES-1];
  reg [GROUP_SUM_W-1:0] sq_wide;
  reg [LANE_SUM_W-1:0] group_wide;
  reg [BEAT_SUM_W-1:0] beat_sum;
  reg [BEAT_SUM_W-1:0] beat_round;
  reg [ZR_POW_W-1:0] pow_next;


  assign lane_bus[0] = pow_xi_s2;
  assign lane_bus[1] = pow_xq_s2;
  assign lane_bus[2] = pow_yi_s2;
  assign lane_bus[3] = pow_yq_s2;

  // square every sample
  genvar bus;
  genvar k;
  generate
    for (bus = 0; bus < ADC_LANES; bus = bus + 1) begin : g_lane
      for (k = 0; k < ZR_SMPS; k = k + 1) begin : g_square
        zr_fe_pow_square u_square (
            .clk          (clk),
            .square_smp_s2(lane_bus[bus][ZR_SMP_W*k+:ZR_SMP_W]),
            .square_sq_s3 (sq_s3[SQ_W*(ZR_SMPS*bus+k)+:SQ_W])
        );
      end
    end
  endgenerate

  // sum in groups
  always @* begin : group_sum_comb
    integer lane;
    integer s;
    integer g;
    for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_sum[GROUPS*lane+g] = {GROUP_SUM_W{1'b0}};
        for (s = GROUP * g; s < GROUP * g + GROUP; s = s + 1) begin
          if (s < ZR_SMPS) begin
            sq_wide = {{(GROUP_SUM_W - SQ_W) {1'b0}}, sq_s3[SQ_W*(ZR_SMPS*lane+s)+:SQ_W]};
            group_sum[GROUPS*lane+g] = group_sum[GROUPS*lane+g] + sq_wide;
          end
        end
      end
    end
  end

  always @(posedge clk) begin : group_seq
    integer g;
    for (g = 0; g < ADC_LANES * GROUPS; g = g + 1) begin
      group_s4[g] <= group_sum[g];
    end
  end

  // sum per lane
  always @* begin : lane_sum_comb
    integer lane;
    integer g;
    for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
      lane_sum[lane] = {LANE_SUM_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_wide = {{(LANE_SUM_W - GROUP_SUM_W) {1'b0}}, group_s4[GROUPS*lane+g]};
        lane_sum[lane] = lane_sum[lane] + group_wide;
      end
    end
  end

  always @(posedge clk) begin : lane_seq
    integer lane;
    for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
      lane_s5[lane] <= lane_sum[lane];
    end
  end

  // add the lanes, round and clamp
  always @* begin : beat_sum_comb
    integer lane;
    beat_sum = {BEAT_SUM_W{1'b0}};
    for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
      beat_sum = beat_sum + {{(BEAT_SUM_W - LANE_SUM_W) {1'b0}}, lane_s5[lane]};
    end
    beat_round = (beat_sum + POW_HALF[BEAT_SUM_W-1:0]) >> POW_SHIFT;
    if (beat_round > {ZR_POW_W{1'b1}}) begin
      pow_next = {ZR_POW_W{1'b1}};
    end else begin
      pow_next = beat_round[ZR_POW_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pow_s6 <= {ZR_POW_W{1'b0}};
    end else if (vld_s5) begin
      pow_s6 <= pow_next;
    end else begin
      pow_s6 <= {ZR_POW_W{1'b0}};
    end
  end

endmodule
