// Farrow interpolator, one sample component

module zr_tr_farrow (
    clk,
    rst_n,
    farrow_in,
    vld_in,
    coef_s1,
    farrow_y_s4
);

  `include "zr_params.vh"
  `include "zr_farrow.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer PAIR_SMPS = 2;
  localparam integer PAIR_WIN_W = (PAIR_SMPS + TAPS - 1) * ZR_SMP_W;
  localparam integer PAIR_OUT_W = PAIR_SMPS * ZR_SMP_W;
  localparam integer WIN_LEN = ZR_SMPS + TAPS - 1;
  localparam integer WIN_BUS_W = WIN_LEN * ZR_SMP_W;
  localparam integer GROUP = 13;
  localparam integer GROUPS = (ZR_LANES + GROUP - 1) / GROUP;

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] farrow_in;
  input wire vld_in;
  input wire [COEF_BUS_W-1:0] coef_s1;
  output wire [SMP_BUS_W-1:0] farrow_y_s4;

  reg [SMP_BUS_W-1:0] next_s1;
  reg next_vld_s1;
  reg [ZR_SMP_W-1:0] cur_last_s2;
  reg cur_vld_s2;

  reg [ZR_SMP_W-1:0] back_s1;
  reg [WIN_BUS_W-1:0] win_s1;

  integer s;

  // hold the beat and the last sample of the one before
  always @(posedge clk) begin
    next_s1     <= farrow_in;
    cur_last_s2 <= next_s1[SMP_BUS_W-1-:ZR_SMP_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_vld_s1 <= 1'b0;
      cur_vld_s2  <= 1'b0;
    end else begin
      next_vld_s1 <= vld_in;
      cur_vld_s2  <= next_vld_s1;
    end
  end

  // assemble the window of the beat at s1
  always @* begin
    if (cur_vld_s2) begin
      back_s1 = cur_last_s2;
    end else begin
      back_s1 = {ZR_SMP_W{1'b0}};
    end
    win_s1 = {WIN_BUS_W{1'b0}};
    win_s1[ZR_SMP_W-1:0] = back_s1;
    win_s1[ZR_SMP_W+:SMP_BUS_W] = next_s1;
    for (s = 0; s < TAPS - 2; s = s + 1) begin
      if (vld_in) begin
        win_s1[ZR_SMP_W*(ZR_SMPS+1+s)+:ZR_SMP_W] = farrow_in[ZR_SMP_W*s+:ZR_SMP_W];
      end
    end
  end

  // Interpolate the sample pairs in groups. A group maps the fanout of the
  // weights to the copy registers of its pairs, which synthesis buffers
  // inside the group.
  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      localparam integer FIRST = GROUP * g;
      localparam integer COUNT = (ZR_LANES - FIRST < GROUP) ? ZR_LANES - FIRST : GROUP;

      zr_tr_farrow_group #(
          .PAIRS(COUNT)
      ) u_group (
          .clk          (clk),
          .group_win_s1 (win_s1[PAIR_OUT_W*FIRST+:PAIR_OUT_W*COUNT+PAIR_WIN_W-PAIR_OUT_W]),
          .group_coef_s1(coef_s1),
          .group_y_s4   (farrow_y_s4[PAIR_OUT_W*FIRST+:PAIR_OUT_W*COUNT])
      );
    end
  endgenerate

endmodule
