// Error and decision energies, one pair of lanes

module zr_mon_snr_pair (
    clk,
    pair_fmt,
    pair_i,
    pair_q,
    pair_err2,
    pair_dec2
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer LANES = 2;
  localparam integer ERR_W = ZR_SMP_W + 1;
  localparam integer DEC2_W = 19;
  localparam integer ERR2_W = 24;
  localparam signed [ZR_SMP_W-1:0] EDGE = 256;
  localparam signed [ERR_W-1:0] LEVEL_IN = 128;
  localparam signed [ERR_W-1:0] LEVEL_OUT = 384;
  localparam signed [ERR_W-1:0] LEVEL_QPSK = 288;
  localparam [DEC2_W-1:0] SQ_IN = 16384;
  localparam [DEC2_W-1:0] SQ_OUT = 147456;
  localparam [DEC2_W-1:0] SQ_QPSK = 82944;

  input wire clk;
  input wire [LANES-1:0] pair_fmt;
  input wire [LANES*ZR_SMP_W-1:0] pair_i;
  input wire [LANES*ZR_SMP_W-1:0] pair_q;
  output wire [ERR2_W:0] pair_err2;
  output wire [DEC2_W:0] pair_dec2;

  wire [LANES*ERR_W-1:0] err_i1;
  wire [LANES*ERR_W-1:0] err_q1;
  wire [LANES*DEC2_W-1:0] dec1;
  wire signed [ERR_W-1:0] a_i;
  wire signed [ERR_W-1:0] a_q;
  wire signed [ERR_W-1:0] b_i;
  wire signed [ERR_W-1:0] b_q;
  reg [ERR2_W:0] err2_q;
  reg [DEC2_W:0] dec2_q;
  genvar gj;

  // Decide each axis and form the error and decision energies
  generate
    for (gj = 0; gj < LANES; gj = gj + 1) begin : g_lane
      wire signed [ZR_SMP_W-1:0] value_i;
      wire signed [ZR_SMP_W-1:0] value_q;
      reg signed [ERR_W-1:0] dec_i;
      reg signed [ERR_W-1:0] dec_q;
      reg [DEC2_W-1:0] dec_sq_i;
      reg [DEC2_W-1:0] dec_sq_q;
      reg signed [ERR_W-1:0] err_i1_q;
      reg signed [ERR_W-1:0] err_q1_q;
      reg [DEC2_W-1:0] dec1_q;

      assign value_i = pair_i[gj*ZR_SMP_W+:ZR_SMP_W];
      assign value_q = pair_q[gj*ZR_SMP_W+:ZR_SMP_W];

      // slice with the hard decision of zr_dmap
      always @* begin
        if (pair_fmt[gj] == ZR_FMT_16QAM[0]) begin
          if (value_i >= EDGE) begin
            dec_i = LEVEL_OUT;
          end else if (value_i >= 0) begin
            dec_i = LEVEL_IN;
          end else if (value_i > -EDGE) begin
            dec_i = -LEVEL_IN;
          end else begin
            dec_i = -LEVEL_OUT;
          end
          if (value_q >= EDGE) begin
            dec_q = LEVEL_OUT;
          end else if (value_q >= 0) begin
            dec_q = LEVEL_IN;
          end else if (value_q > -EDGE) begin
            dec_q = -LEVEL_IN;
          end else begin
            dec_q = -LEVEL_OUT;
          end
          dec_sq_i = ((value_i >= EDGE) || (value_i <= -EDGE)) ? SQ_OUT : SQ_IN;
          dec_sq_q = ((value_q >= EDGE) || (value_q <= -EDGE)) ? SQ_OUT : SQ_IN;
        end else begin
          dec_i    = value_i[ZR_SMP_W-1] ? -LEVEL_QPSK : LEVEL_QPSK;
          dec_q    = value_q[ZR_SMP_W-1] ? -LEVEL_QPSK : LEVEL_QPSK;
          dec_sq_i = SQ_QPSK;
          dec_sq_q = SQ_QPSK;
        end
      end

      always @(posedge clk) begin
        err_i1_q <= {value_i[ZR_SMP_W-1], value_i} - dec_i;
        err_q1_q <= {value_q[ZR_SMP_W-1], value_q} - dec_q;
        dec1_q   <= dec_sq_i + dec_sq_q;
      end

      assign err_i1[gj*ERR_W+:ERR_W] = err_i1_q;
      assign err_q1[gj*ERR_W+:ERR_W] = err_q1_q;
      assign dec1[gj*DEC2_W+:DEC2_W] = dec1_q;
    end
  endgenerate

  // Square the errors and sum them over the pair
  // The four squares share one compressor tree and one carry-propagate
  // adder. An error lies within plus or minus 2,432, so the sum is exact in
  // ERR2_W + 1 bits.
  assign a_i = err_i1[0+:ERR_W];
  assign a_q = err_q1[0+:ERR_W];
  assign b_i = err_i1[ERR_W+:ERR_W];
  assign b_q = err_q1[ERR_W+:ERR_W];

  always @(posedge clk) begin
    err2_q <= a_i * a_i + a_q * a_q + b_i * b_i + b_q * b_q;
    dec2_q <= {1'b0, dec1[0+:DEC2_W]} + {1'b0, dec1[DEC2_W+:DEC2_W]};
  end

  assign pair_err2 = err2_q;
  assign pair_dec2 = dec2_q;

endmodule
