// Commit sequencer and input sideband

module zr_csr_seq (
    clk,
    rst_n,
    cmt_idx,
    arm_req,
    arm_pre,
    arm_next,
    cancel_req,
    reacq_req,
    drain_mark,
    arm_ok,
    cancel_ok,
    done,
    armed,
    marked,
    pre_flag,
    in_idx,
    lead_idx,
    csr_sb
);

  `include "zr_params.vh"

  // Commit states
  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_ARMED = 2'd1;
  localparam [STATE_W-1:0] ST_SPLIT = 2'd2;
  localparam [STATE_W-1:0] ST_DRAIN = 2'd3;

  // Distance windows
  localparam integer HALF_W = 32;
  localparam integer SAMPLE_BACK = 10 + ZR_SMP_LOOKBACK;
  localparam integer SAMPLE_HALF = (SAMPLE_BACK + 1) / 2;
  localparam integer DISTANCE_BIAS = 2 * ZR_LANES;
  localparam [HALF_W-1:0] ARM_MIN = (ZR_CMT_LEAD + 1) * ZR_LANES;
  localparam [HALF_W-1:0] CMT_FIRST = DISTANCE_BIAS;
  localparam [HALF_W-1:0] CMT_LAST = DISTANCE_BIAS + ZR_LANES - 1;
  localparam [HALF_W-1:0] SCMT_FIRST = DISTANCE_BIAS + SAMPLE_HALF;
  localparam [HALF_W-1:0] SCMT_LAST = DISTANCE_BIAS + ZR_LANES + SAMPLE_HALF - 1;
  localparam [HALF_W-1:0] OFF_BASE = DISTANCE_BIAS;
  localparam [HALF_W-1:0] SOFF_BASE = 2 * DISTANCE_BIAS + SAMPLE_BACK;
  localparam [63:0] LEAD_RESET = ZR_CMT_LEAD * ZR_LANES;

  // Cycles from the cmt beat on csr_sb to the earliest completion
  localparam integer FLIGHT_W = $clog2(ZR_LAT_TOTAL + 1);
  localparam [FLIGHT_W-1:0] FLIGHT_FULL = ZR_LAT_TOTAL[FLIGHT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [ZR_IDX_W-1:0] cmt_idx;
  input wire arm_req;
  input wire arm_pre;
  input wire arm_next;
  input wire cancel_req;
  input wire reacq_req;
  input wire drain_mark;
  output wire arm_ok;
  output wire cancel_ok;
  output wire done;
  output wire armed;
  output wire marked;
  output wire pre_flag;
  output wire [ZR_IDX_W-1:0] in_idx;
  output wire [ZR_IDX_W-1:0] lead_idx;
  output reg [ZR_SB_W-1:0] csr_sb;

  reg  [  STATE_W-1:0] state_q;
  reg                  pre_q;
  reg                  reacq_pend_q;
  reg  [ FLIGHT_W-1:0] flight_q;
  reg                  drain_seen_q;
  wire                 flight_over;

  reg  [   HALF_W-1:0] arm_low_q;
  reg                  arm_borrow_q;
  reg  [     HALF_W:0] arm_high_q;
  reg  [     HALF_W:0] arm_high_borrow_q;
  wire [     HALF_W:0] low_diff;
  wire [     HALF_W:0] high_diff;
  wire [     HALF_W:0] high_diff_borrow;
  wire [     HALF_W:0] arm_high;
  wire                 arm_high_zero;
  wire                 far_enough;

  wire                 arm_take;
  wire [ ZR_IDX_W-1:0] distance_load;
  wire [ ZR_IDX_W-1:0] distance;
  wire                 distance_near;
  wire [   HALF_W-1:0] distance_low;
  wire                 cmt_hit;
  wire                 scmt_hit;
  wire                 counting;
  wire                 cmt_now;
  wire                 scmt_now;
  wire [ ZR_OFF_W-1:0] off;
  wire [ZR_SOFF_W-1:0] soff;

  reg                  sb_vld_q;
  reg                  sb_cmt_q;
  reg  [ ZR_OFF_W-1:0] sb_off_q;
  reg                  sb_scmt_q;
  reg  [ZR_SOFF_W-1:0] sb_soff_q;
  reg                  sb_reacq_q;
  reg                  sb_pre_q;

  // Count the input index and its lead
  zr_csr_cnt64 #(
      .STEP       (ZR_LANES),
      .DOWN       (0),
      .RESET_VALUE(64'd0)
  ) u_in_idx (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value(64'd0),
      .advance   (1'b1),
      .value     (in_idx)
  );

  zr_csr_cnt64 #(
      .STEP       (ZR_LANES),
      .DOWN       (0),
      .RESET_VALUE(LEAD_RESET)
  ) u_lead_idx (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (1'b0),
      .load_value(64'd0),
      .advance   (1'b1),
      .value     (lead_idx)
  );

  // Subtract S and I in halves
  assign low_diff = {1'b0, cmt_idx[HALF_W-1:0]} - {1'b0, in_idx[HALF_W-1:0]};
  assign high_diff = {1'b0, cmt_idx[2*HALF_W-1:HALF_W]} - {1'b0, in_idx[2*HALF_W-1:HALF_W]};
  assign high_diff_borrow = {1'b0, cmt_idx[2*HALF_W-1:HALF_W]} + {1'b1, ~in_idx[2*HALF_W-1:HALF_W]};

  // S is written at least one cycle before an arm reaches its access phase,
  // so the difference is registered one cycle ahead. At the arm edge it is
  // S - I + L, and the lead test compares it with (ZR_CMT_LEAD + 1) L.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_low_q         <= {HALF_W{1'b0}};
      arm_borrow_q      <= 1'b0;
      arm_high_q        <= {(HALF_W + 1) {1'b0}};
      arm_high_borrow_q <= {(HALF_W + 1) {1'b0}};
    end else begin
      arm_low_q         <= low_diff[HALF_W-1:0];
      arm_borrow_q      <= low_diff[HALF_W];
      arm_high_q        <= high_diff;
      arm_high_borrow_q <= high_diff_borrow;
    end
  end

  // Check the lead
  assign arm_high = arm_borrow_q ? arm_high_borrow_q : arm_high_q;
  assign arm_high_zero = (arm_high[HALF_W-1:0] == {HALF_W{1'b0}});
  assign far_enough = !arm_high[HALF_W] && (!arm_high_zero || (arm_low_q >= ARM_MIN));

  assign arm_ok = (state_q == ST_IDLE) && (arm_next || far_enough);
  assign arm_take = arm_req && arm_ok;

  // Load S less the index of the next beat, plus DISTANCE_BIAS
  assign distance_load = arm_next ? {{HALF_W{1'b0}}, ARM_MIN} : {arm_high[HALF_W-1:0], arm_low_q};

  zr_csr_cnt64 #(
      .STEP       (ZR_LANES),
      .DOWN       (1),
      .RESET_VALUE(64'd0)
  ) u_distance (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (arm_take),
      .load_value(distance_load),
      .advance   (counting),
      .value     (distance)
  );

  // Find the marker windows
  assign distance_near = (distance[2*HALF_W-1:HALF_W] == {HALF_W{1'b0}});
  assign distance_low = distance[HALF_W-1:0];
  assign cmt_hit = distance_near && (distance_low >= CMT_FIRST) && (distance_low <= CMT_LAST);
  assign scmt_hit = distance_near && (distance_low >= SCMT_FIRST) && (distance_low <= SCMT_LAST);
  assign counting = (state_q == ST_ARMED) || (state_q == ST_SPLIT);
  assign scmt_now = (state_q == ST_ARMED) && scmt_hit;
  assign cmt_now = counting && cmt_hit;

  // Take the offsets from the low bits
  assign off = distance[ZR_OFF_W-1:0] - OFF_BASE[ZR_OFF_W-1:0];
  assign soff = {distance[ZR_SOFF_W-2:0], 1'b0} - SOFF_BASE[ZR_SOFF_W-1:0];

  // Refuse a cancel at the edge that sets the first marker
  assign cancel_ok = (state_q == ST_ARMED) && !scmt_hit && !cmt_hit;

  // Complete once the marker has left zr_dmap and ZR_LAT_TOTAL cycles have
  // passed since the cmt beat, which in the full block is the same cycle. An
  // early marker would otherwise unlock the bank while later units still take
  // the settings, and let the next scmt into the dual path too soon.
  assign flight_over = (flight_q == {FLIGHT_W{1'b0}});
  assign done = (state_q == ST_DRAIN) && flight_over && (drain_mark || drain_seen_q);

  // Time the flight from the cmt beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q     <= {FLIGHT_W{1'b0}};
      drain_seen_q <= 1'b0;
    end else begin
      if (cmt_now) begin
        flight_q <= FLIGHT_FULL;
      end else if (!flight_over) begin
        flight_q <= flight_q - 1'b1;
      end
      drain_seen_q <= (state_q == ST_DRAIN) && !done && (drain_mark || drain_seen_q);
    end
  end

  // Step the commit state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      pre_q   <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (arm_take) begin
            state_q <= ST_ARMED;
            pre_q   <= arm_pre;
          end
        end
        ST_ARMED: begin
          if (cancel_req && cancel_ok) begin
            state_q <= ST_IDLE;
          end else if (cmt_hit) begin
            state_q <= ST_DRAIN;
          end else if (scmt_hit) begin
            state_q <= ST_SPLIT;
          end
        end
        ST_SPLIT: begin
          if (cmt_hit) begin
            state_q <= ST_DRAIN;
          end
        end
        default: begin
          if (done) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // Reacquisition waits while the beat carries the commit marker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reacq_pend_q <= 1'b0;
    end else begin
      reacq_pend_q <= reacq_req || (reacq_pend_q && cmt_now);
    end
  end

  // Set the sideband of the next input beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sb_vld_q   <= 1'b0;
      sb_cmt_q   <= 1'b0;
      sb_off_q   <= {ZR_OFF_W{1'b0}};
      sb_scmt_q  <= 1'b0;
      sb_soff_q  <= {ZR_SOFF_W{1'b0}};
      sb_reacq_q <= 1'b0;
      sb_pre_q   <= 1'b0;
    end else begin
      sb_vld_q   <= 1'b1;
      sb_cmt_q   <= cmt_now;
      sb_off_q   <= cmt_now ? off : {ZR_OFF_W{1'b0}};
      sb_scmt_q  <= scmt_now;
      sb_soff_q  <= scmt_now ? soff : {ZR_SOFF_W{1'b0}};
      sb_reacq_q <= reacq_pend_q && !cmt_now;
      sb_pre_q   <= cmt_now && pre_q;
    end
  end

  // Pack the sideband fields
  always @* begin
    csr_sb                            = {ZR_SB_W{1'b0}};
    csr_sb[ZR_SB_VLD]                 = sb_vld_q;
    csr_sb[ZR_SB_CMT]                 = sb_cmt_q;
    csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]   = sb_off_q;
    csr_sb[ZR_SB_SCMT]                = sb_scmt_q;
    csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W] = sb_soff_q;
    csr_sb[ZR_SB_REACQ]               = sb_reacq_q;
    csr_sb[ZR_SB_PRE]                 = sb_pre_q;
  end

  // Report status
  assign armed = (state_q == ST_ARMED);
  assign marked = (state_q == ST_SPLIT) || (state_q == ST_DRAIN);
  assign pre_flag = pre_q && (state_q != ST_IDLE);

endmodule
