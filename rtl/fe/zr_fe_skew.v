// Front-end fractional skew filter, one lane

module zr_fe_skew (
    clk,
    skew_g_s4,
    skew_vld_s4,
    skew_vld_s5,
    skew_mu_old_s4,
    skew_mu_new_s4,
    skew_sel_s4,
    skew_k_s7
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer TAPS = 4;
  localparam integer COEF_W = 16;
  localparam integer COEF_BUS_W = TAPS * COEF_W;
  localparam integer MU_W = ZR_SKEW_W;
  localparam integer EXT = ZR_SMPS + 3;

  input wire clk;
  input wire [SMP_BUS_W-1:0] skew_g_s4;
  input wire skew_vld_s4;
  input wire skew_vld_s5;
  input wire [MU_W-1:0] skew_mu_old_s4;
  input wire [MU_W-1:0] skew_mu_new_s4;
  input wire [ZR_SMPS-1:0] skew_sel_s4;
  output wire [SMP_BUS_W-1:0] skew_k_s7;

  reg signed [ZR_SMP_W-1:0] g_s5[0:ZR_SMPS-1];
  reg signed [ZR_SMP_W-1:0] tail_q[0:1];

  wire [COEF_BUS_W-1:0] coef_old;
  wire [COEF_BUS_W-1:0] coef_new;
  reg [ZR_SMPS*COEF_BUS_W-1:0] coef_s5;
  reg [EXT*ZR_SMP_W-1:0] ext;


  // look up both coefficient sets
  zr_fe_skew_table u_table_old (
      .table_mu  (skew_mu_old_s4),
      .table_coef(coef_old)
  );

  zr_fe_skew_table u_table_new (
      .table_mu  (skew_mu_new_s4),
      .table_coef(coef_new)
  );

  // Pick the set of each sample a cycle ahead of the multipliers, here and
  // not in zr_fe_skew_filter, so that synthesis sees the whole fanout of the
  // table outputs.
  always @(posedge clk) begin : coef_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      coef_s5[COEF_BUS_W*s+:COEF_BUS_W] <= skew_sel_s4[s] ? coef_new : coef_old;
    end
  end

  // hold the beat one cycle for its look-ahead sample
  always @(posedge clk) begin : beat_hold_seq
    integer s;
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      g_s5[s] <= skew_g_s4[ZR_SMP_W*s+:ZR_SMP_W];
    end
  end

  // keep the last two samples of a valid beat
  always @(posedge clk) begin
    tail_q[0] <= skew_vld_s5 ? g_s5[ZR_SMPS-2] : {ZR_SMP_W{1'b0}};
    tail_q[1] <= skew_vld_s5 ? g_s5[ZR_SMPS-1] : {ZR_SMP_W{1'b0}};
  end

  // line up history, beat and look-ahead
  always @* begin : line_up_comb
    integer s;
    ext[0+:ZR_SMP_W] = tail_q[0];
    ext[ZR_SMP_W+:ZR_SMP_W] = tail_q[1];
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      ext[ZR_SMP_W*(s+2)+:ZR_SMP_W] = g_s5[s];
    end
    ext[ZR_SMP_W*(EXT-1)+:ZR_SMP_W] = skew_vld_s4 ? skew_g_s4[0+:ZR_SMP_W] : {ZR_SMP_W{1'b0}};
  end

  // filter each sample with its own coefficient set
  genvar k;
  generate
    for (k = 0; k < ZR_SMPS; k = k + 1) begin : g_filter
      zr_fe_skew_filter u_filter (
          .clk           (clk),
          .filter_win_s5 (ext[ZR_SMP_W*k+:TAPS*ZR_SMP_W]),
          .filter_coef_s5(coef_s5[COEF_BUS_W*k+:COEF_BUS_W]),
          .filter_k_s7   (skew_k_s7[ZR_SMP_W*k+:ZR_SMP_W])
      );
    end
  endgenerate

endmodule
