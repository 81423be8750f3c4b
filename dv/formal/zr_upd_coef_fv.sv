// Tap saturation proof top

module zr_upd_coef_fv (
    clk,
    rst_n,
    err_re,
    err_im,
    smp_re,
    smp_im,
    sum_a_en,
    sum_b_en,
    shift_a,
    shift_b,
    leak,
    upd_en,
    load_en,
    load_re,
    load_im
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  // Widths of the coefficient under proof, from the tap table
  localparam int COEF = `ZR_FV_COEF;
  localparam int BW = int'(ZR_TAP_BW[4*COEF+:4]);
  localparam int D = int'(ZR_TAP_D[4*COEF+:4]);
  localparam int FILT = COEF / ZR_NTAPS;
  localparam int CENTRE = (ZR_NTAPS - 1) / 2;
  localparam int DIAGONAL = ((FILT == ZR_FILT_XX) || (FILT == ZR_FILT_YY)) ? 1 : 0;
  localparam int SPIKE = ((DIAGONAL != 0) && ((COEF % ZR_NTAPS) == CENTRE)) ? 1 : 0;
  localparam int W = 1 + BW - D;

  localparam int U = ZR_UPD_LANES;
  localparam int SHIFT_W = 5;
  localparam int SHIFT_MAX = 18;
  localparam int TERM_W = ZR_ERR_W + ZR_SMP_W + 1;
  localparam int ROUND_SHIFT = ZR_ERR_FRAC + ZR_SMP_FRAC + SHIFT_MAX - ZR_TAP_FRAC;
  localparam int AGE_W = 3;

  // Size the reference so that it never overflows. The scaled sum stays
  // below 2^48, and a tap, its step and its leakage each stay within 2^15.
  localparam int GRADIENT_W = TERM_W + 3 + SHIFT_MAX + 3;
  localparam int VALUE_W = ZR_TAP_W + 4;

  typedef logic signed [GRADIENT_W-1:0] gradient_t;
  typedef logic signed [VALUE_W-1:0] value_t;

  localparam value_t TAP_MAX = (value_t'(1) <<< (W - 1)) - value_t'(1);
  localparam value_t TAP_MIN = -(value_t'(1) <<< (W - 1));
  localparam gradient_t DELTA_MAX = (gradient_t'(1) <<< (ZR_TAP_W - 1)) - gradient_t'(1);
  localparam gradient_t DELTA_MIN = -(gradient_t'(1) <<< (ZR_TAP_W - 1));

  input logic clk;
  input logic rst_n;
  input logic [U*ZR_ERR_W-1:0] err_re;
  input logic [U*ZR_ERR_W-1:0] err_im;
  input logic [U*ZR_SMP_W-1:0] smp_re;
  input logic [U*ZR_SMP_W-1:0] smp_im;
  input logic [U-1:0] sum_a_en;
  input logic [U-1:0] sum_b_en;
  input logic [SHIFT_W-1:0] shift_a;
  input logic [SHIFT_W-1:0] shift_b;
  input logic [ZR_LEAK_W-1:0] leak;
  input logic upd_en;
  input logic load_en;
  input logic [ZR_TAP_W-1:0] load_re;
  input logic [ZR_TAP_W-1:0] load_im;

  wire [ZR_TAP_W-1:0] tap_re;
  wire [ZR_TAP_W-1:0] tap_im;
  wire [1:0] sat;

  zr_upd_coef #(
      .BW   (BW),
      .D    (D),
      .SPIKE(SPIKE)
  ) u_coef (
      .clk     (clk),
      .rst_n   (rst_n),
      .err_re  (err_re),
      .err_im  (err_im),
      .smp_re  (smp_re),
      .smp_im  (smp_im),
      .sum_a_en(sum_a_en),
      .sum_b_en(sum_b_en),
      .shift_a (shift_a),
      .shift_b (shift_b),
      .leak    (leak),
      .upd_en  (upd_en),
      .load_en (load_en),
      .load_re (load_re),
      .load_im (load_im),
      .tap_re  (tap_re),
      .tap_im  (tap_im),
      .sat     (sat)
  );

  // Round half away from zero, exactly
  function automatic value_t rsym(input value_t value, input int shift);
    value_t bias;
    begin
      bias = (shift == 0) ? value_t'(0) : (value_t'(1) <<< (shift - 1)) - ((value < 0) ? value_t'(1) : value_t'(0));
      rsym = (value + bias) >>> shift;
    end
  endfunction

  function automatic value_t clamp(input value_t value, input value_t low, input value_t high);
    begin
      clamp = (value > high) ? high : (value < low) ? low : value;
    end
  endfunction

  function automatic logic fits(input logic [ZR_TAP_W-1:0] value);
    begin
      fits = (value[ZR_TAP_W-1:W-1] == '0) || (value[ZR_TAP_W-1:W-1] == '1);
    end
  endfunction

  // Count the cycles that fill the pipeline, which has no reset
  logic [AGE_W-1:0] age = '0;

  always_ff @(posedge clk) begin
    if (age != '1) age <= age + 1'b1;
  end

  // Keep shifts within the sum scaling and loads within the stored width
  always_comb begin
    m_shift_range : assume ((shift_a <= SHIFT_W'(SHIFT_MAX)) && (shift_b <= SHIFT_W'(SHIFT_MAX)));
    m_load_fits : assume (fits(load_re) && fits(load_im));
  end

  // Delay the shifts and leakage to the stages that use them
  logic [SHIFT_W-1:0] shift_a_d1;
  logic [SHIFT_W-1:0] shift_a_d2;
  logic [SHIFT_W-1:0] shift_b_d1;
  logic [SHIFT_W-1:0] shift_b_d2;
  logic [ZR_LEAK_W-1:0] leak_d1;
  logic [ZR_LEAK_W-1:0] leak_d2;
  logic run_q;

  always_ff @(posedge clk) begin
    shift_a_d1 <= shift_a;
    shift_a_d2 <= shift_a_d1;
    shift_b_d1 <= shift_b;
    shift_b_d2 <= shift_b_d1;
    leak_d1    <= leak;
    leak_d2    <= leak_d1;
    run_q      <= rst_n;
  end

  // Reset value of the real part, by the centre-spike rule
  localparam value_t SPIKE_IN = value_t'($signed(16'(ZR_RST_SPIKE)));
  localparam value_t SPIKE_RE = clamp(rsym(SPIKE_IN, ZR_TAP_FRAC - BW), TAP_MIN, TAP_MAX);
  localparam value_t RESET_RE = (SPIKE != 0) ? SPIKE_RE : value_t'(0);

  always_comb begin
    if (!rst_n) begin
      a_reset : assert ((value_t'($signed(tap_re)) == RESET_RE) && (tap_im == '0) && (sat == '0));
    end
  end

  // Follow each part through the stages
  for (genvar part = 0; part < 2; part++) begin : g_part
    wire [ZR_TAP_W-1:0] tap = (part == 0) ? tap_re : tap_im;
    wire [ZR_TAP_W-1:0] load = (part == 0) ? load_re : load_im;
    wire signed [TERM_W+2:0] sum_a = (part == 0) ? u_coef.s3_a_re : u_coef.s3_a_im;
    wire signed [TERM_W+2:0] sum_b = (part == 0) ? u_coef.s3_b_re : u_coef.s3_b_im;
    wire signed [ZR_TAP_W-1:0] delta_seen = (part == 0) ? u_coef.s4_delta_re : u_coef.s4_delta_im;
    wire delta_sat_seen = u_coef.s4_delta_sat[part];

    // Scale, add and round to Q0.15, then saturate
    gradient_t gradient;
    gradient_t delta_raw;
    value_t delta_q;
    logic delta_clip_q;

    always_comb begin
      gradient  = (gradient_t'(sum_a) <<< shift_a_d2) + (gradient_t'(sum_b) <<< shift_b_d2);
      delta_raw = (gradient + (gradient_t'(1) <<< (ROUND_SHIFT - 1))) >>> ROUND_SHIFT;
    end

    always_ff @(posedge clk) begin
      delta_q <= (delta_raw > DELTA_MAX) ? value_t'(DELTA_MAX)
          : (delta_raw < DELTA_MIN) ? value_t'(DELTA_MIN) : value_t'(delta_raw);
      delta_clip_q <= (delta_raw > DELTA_MAX) || (delta_raw < DELTA_MIN);
    end

    // Apply the step and the leakage to the stored value
    value_t held;
    value_t step;
    value_t leaked;
    value_t next_raw;
    value_t next;
    value_t expect_q;
    logic   expect_sat_q;

    always_comb begin
      held     = value_t'($signed(tap));
      step     = rsym(delta_q, ZR_TAP_FRAC - BW);
      leaked   = (leak_d2 != '0) ? rsym(held, int'(leak_d2)) : value_t'(0);
      next_raw = held + step - leaked;
      next     = clamp(next_raw, TAP_MIN, TAP_MAX);
    end

    always_ff @(posedge clk) begin
      if (load_en) begin
        expect_q <= value_t'($signed(load));
        expect_sat_q <= 1'b0;
      end else if (upd_en) begin
        expect_q <= next;
        expect_sat_q <= delta_clip_q || (next != next_raw);
      end else begin
        expect_q <= held;
        expect_sat_q <= 1'b0;
      end
    end

    // The rounded step matches the chapter exactly
    always_comb begin
      if (age >= AGE_W'(3)) begin
        a_delta : assert ((value_t'(delta_seen) == delta_q) && (delta_sat_seen == delta_clip_q));
      end
    end

    // The stored tap saturates, never wraps, and every clip is flagged
    always_comb begin
      a_range : assert (fits(tap));
      if (rst_n && run_q && (age >= AGE_W'(4))) begin
        a_tap_next : assert (value_t'($signed(tap)) == expect_q);
        a_sat_flag : assert (sat[part] == expect_sat_q);
      end
    end

    // Reach every way to clip
    always_comb begin
      if (rst_n && (age >= AGE_W'(3)) && upd_en && !load_en) begin
        c_delta_clip : cover (delta_clip_q);
        c_tap_high : cover (!delta_clip_q && (next_raw > TAP_MAX));
        c_tap_low : cover (!delta_clip_q && (next_raw < TAP_MIN));
        c_leak_clip : cover ((leaked != value_t'(0)) && (next != next_raw));
        c_leak_only :
        cover ((leaked != value_t'(0)) && (step == value_t'(0)) && (next == next_raw));
      end
    end
  end

endmodule
