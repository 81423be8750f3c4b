// Sine and cosine of a phase

module zr_sincos (
    sincos_phase,
    sincos_cos,
    sincos_sin
);

  localparam integer PHASE_W = 10;
  localparam integer INDEX_W = 8;
  localparam integer COEF_W = 16;
  localparam [1:0] QUADRANT_0 = 2'd0;
  localparam [1:0] QUADRANT_1 = 2'd1;
  localparam [1:0] QUADRANT_2 = 2'd2;

  input wire [PHASE_W-1:0] sincos_phase;
  output reg signed [COEF_W-1:0] sincos_cos;
  output reg signed [COEF_W-1:0] sincos_sin;

  wire [COEF_W-2:0] table_cos;
  wire [COEF_W-2:0] table_sin;
  wire signed [COEF_W-1:0] plus_cos;
  wire signed [COEF_W-1:0] plus_sin;

  // look up the first quadrant
  zr_sincos_table u_table (
      .table_index(sincos_phase[INDEX_W-1:0]),
      .table_cos  (table_cos),
      .table_sin  (table_sin)
  );

  assign plus_cos = {1'b0, table_cos};
  assign plus_sin = {1'b0, table_sin};

  // map the quadrant
  always @(*) begin
    case (sincos_phase[PHASE_W-1:INDEX_W])
      QUADRANT_0: begin
        sincos_cos = plus_cos;
        sincos_sin = plus_sin;
      end
      QUADRANT_1: begin
        sincos_cos = -plus_sin;
        sincos_sin = plus_cos;
      end
      QUADRANT_2: begin
        sincos_cos = -plus_cos;
        sincos_sin = -plus_sin;
      end
      default: begin
        sincos_cos = plus_sin;
        sincos_sin = -plus_cos;
      end
    endcase
  end

endmodule
