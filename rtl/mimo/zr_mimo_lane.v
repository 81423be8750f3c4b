// Equalizer lane

module zr_mimo_lane #(
    parameter integer TAPS_W   = 2,
    parameter integer PAIR_X_W = 1
) (
    clk,
    rst_n,
    lane_hold,
    dist_taps,
    dist_ep,
    lane_xi,
    lane_xq,
    lane_yi,
    lane_yq,
    lane_zxi,
    lane_zxq,
    lane_zyi,
    lane_zyq,
    lane_ep
);

  `include "zr_params.vh"

  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer PAIR_Y_W = TAPS_W - PAIR_X_W;

  input wire clk;
  input wire rst_n;
  input wire lane_hold;
  input wire [TAPS_W-1:0] dist_taps;
  input wire [ZR_EPOCH_W-1:0] dist_ep;
  input wire [SLICE_W-1:0] lane_xi;
  input wire [SLICE_W-1:0] lane_xq;
  input wire [SLICE_W-1:0] lane_yi;
  input wire [SLICE_W-1:0] lane_yq;
  output wire [ZR_SMP_W-1:0] lane_zxi;
  output wire [ZR_SMP_W-1:0] lane_zxq;
  output wire [ZR_SMP_W-1:0] lane_zyi;
  output wire [ZR_SMP_W-1:0] lane_zyq;
  output reg [ZR_EPOCH_W-1:0] lane_ep;

  reg [ZR_EPOCH_W-1:0] lane_ep_q;
  reg [ZR_EPOCH_W-1:0] lane_ep_s1;

  // Hold the epoch with the lane distribution registers of the components
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ep_q <= {ZR_EPOCH_W{1'b0}};
    end else if (!lane_hold) begin
      lane_ep_q <= dist_ep;
    end
  end

  // Delay the epoch with the data
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_ep_s1 <= {ZR_EPOCH_W{1'b0}};
      lane_ep <= {ZR_EPOCH_W{1'b0}};
    end else begin
      lane_ep_s1 <= lane_ep_q;
      lane_ep <= lane_ep_s1;
    end
  end

  // Output components
  zr_mimo_dot #(
      .FILT_PAIR(0),
      .IMAG     (0)
  ) u_dot_xi (
      .clk     (clk),
      .dot_hold(lane_hold),
      .dot_taps(dist_taps[0+:PAIR_X_W]),
      .dot_xi  (lane_xi),
      .dot_xq  (lane_xq),
      .dot_yi  (lane_yi),
      .dot_yq  (lane_yq),
      .dot_z   (lane_zxi)
  );

  zr_mimo_dot #(
      .FILT_PAIR(0),
      .IMAG     (1)
  ) u_dot_xq (
      .clk     (clk),
      .dot_hold(lane_hold),
      .dot_taps(dist_taps[0+:PAIR_X_W]),
      .dot_xi  (lane_xi),
      .dot_xq  (lane_xq),
      .dot_yi  (lane_yi),
      .dot_yq  (lane_yq),
      .dot_z   (lane_zxq)
  );

  zr_mimo_dot #(
      .FILT_PAIR(1),
      .IMAG     (0)
  ) u_dot_yi (
      .clk     (clk),
      .dot_hold(lane_hold),
      .dot_taps(dist_taps[PAIR_X_W+:PAIR_Y_W]),
      .dot_xi  (lane_xi),
      .dot_xq  (lane_xq),
      .dot_yi  (lane_yi),
      .dot_yq  (lane_yq),
      .dot_z   (lane_zyi)
  );

  zr_mimo_dot #(
      .FILT_PAIR(1),
      .IMAG     (1)
  ) u_dot_yq (
      .clk     (clk),
      .dot_hold(lane_hold),
      .dot_taps(dist_taps[PAIR_X_W+:PAIR_Y_W]),
      .dot_xi  (lane_xi),
      .dot_xq  (lane_xq),
      .dot_yi  (lane_yi),
      .dot_yq  (lane_yq),
      .dot_z   (lane_zyq)
  );

endmodule
