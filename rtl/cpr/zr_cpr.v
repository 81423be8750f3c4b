// Carrier phase recovery

module zr_cpr (
    clk,
    rst_n,
    foe_xi,
    foe_xq,
    foe_yi,
    foe_yq,
    foe_sb,
    csr_fmt,
    csr_cpr_en,
    csr_slip_thr,
    cpr_xi,
    cpr_xq,
    cpr_yi,
    cpr_yq,
    cpr_sb,
    cpr_slip_cnt,
    cpr_slip_idx
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  // Window of 2 CPR_WIN_HALF + 1 groups of 4 symbols, and the positions scored in each group
  localparam integer CPR_GROUP = 4;
  localparam integer CPR_WIN_HALF = ZR_CPR_WIN_HALF;
  localparam [CPR_GROUP-1:0] CPR_METRIC_MASK = 4'b1111;
  localparam integer CPR_REF_SHIFT = 5;
  localparam integer CPR_RATE_SHIFT = 7;
  localparam integer CPR_SLIP_HOLD = 64;

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer POLS = 2;
  localparam integer GROUPS = ZR_LANES / CPR_GROUP;
  localparam integer AHEAD = ZR_LAT_CPR - 11;
  localparam integer SCORED = {31'd0, CPR_METRIC_MASK[0]} + {31'd0, CPR_METRIC_MASK[1]}
      + {31'd0, CPR_METRIC_MASK[2]} + {31'd0, CPR_METRIC_MASK[3]};
  localparam integer MSYMS = GROUPS * SCORED;
  localparam integer TESTS = 32;
  localparam integer TEST_W = 5;
  localparam integer THETA_W = 7;
  localparam integer DIST_W = 11;
  localparam integer ADDR_W = 10;
  localparam integer COEF_W = 16;
  localparam integer COUNT_W = 8;
  localparam integer GROUP_W = 4;
  localparam integer SEARCH_STAGE = 3;
  localparam integer UNWRAP_STAGE = AHEAD + 7;
  localparam integer ROTATE_STAGE = AHEAD + 9;
  localparam integer OFFSET_W = 8;
  localparam signed [COEF_W-1:0] COEF_ONE = 16384;
  localparam integer HALF_W = ZR_IDX_W / 2;
  localparam [HALF_W:0] BEAT_SYMS = {1'b0, ZR_LANES[HALF_W-1:0]};
  localparam [OFFSET_W-1:0] GROUP_SYMS = CPR_GROUP[OFFSET_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [SYM_BUS_W-1:0] foe_xi;
  input wire [SYM_BUS_W-1:0] foe_xq;
  input wire [SYM_BUS_W-1:0] foe_yi;
  input wire [SYM_BUS_W-1:0] foe_yq;
  input wire [ZR_SB_W-1:0] foe_sb;
  input wire csr_fmt;
  input wire csr_cpr_en;
  input wire [ZR_SLIP_THR_W-1:0] csr_slip_thr;
  output wire [SYM_BUS_W-1:0] cpr_xi;
  output wire [SYM_BUS_W-1:0] cpr_xq;
  output wire [SYM_BUS_W-1:0] cpr_yi;
  output wire [SYM_BUS_W-1:0] cpr_yq;
  output wire [ZR_SB_W-1:0] cpr_sb;
  output wire [7:0] cpr_slip_cnt;
  output wire [ZR_IDX_W-1:0] cpr_slip_idx;

  reg active_fmt_q;
  reg active_en_q;
  reg [ZR_SLIP_THR_W-1:0] active_thr_q;
  reg [ZR_LANES-1:0] lane_fmt;
  reg [ZR_LANES-1:0] lane_en;
  reg [GROUPS*ZR_SLIP_THR_W-1:0] group_thr;
  wire [ZR_OFF_W-1:0] cmt_off;

  reg [ZR_SB_W-1:0] sb_q[0:ZR_LAT_CPR-1];
  reg [GROUPS*ZR_SLIP_THR_W-1:0] thr_q[0:UNWRAP_STAGE-1];
  reg [ZR_LANES-1:0] en_q[0:ROTATE_STAGE-1];
  reg [SYM_BUS_W-1:0] data_q[0:ROTATE_STAGE-1][0:2*POLS-1];
  wire [SYM_BUS_W-1:0] in_data[0:2*POLS-1];
  wire [SYM_BUS_W-1:0] out_data[0:2*POLS-1];

  wire [POLS*GROUPS*TEST_W-1:0] phase;
  wire [POLS*GROUPS*THETA_W-1:0] theta;
  wire [COUNT_W-1:0] slip_cnt;
  wire [GROUP_W-1:0] slip_group;
  wire signed [COEF_W-1:0] group_cos[0:POLS*GROUPS-1];
  wire signed [COEF_W-1:0] group_sin[0:POLS*GROUPS-1];

  reg [HALF_W-1:0] base_lo_q;
  reg [HALF_W-1:0] base_hi_q;
  reg base_carry_q;
  reg [HALF_W-1:0] slip_lo_q;
  reg [HALF_W-1:0] slip_hi_q;
  reg slip_carry_q;
  reg [HALF_W-1:0] slip_lo2_q;
  reg [HALF_W-1:0] slip_hi2_q;
  reg [HALF_W-1:0] slip_lo3_q;
  reg [HALF_W-1:0] slip_hi3_q;
  reg slip_carry3_q;
  reg [COUNT_W-1:0] slip_cnt2_q;
  reg [COUNT_W-1:0] slip_cnt_out_q;
  reg [ZR_IDX_W-1:0] slip_idx_out_q;
  wire [OFFSET_W-1:0] group_offset;
  wire [HALF_W:0] base_lo_next;
  wire [HALF_W:0] slip_lo_sum;


  // lane within its group of the n-th scored symbol
  function automatic integer scored_position;
    input integer index;
    integer position;
    integer seen;
    begin
      scored_position = 0;
      seen = 0;
      for (position = 0; position < CPR_GROUP; position = position + 1) begin
        if (CPR_METRIC_MASK[position]) begin
          if (seen == index) begin
            scored_position = position;
          end
          seen = seen + 1;
        end
      end
    end
  endfunction

  integer part;
  genvar gp;
  genvar gm;
  genvar gk;
  genvar gj;

  assign in_data[0] = foe_xi;
  assign in_data[1] = foe_xq;
  assign in_data[2] = foe_yi;
  assign in_data[3] = foe_yq;

  // select the slicer and enable per lane on the commit beat
  assign cmt_off = foe_sb[ZR_SB_OFF_LSB+:ZR_OFF_W];

  always @(*) begin : lane_fmt_comb
    integer j;
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      if (foe_sb[ZR_SB_CMT] && j >= cmt_off) begin
        lane_fmt[j] = csr_fmt;
        lane_en[j]  = csr_cpr_en;
      end else begin
        lane_fmt[j] = active_fmt_q;
        lane_en[j]  = active_en_q;
      end
    end
  end

  // select the slip threshold per group, new from the first group that starts at or after S
  always @(*) begin : group_thr_comb
    integer j;
    for (j = 0; j < GROUPS; j = j + 1) begin
      if (foe_sb[ZR_SB_CMT] && (CPR_GROUP * j >= cmt_off)) begin
        group_thr[j*ZR_SLIP_THR_W+:ZR_SLIP_THR_W] = csr_slip_thr;
      end else begin
        group_thr[j*ZR_SLIP_THR_W+:ZR_SLIP_THR_W] = active_thr_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_fmt_q <= ZR_RST_FMT[0];
      active_en_q  <= ZR_RST_CPR_EN[0];
      active_thr_q <= ZR_RST_SLIP_THR[ZR_SLIP_THR_W-1:0];
    end else if (foe_sb[ZR_SB_CMT]) begin
      active_fmt_q <= csr_fmt;
      active_en_q  <= csr_cpr_en;
      active_thr_q <= csr_slip_thr;
    end
  end

  // score the test phases and pick one per sub-block
  generate
    for (gp = 0; gp < POLS; gp = gp + 1) begin : g_pol
      wire [MSYMS*TESTS*DIST_W-1:0] distance;

      // Give every scored symbol its own metric instance, so that each one
      // can be laid out as the same macro.
      for (gm = 0; gm < MSYMS; gm = gm + 1) begin : g_msym
        localparam integer LANE = (gm / SCORED) * CPR_GROUP + scored_position(gm % SCORED);

        zr_cpr_metric u_metric (
            .clk        (clk),
            .metric_re  (in_data[2*gp][LANE*ZR_SMP_W+:ZR_SMP_W]),
            .metric_im  (in_data[2*gp+1][LANE*ZR_SMP_W+:ZR_SMP_W]),
            .metric_fmt (lane_fmt[LANE]),
            .metric_dist(distance[gm*TESTS*DIST_W+:TESTS*DIST_W])
        );
      end

      zr_cpr_search #(
          .GROUPS  (GROUPS),
          .SCORED  (SCORED),
          .AHEAD   (AHEAD),
          .WIN_HALF(CPR_WIN_HALF)
      ) u_search (
          .clk         (clk),
          .rst_n       (rst_n),
          .search_dist (distance),
          .search_vld  (sb_q[SEARCH_STAGE-1][ZR_SB_VLD]),
          .search_phase(phase[gp*GROUPS*TEST_W+:GROUPS*TEST_W])
      );
    end
  endgenerate

  // unwrap across groups and count slips
  zr_cpr_unwrap #(
      .GROUPS    (GROUPS),
      .REF_SHIFT (CPR_REF_SHIFT),
      .RATE_SHIFT(CPR_RATE_SHIFT),
      .SLIP_HOLD (CPR_SLIP_HOLD)
  ) u_unwrap (
      .clk              (clk),
      .rst_n            (rst_n),
      .unwrap_phase     (phase),
      .unwrap_vld       (sb_q[UNWRAP_STAGE-1][ZR_SB_VLD]),
      .unwrap_reacq     (sb_q[UNWRAP_STAGE-1][ZR_SB_REACQ]),
      .unwrap_thr       (thr_q[UNWRAP_STAGE-1]),
      .unwrap_theta     (theta),
      .unwrap_slip_cnt  (slip_cnt),
      .unwrap_slip_group(slip_group)
  );

  // look up the correction of each group
  generate
    for (gk = 0; gk < POLS * GROUPS; gk = gk + 1) begin : g_group
      wire signed [COEF_W-1:0] table_cos;
      wire signed [COEF_W-1:0] table_sin;

      zr_sincos u_sincos (
          .sincos_phase({theta[gk*THETA_W+:THETA_W], {(ADDR_W - THETA_W) {1'b0}}}),
          .sincos_cos  (table_cos),
          .sincos_sin  (table_sin)
      );

      assign group_cos[gk] = table_cos;
      assign group_sin[gk] = table_sin;
    end
  endgenerate

  // rotate each lane, or pass it at phase 0
  // The phase 0 select sits before the lane registers, so the rotation
  // takes its sine and cosine straight from a flop.
  generate
    for (gp = 0; gp < POLS; gp = gp + 1) begin : g_rot_pol
      for (gj = 0; gj < ZR_LANES; gj = gj + 1) begin : g_lane
        reg signed [COEF_W-1:0] lane_cos;
        reg signed [COEF_W-1:0] lane_sin;

        always @(posedge clk) begin
          lane_cos <= en_q[ROTATE_STAGE-2][gj] ? group_cos[gp*GROUPS+gj/CPR_GROUP] : COEF_ONE;
          lane_sin <= en_q[ROTATE_STAGE-2][gj] ? group_sin[gp*GROUPS+gj/CPR_GROUP] : {COEF_W{1'b0}};
        end

        zr_derot u_derot (
            .clk         (clk),
            .derot_re    (data_q[ROTATE_STAGE-1][2*gp][gj*ZR_SMP_W+:ZR_SMP_W]),
            .derot_im    (data_q[ROTATE_STAGE-1][2*gp+1][gj*ZR_SMP_W+:ZR_SMP_W]),
            .derot_cos   (lane_cos),
            .derot_sin   (lane_sin),
            .derot_out_re(out_data[2*gp][gj*ZR_SMP_W+:ZR_SMP_W]),
            .derot_out_im(out_data[2*gp+1][gj*ZR_SMP_W+:ZR_SMP_W])
        );
      end
    end
  endgenerate

  assign cpr_xi = out_data[0];
  assign cpr_xq = out_data[1];
  assign cpr_yi = out_data[2];
  assign cpr_yq = out_data[3];

  // delay the data to the rotation
  always @(posedge clk) begin : data_seq
    integer stage;
    for (part = 0; part < 2 * POLS; part = part + 1) begin
      data_q[0][part] <= in_data[part];
      for (stage = 1; stage < ROTATE_STAGE; stage = stage + 1) begin
        data_q[stage][part] <= data_q[stage-1][part];
      end
    end
  end

  // delay the sideband and the per-beat settings
  always @(posedge clk or negedge rst_n) begin : sb_seq
    integer stage;
    if (!rst_n) begin
      for (stage = 0; stage < ZR_LAT_CPR; stage = stage + 1) begin
        sb_q[stage] <= {ZR_SB_W{1'b0}};
      end
      for (stage = 0; stage < UNWRAP_STAGE; stage = stage + 1) begin
        thr_q[stage] <= {GROUPS{ZR_RST_SLIP_THR[ZR_SLIP_THR_W-1:0]}};
      end
      for (stage = 0; stage < ROTATE_STAGE; stage = stage + 1) begin
        en_q[stage] <= {ZR_LANES{ZR_RST_CPR_EN[0]}};
      end
    end else begin
      sb_q[0]  <= foe_sb;
      thr_q[0] <= group_thr;
      en_q[0]  <= lane_en;
      for (stage = 1; stage < ZR_LAT_CPR; stage = stage + 1) begin
        sb_q[stage] <= sb_q[stage-1];
      end
      for (stage = 1; stage < UNWRAP_STAGE; stage = stage + 1) begin
        thr_q[stage] <= thr_q[stage-1];
      end
      for (stage = 1; stage < ROTATE_STAGE; stage = stage + 1) begin
        en_q[stage] <= en_q[stage-1];
      end
    end
  end

  assign cpr_sb = sb_q[ZR_LAT_CPR-1];

  // Count the symbols of valid beats in two halves. The carry of the low
  // half reaches the high half a cycle later, to keep the carry chains short.
  assign base_lo_next = {1'b0, base_lo_q} + BEAT_SYMS;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_lo_q <= {HALF_W{1'b0}};
      base_hi_q <= {HALF_W{1'b0}};
      base_carry_q <= 1'b0;
    end else begin
      base_hi_q <= base_hi_q + {{(HALF_W - 1) {1'b0}}, base_carry_q};
      if (sb_q[UNWRAP_STAGE-1][ZR_SB_VLD]) begin
        base_lo_q <= base_lo_next[HALF_W-1:0];
        base_carry_q <= base_lo_next[HALF_W];
      end else begin
        base_carry_q <= 1'b0;
      end
    end
  end

  // index the last slip of the beat, one half at a time
  assign group_offset = GROUP_SYMS * {{(OFFSET_W - GROUP_W) {1'b0}}, slip_group};
  assign slip_lo_sum  = {1'b0, slip_lo2_q} + {{(HALF_W + 1 - OFFSET_W) {1'b0}}, group_offset};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_lo_q <= {HALF_W{1'b0}};
      slip_hi_q <= {HALF_W{1'b0}};
      slip_carry_q <= 1'b0;
      slip_lo2_q <= {HALF_W{1'b0}};
      slip_hi2_q <= {HALF_W{1'b0}};
      slip_lo3_q <= {HALF_W{1'b0}};
      slip_hi3_q <= {HALF_W{1'b0}};
      slip_carry3_q <= 1'b0;
      slip_cnt2_q <= {COUNT_W{1'b0}};
      slip_cnt_out_q <= {COUNT_W{1'b0}};
      slip_idx_out_q <= {ZR_IDX_W{1'b0}};
    end else begin
      slip_lo_q <= base_lo_q;
      slip_hi_q <= base_hi_q;
      slip_carry_q <= base_carry_q;
      slip_lo2_q <= slip_lo_q;
      slip_hi2_q <= slip_hi_q + {{(HALF_W - 1) {1'b0}}, slip_carry_q};
      slip_cnt2_q <= slip_cnt;
      slip_lo3_q <= slip_lo_sum[HALF_W-1:0];
      slip_hi3_q <= slip_hi2_q;
      slip_carry3_q <= slip_lo_sum[HALF_W];
      slip_cnt_out_q <= slip_cnt2_q;
      if (slip_cnt2_q != {COUNT_W{1'b0}}) begin
        slip_idx_out_q <= {slip_hi3_q + {{(HALF_W - 1) {1'b0}}, slip_carry3_q}, slip_lo3_q};
      end
    end
  end

  assign cpr_slip_cnt = slip_cnt_out_q;
  assign cpr_slip_idx = slip_idx_out_q;

endmodule
