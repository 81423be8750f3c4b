// Farrow interpolator, one group of sample pairs

module zr_tr_farrow_group #(
    parameter integer PAIRS = 13
) (
    clk,
    group_win_s1,
    group_coef_s1,
    group_y_s4
);

  `include "zr_params.vh"
  `include "zr_farrow.vh"

  localparam integer PAIR_SMPS = 2;
  localparam integer PAIR_WIN_W = (PAIR_SMPS + TAPS - 1) * ZR_SMP_W;
  localparam integer PAIR_OUT_W = PAIR_SMPS * ZR_SMP_W;
  localparam integer WIN_BUS_W = (PAIRS * PAIR_SMPS + TAPS - 1) * ZR_SMP_W;
  localparam integer OUT_BUS_W = PAIRS * PAIR_OUT_W;

  input wire clk;
  input wire [WIN_BUS_W-1:0] group_win_s1;
  input wire [COEF_BUS_W-1:0] group_coef_s1;
  output wire [OUT_BUS_W-1:0] group_y_s4;

  // interpolate each sample pair
  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      zr_tr_farrow_pair u_pair (
          .clk         (clk),
          .pair_win_s1 (group_win_s1[PAIR_OUT_W*pair+:PAIR_WIN_W]),
          .pair_coef_s1(group_coef_s1),
          .pair_y_s4   (group_y_s4[PAIR_OUT_W*pair+:PAIR_OUT_W])
      );
    end
  endgenerate

endmodule
