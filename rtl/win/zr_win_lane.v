// Lane window register

module zr_win_lane (
    clk,
    lane_alt,
    lane_main_win,
    lane_alt_win,
    lane_win
);

  `include "zr_params.vh"

  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;

  input wire clk;
  input wire lane_alt;
  input wire [SLICE_W-1:0] lane_main_win;
  input wire [SLICE_W-1:0] lane_alt_win;
  output reg [SLICE_W-1:0] lane_win;

  always @(posedge clk) begin
    lane_win <= lane_alt ? lane_alt_win : lane_main_win;
  end

endmodule
