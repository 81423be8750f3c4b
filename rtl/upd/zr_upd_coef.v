// Tap coefficient update

module zr_upd_coef (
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
    load_im,
    tap_re,
    tap_im,
    sat
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  parameter integer BW = ZR_TAP_FRAC;
  parameter integer D = 0;
  parameter integer SPIKE = 0;

  localparam integer TAP_W = 1 + BW - D;
  localparam integer TERM_W = ZR_ERR_W + ZR_SMP_W + 1;
  localparam integer SUM_W = TERM_W + 3;
  localparam integer SHIFT_W = 5;
  localparam integer SHIFT_MAX = 18;
  localparam integer ACC_W = SUM_W + SHIFT_MAX + 1;
  localparam integer ACC_FRAC = ZR_ERR_FRAC + ZR_SMP_FRAC + SHIFT_MAX;
  localparam integer DELTA_SHIFT = ACC_FRAC - ZR_TAP_FRAC;
  localparam integer DELTA_W = ACC_W - DELTA_SHIFT;
  localparam integer NEXT_W = ZR_TAP_W + 2;
  localparam integer TAP_MAX = (1 << (TAP_W - 1)) - 1;
  localparam integer TAP_MIN = -(1 << (TAP_W - 1));
  localparam signed [DELTA_W-1:0] DELTA_MAX = (1 << (ZR_TAP_W - 1)) - 1;
  localparam signed [DELTA_W-1:0] DELTA_MIN = -(1 << (ZR_TAP_W - 1));
  localparam signed [NEXT_W-1:0] NEXT_MAX = TAP_MAX[NEXT_W-1:0];
  localparam signed [NEXT_W-1:0] NEXT_MIN = TAP_MIN[NEXT_W-1:0];
  localparam signed [ACC_W-1:0] ROUND_HALF = 1 << (DELTA_SHIFT - 1);
  localparam integer DQ_SHIFT_INT = ZR_TAP_FRAC - BW;
  localparam [ZR_LEAK_W-1:0] DQ_SHIFT = DQ_SHIFT_INT[ZR_LEAK_W-1:0];

  // Centre spike at reset, rounded like a host write
  function automatic integer spike_value;
    input integer spike;
    integer shift;
    integer value;
    begin
      shift = ZR_TAP_FRAC - BW;
      value = spike;
      if (spike >= (1 << (ZR_TAP_W - 1))) begin
        value = spike - (1 << ZR_TAP_W);
      end
      if (shift > 0) begin
        value = (value + (1 << (shift - 1)) - ((value < 0) ? 1 : 0)) >>> shift;
      end
      if (value > TAP_MAX) begin
        value = TAP_MAX;
      end else if (value < TAP_MIN) begin
        value = TAP_MIN;
      end
      spike_value = (SPIKE != 0) ? value : 0;
    end
  endfunction

  localparam integer RST_RE = spike_value(ZR_RST_SPIKE);
  localparam [TAP_W-1:0] RST_TAP_RE = RST_RE[TAP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [ZR_UPD_LANES*ZR_ERR_W-1:0] err_re;
  input wire [ZR_UPD_LANES*ZR_ERR_W-1:0] err_im;
  input wire [ZR_UPD_LANES*ZR_SMP_W-1:0] smp_re;
  input wire [ZR_UPD_LANES*ZR_SMP_W-1:0] smp_im;
  input wire [ZR_UPD_LANES-1:0] sum_a_en;
  input wire [ZR_UPD_LANES-1:0] sum_b_en;
  input wire [SHIFT_W-1:0] shift_a;
  input wire [SHIFT_W-1:0] shift_b;
  input wire [ZR_LEAK_W-1:0] leak;
  input wire upd_en;
  input wire load_en;
  // Load values are sign-extended and always fit the stored width.
  // verilator lint_off UNUSEDSIGNAL
  input wire [ZR_TAP_W-1:0] load_re;
  input wire [ZR_TAP_W-1:0] load_im;
  // verilator lint_on UNUSEDSIGNAL
  output wire [ZR_TAP_W-1:0] tap_re;
  output wire [ZR_TAP_W-1:0] tap_im;
  output reg [1:0] sat;

  // Copy the inputs into registers of this tap
  // Synthesis must keep every tap's copy. Merged copies would drive the
  // multipliers of a whole filter from one net, which does not fit in a cycle.
  reg [ZR_UPD_LANES*ZR_ERR_W-1:0] s1_err_re;
  reg [ZR_UPD_LANES*ZR_ERR_W-1:0] s1_err_im;
  reg [ZR_UPD_LANES*ZR_SMP_W-1:0] s1_smp_re;
  reg [ZR_UPD_LANES*ZR_SMP_W-1:0] s1_smp_im;
  reg [ZR_UPD_LANES-1:0] s1_a_en;
  reg [ZR_UPD_LANES-1:0] s1_b_en;
  reg [SHIFT_W-1:0] s2_shift_a;
  reg [SHIFT_W-1:0] s2_shift_b;
  reg [ZR_LEAK_W-1:0] s3_leak;

  (* keep *)
  always @(posedge clk) begin
    s1_err_re  <= err_re;
    s1_err_im  <= err_im;
    s1_smp_re  <= smp_re;
    s1_smp_im  <= smp_im;
    s1_a_en    <= sum_a_en;
    s1_b_en    <= sum_b_en;
    s2_shift_a <= shift_a;
    s2_shift_b <= shift_b;
    s3_leak    <= leak;
  end

  // Form the slot terms e conj(r)
  reg [ZR_UPD_LANES*TERM_W-1:0] term_re;
  reg [ZR_UPD_LANES*TERM_W-1:0] term_im;
  reg signed [ZR_ERR_W-1:0] ei;
  reg signed [ZR_ERR_W-1:0] eq;
  reg signed [ZR_SMP_W-1:0] ri;
  reg signed [ZR_SMP_W-1:0] rq;
  reg signed [TERM_W-1:0] prod_re;
  reg signed [TERM_W-1:0] prod_im;
  reg [ZR_UPD_LANES*TERM_W-1:0] s2_term_re;
  reg [ZR_UPD_LANES*TERM_W-1:0] s2_term_im;
  reg [ZR_UPD_LANES-1:0] s2_a_en;
  reg [ZR_UPD_LANES-1:0] s2_b_en;
  reg [SHIFT_W-1:0] s3_shift_a;
  reg [SHIFT_W-1:0] s3_shift_b;
  reg [ZR_LEAK_W-1:0] s4_leak;


  always @* begin : product_comb
    integer i;
    for (i = 0; i < ZR_UPD_LANES; i = i + 1) begin
      ei = s1_err_re[ZR_ERR_W*i+:ZR_ERR_W];
      eq = s1_err_im[ZR_ERR_W*i+:ZR_ERR_W];
      ri = s1_smp_re[ZR_SMP_W*i+:ZR_SMP_W];
      rq = s1_smp_im[ZR_SMP_W*i+:ZR_SMP_W];
      prod_re = ei * ri + eq * rq;
      prod_im = eq * ri - ei * rq;
      term_re[TERM_W*i+:TERM_W] = prod_re;
      term_im[TERM_W*i+:TERM_W] = prod_im;
    end
  end

  always @(posedge clk) begin
    s2_term_re <= term_re;
    s2_term_im <= term_im;
    s2_a_en    <= s1_a_en;
    s2_b_en    <= s1_b_en;
    s3_shift_a <= s2_shift_a;
    s3_shift_b <= s2_shift_b;
    s4_leak    <= s3_leak;
  end

  // Sum the slot terms of each setting copy exactly
  reg signed [SUM_W-1:0] sum_a_re;
  reg signed [SUM_W-1:0] sum_a_im;
  reg signed [SUM_W-1:0] sum_b_re;
  reg signed [SUM_W-1:0] sum_b_im;
  reg signed [SUM_W-1:0] slot_re;
  reg signed [SUM_W-1:0] slot_im;
  reg signed [SUM_W-1:0] s3_a_re;
  reg signed [SUM_W-1:0] s3_a_im;
  reg signed [SUM_W-1:0] s3_b_re;
  reg signed [SUM_W-1:0] s3_b_im;

  always @* begin : slot_sum_comb
    integer i;
    sum_a_re = {SUM_W{1'b0}};
    sum_a_im = {SUM_W{1'b0}};
    sum_b_re = {SUM_W{1'b0}};
    sum_b_im = {SUM_W{1'b0}};
    for (i = 0; i < ZR_UPD_LANES; i = i + 1) begin
      slot_re  = {{(SUM_W - TERM_W) {s2_term_re[TERM_W*i+TERM_W-1]}}, s2_term_re[TERM_W*i+:TERM_W]};
      slot_im  = {{(SUM_W - TERM_W) {s2_term_im[TERM_W*i+TERM_W-1]}}, s2_term_im[TERM_W*i+:TERM_W]};
      sum_a_re = sum_a_re + (slot_re & {SUM_W{s2_a_en[i]}});
      sum_a_im = sum_a_im + (slot_im & {SUM_W{s2_a_en[i]}});
      sum_b_re = sum_b_re + (slot_re & {SUM_W{s2_b_en[i]}});
      sum_b_im = sum_b_im + (slot_im & {SUM_W{s2_b_en[i]}});
    end
  end

  always @(posedge clk) begin
    s3_a_re <= sum_a_re;
    s3_a_im <= sum_a_im;
    s3_b_re <= sum_b_re;
    s3_b_im <= sum_b_im;
  end

  // Scale, add and round to Q0.15
  // The rounding half is a third operand of the scaled add, so that the
  // stage holds one carry-propagate adder.
  // verilator lint_off UNUSEDSIGNAL
  wire signed [ACC_W-1:0] acc_re = ({{(ACC_W - SUM_W) {s3_a_re[SUM_W-1]}}, s3_a_re} <<< s3_shift_a)
      + ({{(ACC_W - SUM_W) {s3_b_re[SUM_W-1]}}, s3_b_re} <<< s3_shift_b) + ROUND_HALF;
  wire signed [ACC_W-1:0] acc_im = ({{(ACC_W - SUM_W) {s3_a_im[SUM_W-1]}}, s3_a_im} <<< s3_shift_a)
      + ({{(ACC_W - SUM_W) {s3_b_im[SUM_W-1]}}, s3_b_im} <<< s3_shift_b) + ROUND_HALF;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [DELTA_W-1:0] delta_re = acc_re[ACC_W-1:DELTA_SHIFT];
  wire signed [DELTA_W-1:0] delta_im = acc_im[ACC_W-1:DELTA_SHIFT];
  wire delta_re_hi = delta_re > DELTA_MAX;
  wire delta_re_lo = delta_re < DELTA_MIN;
  wire delta_im_hi = delta_im > DELTA_MAX;
  wire delta_im_lo = delta_im < DELTA_MIN;

  reg signed [ZR_TAP_W-1:0] s4_delta_re;
  reg signed [ZR_TAP_W-1:0] s4_delta_im;
  reg [1:0] s4_delta_sat;

  always @(posedge clk) begin
    s4_delta_re <= delta_re_hi ? DELTA_MAX[ZR_TAP_W-1:0] :
        delta_re_lo ? DELTA_MIN[ZR_TAP_W-1:0] : delta_re[ZR_TAP_W-1:0];
    s4_delta_im <= delta_im_hi ? DELTA_MAX[ZR_TAP_W-1:0] :
        delta_im_lo ? DELTA_MIN[ZR_TAP_W-1:0] : delta_im[ZR_TAP_W-1:0];
    s4_delta_sat <= {delta_im_hi | delta_im_lo, delta_re_hi | delta_re_lo};
  end

  // Round to the tap LSB and take off the leakage
  reg signed [TAP_W-1:0] h_re;
  reg signed [TAP_W-1:0] h_im;
  wire signed [ZR_TAP_W-1:0] dq_re;
  wire signed [ZR_TAP_W-1:0] dq_im;
  wire signed [TAP_W-1:0] leak_re_raw;
  wire signed [TAP_W-1:0] leak_im_raw;

  zr_upd_rsym #(
      .VALUE_W(ZR_TAP_W),
      .SHIFT_W(ZR_LEAK_W)
  ) u_dq_re (
      .value (s4_delta_re),
      .shift (DQ_SHIFT),
      .result(dq_re)
  );

  zr_upd_rsym #(
      .VALUE_W(ZR_TAP_W),
      .SHIFT_W(ZR_LEAK_W)
  ) u_dq_im (
      .value (s4_delta_im),
      .shift (DQ_SHIFT),
      .result(dq_im)
  );

  zr_upd_rsym #(
      .VALUE_W(TAP_W),
      .SHIFT_W(ZR_LEAK_W)
  ) u_leak_re (
      .value (h_re),
      .shift (s4_leak),
      .result(leak_re_raw)
  );

  zr_upd_rsym #(
      .VALUE_W(TAP_W),
      .SHIFT_W(ZR_LEAK_W)
  ) u_leak_im (
      .value (h_im),
      .shift (s4_leak),
      .result(leak_im_raw)
  );

  // A leak shift of zero turns leakage off
  wire leak_on = s4_leak != {ZR_LEAK_W{1'b0}};
  wire signed [NEXT_W-1:0] next_re = {{(NEXT_W - TAP_W) {h_re[TAP_W-1]}}, h_re}
      + {{(NEXT_W - ZR_TAP_W) {dq_re[ZR_TAP_W-1]}}, dq_re}
      - ({{(NEXT_W - TAP_W) {leak_re_raw[TAP_W-1]}}, leak_re_raw} & {NEXT_W{leak_on}});
  wire signed [NEXT_W-1:0] next_im = {{(NEXT_W - TAP_W) {h_im[TAP_W-1]}}, h_im}
      + {{(NEXT_W - ZR_TAP_W) {dq_im[ZR_TAP_W-1]}}, dq_im}
      - ({{(NEXT_W - TAP_W) {leak_im_raw[TAP_W-1]}}, leak_im_raw} & {NEXT_W{leak_on}});
  wire next_re_hi = next_re > NEXT_MAX;
  wire next_re_lo = next_re < NEXT_MIN;
  wire next_im_hi = next_im > NEXT_MAX;
  wire next_im_lo = next_im < NEXT_MIN;
  wire [TAP_W-1:0] sat_re = next_re_hi ? NEXT_MAX[TAP_W-1:0] :
      next_re_lo ? NEXT_MIN[TAP_W-1:0] : next_re[TAP_W-1:0];
  wire [TAP_W-1:0] sat_im = next_im_hi ? NEXT_MAX[TAP_W-1:0] :
      next_im_lo ? NEXT_MIN[TAP_W-1:0] : next_im[TAP_W-1:0];
  wire [1:0] upd_sat = {next_im_hi | next_im_lo, next_re_hi | next_re_lo} | s4_delta_sat;

  // Write the tap register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_re <= RST_TAP_RE;
      h_im <= {TAP_W{1'b0}};
      sat  <= 2'b00;
    end else if (load_en) begin
      h_re <= load_re[TAP_W-1:0];
      h_im <= load_im[TAP_W-1:0];
      sat  <= 2'b00;
    end else if (upd_en) begin
      h_re <= sat_re;
      h_im <= sat_im;
      sat  <= upd_sat;
    end else begin
      sat <= 2'b00;
    end
  end

  assign tap_re = {{(ZR_TAP_W - TAP_W) {h_re[TAP_W-1]}}, h_re};
  assign tap_im = {{(ZR_TAP_W - TAP_W) {h_im[TAP_W-1]}}, h_im};

endmodule
