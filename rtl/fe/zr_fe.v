// Front end

module zr_fe (
    clk,
    rst_n,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    csr_sb,
    csr_dc_en,
    csr_dc_shift,
    fe_xi,
    fe_xq,
    fe_yi,
    fe_yq,
    fe_sb,
    fe_pow
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer ADC_BUS_W = ZR_SMPS * ZR_ADC_W;
  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer ADC_LANES = 4;
  localparam integer LANES_BUS_W = ADC_LANES * SMP_BUS_W;
  localparam integer SB_STAGES = 6;
  localparam integer OUT_STAGES = 4;

  input wire clk;
  input wire rst_n;
  input wire [ADC_BUS_W-1:0] adc_xi;
  input wire [ADC_BUS_W-1:0] adc_xq;
  input wire [ADC_BUS_W-1:0] adc_yi;
  input wire [ADC_BUS_W-1:0] adc_yq;
  input wire [ZR_SB_W-1:0] csr_sb;
  input wire csr_dc_en;
  input wire [ZR_DC_SHIFT_W-1:0] csr_dc_shift;
  output wire [SMP_BUS_W-1:0] fe_xi;
  output wire [SMP_BUS_W-1:0] fe_xq;
  output wire [SMP_BUS_W-1:0] fe_yi;
  output wire [SMP_BUS_W-1:0] fe_yq;
  output wire [ZR_SB_W-1:0] fe_sb;
  output wire [ZR_POW_W-1:0] fe_pow;

  reg [ZR_SB_W-1:0] fe_sb_q[1:SB_STAGES];
  reg fe_dc_en_act;
  reg [ZR_DC_SHIFT_W-1:0] fe_dc_shift_act;
  reg fe_shift_pend;
  reg [LANES_BUS_W-1:0] fe_out_q[3:SB_STAGES];

  reg [ZR_SMPS-1:0] fe_dc_en_s1;
  reg fe_shift_load_s4;
  reg [ZR_DC_SHIFT_W-1:0] fe_dc_shift_s4;

  wire [SMP_BUS_W-1:0] fe_y_xi_s2;
  wire [SMP_BUS_W-1:0] fe_y_xq_s2;
  wire [SMP_BUS_W-1:0] fe_y_yi_s2;
  wire [SMP_BUS_W-1:0] fe_y_yq_s2;

  wire fe_scmt_s1 = fe_sb_q[1][ZR_SB_SCMT];
  wire [ZR_SOFF_W-1:0] fe_soff_s1 = fe_sb_q[1][ZR_SB_SOFF_LSB+:ZR_SOFF_W];
  wire fe_scmt_s4 = fe_sb_q[4][ZR_SB_SCMT];
  wire fe_soff_zero_s4 = (fe_sb_q[4][ZR_SB_SOFF_LSB+:ZR_SOFF_W] == {ZR_SOFF_W{1'b0}});

  integer stage;
  integer s;

  // delay the sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 1; stage <= SB_STAGES; stage = stage + 1) begin
        fe_sb_q[stage] <= {ZR_SB_W{1'b0}};
      end
    end else begin
      fe_sb_q[1] <= csr_sb;
      for (stage = 2; stage <= SB_STAGES; stage = stage + 1) begin
        fe_sb_q[stage] <= fe_sb_q[stage-1];
      end
    end
  end

  // switch dc_en at the commit sample
  always @* begin
    for (s = 0; s < ZR_SMPS; s = s + 1) begin
      if (fe_scmt_s1 && (s >= fe_soff_s1)) begin
        fe_dc_en_s1[s] = csr_dc_en;
      end else begin
        fe_dc_en_s1[s] = fe_dc_en_act;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_en_act <= ZR_RST_DC_EN[0];
    end else if (fe_scmt_s1) begin
      fe_dc_en_act <= csr_dc_en;
    end
  end

  // switch dc_shift at the first whole beat
  always @* begin
    fe_shift_load_s4 = fe_shift_pend || (fe_scmt_s4 && fe_soff_zero_s4);
    fe_dc_shift_s4   = fe_shift_load_s4 ? csr_dc_shift : fe_dc_shift_act;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_dc_shift_act <= ZR_RST_DC_SHIFT[ZR_DC_SHIFT_W-1:0];
      fe_shift_pend   <= 1'b0;
    end else begin
      fe_dc_shift_act <= fe_dc_shift_s4;
      fe_shift_pend   <= fe_scmt_s4 && !fe_soff_zero_s4;
    end
  end

  // remove DC per lane
  zr_fe_dc u_dc_xi (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_lane   (adc_xi),
      .dc_en_s1   (fe_dc_en_s1),
      .dc_shift_s4(fe_dc_shift_s4),
      .vld_s5     (fe_sb_q[5][ZR_SB_VLD]),
      .dc_y_s2    (fe_y_xi_s2)
  );

  zr_fe_dc u_dc_xq (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_lane   (adc_xq),
      .dc_en_s1   (fe_dc_en_s1),
      .dc_shift_s4(fe_dc_shift_s4),
      .vld_s5     (fe_sb_q[5][ZR_SB_VLD]),
      .dc_y_s2    (fe_y_xq_s2)
  );

  zr_fe_dc u_dc_yi (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_lane   (adc_yi),
      .dc_en_s1   (fe_dc_en_s1),
      .dc_shift_s4(fe_dc_shift_s4),
      .vld_s5     (fe_sb_q[5][ZR_SB_VLD]),
      .dc_y_s2    (fe_y_yi_s2)
  );

  zr_fe_dc u_dc_yq (
      .clk        (clk),
      .rst_n      (rst_n),
      .adc_lane   (adc_yq),
      .dc_en_s1   (fe_dc_en_s1),
      .dc_shift_s4(fe_dc_shift_s4),
      .vld_s5     (fe_sb_q[5][ZR_SB_VLD]),
      .dc_y_s2    (fe_y_yq_s2)
  );

  // measure the beat power
  zr_fe_pow u_pow (
      .clk      (clk),
      .rst_n    (rst_n),
      .pow_xi_s2(fe_y_xi_s2),
      .pow_xq_s2(fe_y_xq_s2),
      .pow_yi_s2(fe_y_yi_s2),
      .pow_yq_s2(fe_y_yq_s2),
      .vld_s5   (fe_sb_q[5][ZR_SB_VLD]),
      .pow_s6   (fe_pow)
  );

  // delay the samples to the output
  always @(posedge clk) begin
    fe_out_q[3] <= {fe_y_yq_s2, fe_y_yi_s2, fe_y_xq_s2, fe_y_xi_s2};
    for (stage = 4; stage <= SB_STAGES; stage = stage + 1) begin
      fe_out_q[stage] <= fe_out_q[stage-1];
    end
  end

  assign fe_xi = fe_out_q[SB_STAGES][0*SMP_BUS_W+:SMP_BUS_W];
  assign fe_xq = fe_out_q[SB_STAGES][1*SMP_BUS_W+:SMP_BUS_W];
  assign fe_yi = fe_out_q[SB_STAGES][2*SMP_BUS_W+:SMP_BUS_W];
  assign fe_yq = fe_out_q[SB_STAGES][3*SMP_BUS_W+:SMP_BUS_W];
  assign fe_sb = fe_sb_q[SB_STAGES];

endmodule
