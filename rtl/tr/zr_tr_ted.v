// Gardner timing-error detector

module zr_tr_ted (
    clk,
    rst_n,
    ted_xi_s4,
    ted_xq_s4,
    ted_yi_s4,
    ted_yq_s4,
    vld_s4,
    ted_err_s8
);

  `include "zr_params.vh"

  localparam integer SMP_BUS_W = ZR_SMPS * ZR_SMP_W;
  localparam integer ADC_LANES = 4;
  localparam integer TERMS = ADC_LANES * ZR_LANES;
  localparam integer DIFF_W = ZR_SMP_W + 1;
  localparam integer PROD_W = ZR_SMP_W + DIFF_W;
  localparam integer GROUP_SUM_W = PROD_W + 4;
  localparam integer ERR_W = 32;
  localparam integer SUM_TERMS = TERMS;
  localparam integer SUM_TERM_W = PROD_W;
  localparam integer BEAT_SUM_W = ERR_W;
  localparam integer EXT_W = (ZR_SMPS + 1) * ZR_SMP_W;

  `include "zr_sum_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire [SMP_BUS_W-1:0] ted_xi_s4;
  input wire [SMP_BUS_W-1:0] ted_xq_s4;
  input wire [SMP_BUS_W-1:0] ted_yi_s4;
  input wire [SMP_BUS_W-1:0] ted_yq_s4;
  input wire vld_s4;
  output reg [ERR_W-1:0] ted_err_s8;

  wire [SMP_BUS_W-1:0] lane_bus[0:ADC_LANES-1];
  reg signed [ZR_SMP_W-1:0] hist_q[0:2*ADC_LANES-1];
  wire [TERMS*PROD_W-1:0] prod_s6;
  reg [GROUPS*GROUP_SUM_W-1:0] group_s7;

  integer g;

  assign lane_bus[0] = ted_xi_s4;
  assign lane_bus[1] = ted_xq_s4;
  assign lane_bus[2] = ted_yi_s4;
  assign lane_bus[3] = ted_yq_s4;

  // keep the last two samples of a valid beat
  always @(posedge clk or negedge rst_n) begin : hist_seq
    integer lane;
    integer s;
    if (!rst_n) begin
      for (s = 0; s < 2 * ADC_LANES; s = s + 1) begin
        hist_q[s] <= {ZR_SMP_W{1'b0}};
      end
    end else begin
      for (lane = 0; lane < ADC_LANES; lane = lane + 1) begin
        for (s = 0; s < 2; s = s + 1) begin
          if (vld_s4) begin
            hist_q[2*lane+s] <= lane_bus[lane][ZR_SMP_W*(ZR_SMPS-2+s)+:ZR_SMP_W];
          end else begin
            hist_q[2*lane+s] <= {ZR_SMP_W{1'b0}};
          end
        end
      end
    end
  end

  // Multiply each midpoint by its symbol difference. The window of a lane
  // starts with the two samples kept from the last beat.
  genvar bus;
  genvar term;
  generate
    for (bus = 0; bus < ADC_LANES; bus = bus + 1) begin : g_lane
      wire [EXT_W-1:0] ext = {lane_bus[bus][0+:EXT_W-2*ZR_SMP_W], hist_q[2*bus+1], hist_q[2*bus]};

      for (term = 0; term < ZR_LANES; term = term + 1) begin : g_term
        zr_tr_ted_term u_term (
            .clk         (clk),
            .term_prev_s4(ext[ZR_SMP_W*(2*term)+:ZR_SMP_W]),
            .term_mid_s4 (ext[ZR_SMP_W*(2*term+1)+:ZR_SMP_W]),
            .term_next_s4(ext[ZR_SMP_W*(2*term+2)+:ZR_SMP_W]),
            .term_prod_s6(prod_s6[PROD_W*(ZR_LANES*bus+term)+:PROD_W])
        );
      end
    end
  endgenerate

  // sum in groups, then over the beat
  always @(posedge clk) begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_s7[GROUP_SUM_W*g+:GROUP_SUM_W] <= sum_group(prod_s6, g);
    end
  end

  always @(posedge clk) begin
    ted_err_s8 <= sum_beat(group_s7);
  end

endmodule
