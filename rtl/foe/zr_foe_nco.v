// Carrier NCO with per-lane phases

module zr_foe_nco (
    clk,
    rst_n,
    nco_freq,
    nco_vld,
    nco_reacq,
    nco_cos,
    nco_sin
);

  `include "zr_params.vh"

  localparam integer FREQ_W = 32;
  localparam integer PHASE_W = 24;
  localparam integer STEP_SHIFT = 10;
  localparam integer ADDR_W = 10;
  localparam integer COEF_W = 16;
  localparam [PHASE_W-1:0] ADDR_HALF = 1 << (PHASE_W - ADDR_W - 1);

  input wire clk;
  input wire rst_n;
  input wire [FREQ_W-1:0] nco_freq;
  input wire nco_vld;
  input wire nco_reacq;
  output wire [ZR_LANES*COEF_W-1:0] nco_cos;
  output wire [ZR_LANES*COEF_W-1:0] nco_sin;

  reg [PHASE_W-1:0] base_q;
  reg [PHASE_W-1:0] base1_q;
  reg [PHASE_W-1:0] lane1_q[0:ZR_LANES-1];
  reg [ADDR_W-1:0] addr2_q[0:ZR_LANES-1];
  reg [PHASE_W-1:0] lane_phase[0:ZR_LANES-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FREQ_W-1:0] step_wide;
  reg [PHASE_W-1:0] lane_round[0:ZR_LANES-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PHASE_W-1:0] step;
  wire [PHASE_W-1:0] beat_step;
  genvar gj;

  // step per symbol in 2^-24 turn
  assign step_wide = $signed(nco_freq) >>> STEP_SHIFT;
  assign step = step_wide[PHASE_W-1:0];
  assign beat_step = step * ZR_LANES[PHASE_W-1:0];

  // advance the base phase by one beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= {PHASE_W{1'b0}};
    end else if (nco_reacq) begin
      base_q <= {PHASE_W{1'b0}};
    end else if (nco_vld) begin
      base_q <= base_q + beat_step;
    end
  end

  // offset each lane from the base
  always @(*) begin : lane_phase_comb
    integer j;
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      lane_phase[j] = step * j[PHASE_W-1:0];
    end
  end

  always @(posedge clk) begin : base1_seq
    integer j;
    if (nco_reacq) begin
      base1_q <= {PHASE_W{1'b0}};
      for (j = 0; j < ZR_LANES; j = j + 1) begin
        lane1_q[j] <= {PHASE_W{1'b0}};
      end
    end else begin
      base1_q <= base_q;
      for (j = 0; j < ZR_LANES; j = j + 1) begin
        lane1_q[j] <= lane_phase[j];
      end
    end
  end

  // round to a table address
  always @(*) begin : lane_round_comb
    integer j;
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      lane_round[j] = base1_q + lane1_q[j] + ADDR_HALF;
    end
  end

  always @(posedge clk) begin : addr2_seq
    integer j;
    for (j = 0; j < ZR_LANES; j = j + 1) begin
      addr2_q[j] <= lane_round[j][PHASE_W-1:PHASE_W-ADDR_W];
    end
  end

  // look up cos and sin
  generate
    for (gj = 0; gj < ZR_LANES; gj = gj + 1) begin : g_lane
      wire signed [COEF_W-1:0] lane_cos;
      wire signed [COEF_W-1:0] lane_sin;
      reg signed  [COEF_W-1:0] cos3_q;
      reg signed  [COEF_W-1:0] sin3_q;

      zr_sincos u_sincos (
          .sincos_phase(addr2_q[gj]),
          .sincos_cos  (lane_cos),
          .sincos_sin  (lane_sin)
      );

      always @(posedge clk) begin
        cos3_q <= lane_cos;
        sin3_q <= lane_sin;
      end

      assign nco_cos[gj*COEF_W+:COEF_W] = cos3_q;
      assign nco_sin[gj*COEF_W+:COEF_W] = sin3_q;
    end
  endgenerate

endmodule
