// Loss-of-signal detector

module zr_mon_los (
    clk,
    rst_n,
    fe_pow,
    fe_sb,
    los_en,
    los_lo,
    los_hi,
    los_on,
    los_off,
    mon_los
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer LEVEL_W = ZR_POW_W + 1;
  localparam [5:0] LANES = ZR_LANES[5:0];

  input wire clk;
  input wire rst_n;
  input wire [ZR_POW_W-1:0] fe_pow;
  input wire [ZR_SB_W-1:0] fe_sb;
  input wire los_en;
  input wire [ZR_MON_THR_W-1:0] los_lo;
  input wire [ZR_MON_THR_W-1:0] los_hi;
  input wire [ZR_MON_BEATS_W-1:0] los_on;
  input wire [ZR_MON_BEATS_W-1:0] los_off;
  output wire mon_los;

  reg                       los_q;
  reg  [ZR_MON_BEATS_W-1:0] run_q;
  wire [       LEVEL_W-1:0] level_lo;
  wire [       LEVEL_W-1:0] level_hi;
  wire                      low;
  wire                      high;
  wire                      toward;
  wire [ZR_MON_BEATS_W-1:0] need;
  wire [  ZR_MON_BEATS_W:0] run_next;

  // Scale the per-lane thresholds to the beat
  assign level_lo = {{(LEVEL_W - ZR_MON_THR_W) {1'b0}}, los_lo} * LANES;
  assign level_hi = {{(LEVEL_W - ZR_MON_THR_W) {1'b0}}, los_hi} * LANES;
  assign low = ({1'b0, fe_pow} < level_lo);
  assign high = ({1'b0, fe_pow} > level_hi);

  // Count beats in a row that point away from the present state
  assign toward = los_q ? high : low;
  assign need = los_q ? los_off : los_on;
  assign run_next = {1'b0, run_q} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_q <= 1'b0;
      run_q <= {ZR_MON_BEATS_W{1'b0}};
    end else if (!los_en) begin
      los_q <= 1'b0;
      run_q <= {ZR_MON_BEATS_W{1'b0}};
    end else if (fe_sb[ZR_SB_VLD]) begin
      if (!toward) begin
        run_q <= {ZR_MON_BEATS_W{1'b0}};
      end else if (run_next >= {1'b0, need}) begin
        los_q <= !los_q;
        run_q <= {ZR_MON_BEATS_W{1'b0}};
      end else begin
        run_q <= run_next[ZR_MON_BEATS_W-1:0];
      end
    end
  end

  assign mon_los = los_q;

endmodule
