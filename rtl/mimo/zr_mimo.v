// Equalizer filter

module zr_mimo (
    clk,
    rst_n,
    win_lane_xi,
    win_lane_xq,
    win_lane_yi,
    win_lane_yq,
    win_sb,
    upd_taps,
    upd_taps_ep,
    upd_taps_pre,
    upd_taps_off,
    mimo_xi,
    mimo_xq,
    mimo_yi,
    mimo_yq,
    mimo_sb,
    mimo_ep
);

  `include "zr_params.vh"
  `include "zr_taps.vh"
  `include "zr_taps_fn.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer SLICE_W = ZR_NTAPS * ZR_SMP_W;
  localparam integer LANE_BUS_W = ZR_LANES * SLICE_W;

  localparam integer TAPS_W = stored_width(0, ZR_NCOEF);
  localparam integer PAIR_X_W = stored_width(0, 2 * ZR_NTAPS);

  input wire clk;
  input wire rst_n;

  input wire [LANE_BUS_W-1:0] win_lane_xi;
  input wire [LANE_BUS_W-1:0] win_lane_xq;
  input wire [LANE_BUS_W-1:0] win_lane_yi;
  input wire [LANE_BUS_W-1:0] win_lane_yq;
  input wire [ZR_SB_W-1:0] win_sb;

  // The bits above each stored width only repeat the sign. The bound
  // checker asserts that, and the datapath drops them.
  // verilator lint_off UNUSEDSIGNAL
  input wire [ZR_TAPBUS_W-1:0] upd_taps;
  // verilator lint_on UNUSEDSIGNAL
  input wire [ZR_EPOCH_W-1:0] upd_taps_ep;
  input wire upd_taps_pre;
  input wire [ZR_OFF_W-1:0] upd_taps_off;

  output wire [SYM_BUS_W-1:0] mimo_xi;
  output wire [SYM_BUS_W-1:0] mimo_xq;
  output wire [SYM_BUS_W-1:0] mimo_yi;
  output wire [SYM_BUS_W-1:0] mimo_yq;
  output reg [ZR_SB_W-1:0] mimo_sb;
  output wire [ZR_LANES*ZR_EPOCH_W-1:0] mimo_ep;

  wire [TAPS_W-1:0] mimo_taps;
  reg [TAPS_W-1:0] in_taps_q;
  reg [ZR_EPOCH_W-1:0] in_ep_q;
  reg in_pre_q;
  reg [ZR_OFF_W-1:0] in_off_q;
  reg [TAPS_W-1:0] dist_taps_q;
  reg [ZR_EPOCH_W-1:0] dist_ep_q;
  reg [ZR_LANES-1:0] dist_hold_q;
  reg [ZR_SB_W-1:0] mimo_sb_s1;
  reg [ZR_SB_W-1:0] mimo_sb_s2;

  genvar c;
  genvar j;

  // Keep the stored bits of each tap
  generate
    for (c = 0; c < ZR_NCOEF; c = c + 1) begin : g_pack
      localparam integer WIDTH = tap_width(c);
      localparam integer POS = stored_width(0, c);

      assign mimo_taps[POS+:WIDTH] = upd_taps[c*ZR_COEF_W+:WIDTH];
      assign mimo_taps[POS+WIDTH+:WIDTH] = upd_taps[c*ZR_COEF_W+ZR_TAP_W+:WIDTH];
    end
  endgenerate

  // Input register of the taps
  // The lane windows are registered in the components, so the taps take
  // one stage more than the two of the distribution to stay with them.
  always @(posedge clk) begin
    in_taps_q <= mimo_taps;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ep_q  <= {ZR_EPOCH_W{1'b0}};
      in_pre_q <= 1'b0;
      in_off_q <= {ZR_OFF_W{1'b0}};
    end else begin
      in_ep_q  <= upd_taps_ep;
      in_pre_q <= upd_taps_pre;
      in_off_q <= upd_taps_off;
    end
  end

  // Shared distribution register
  always @(posedge clk) begin
    dist_taps_q <= in_taps_q;
  end

  // Decode the preload hold per lane
  generate
    for (j = 0; j < ZR_LANES; j = j + 1) begin : g_hold
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dist_hold_q[j] <= 1'b0;
        end else begin
          dist_hold_q[j] <= in_pre_q && (in_off_q > j);
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dist_ep_q <= {ZR_EPOCH_W{1'b0}};
    end else begin
      dist_ep_q <= in_ep_q;
    end
  end

  // Lanes
  generate
    for (j = 0; j < ZR_LANES; j = j + 1) begin : g_lane
      zr_mimo_lane #(
          .TAPS_W  (TAPS_W),
          .PAIR_X_W(PAIR_X_W)
      ) u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .lane_hold(dist_hold_q[j]),
          .dist_taps(dist_taps_q),
          .dist_ep  (dist_ep_q),
          .lane_xi  (win_lane_xi[j*SLICE_W+:SLICE_W]),
          .lane_xq  (win_lane_xq[j*SLICE_W+:SLICE_W]),
          .lane_yi  (win_lane_yi[j*SLICE_W+:SLICE_W]),
          .lane_yq  (win_lane_yq[j*SLICE_W+:SLICE_W]),
          .lane_zxi (mimo_xi[j*ZR_SMP_W+:ZR_SMP_W]),
          .lane_zxq (mimo_xq[j*ZR_SMP_W+:ZR_SMP_W]),
          .lane_zyi (mimo_yi[j*ZR_SMP_W+:ZR_SMP_W]),
          .lane_zyq (mimo_yq[j*ZR_SMP_W+:ZR_SMP_W]),
          .lane_ep  (mimo_ep[j*ZR_EPOCH_W+:ZR_EPOCH_W])
      );
    end
  endgenerate

  // Delay the sideband
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mimo_sb_s1 <= {ZR_SB_W{1'b0}};
      mimo_sb_s2 <= {ZR_SB_W{1'b0}};
      mimo_sb <= {ZR_SB_W{1'b0}};
    end else begin
      mimo_sb_s1 <= win_sb;
      mimo_sb_s2 <= mimo_sb_s1;
      mimo_sb <= mimo_sb_s2;
    end
  end

endmodule
