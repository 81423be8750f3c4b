// Y filter reinit from the X filters

module zr_upd_reinit (
    clk,
    rst_n,
    x_taps,
    req,
    cancel_next,
    busy,
    write,
    y_taps,
    sat_cnt
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"
  `include "zr_reinit.vh"

  localparam integer SUM_W = 21;
  localparam integer LEN_W = 5;
  localparam integer NRM_W = 16;
  localparam integer NRM_ONE = 14;
  localparam integer WIDE_W = 34;
  localparam integer DIV_W = 16;
  localparam integer RECIP_POW = 29;

  localparam [STEP_W-1:0] S_ONE = 1;
  localparam [STEP_W-1:0] S_SUM_END = STEP_SUM_END[STEP_W-1:0];
  localparam [STEP_W-1:0] S_LEN = STEP_LEN[STEP_W-1:0];
  localparam [STEP_W-1:0] S_NRM = STEP_NRM[STEP_W-1:0];
  localparam [STEP_W-1:0] S_PROD = STEP_PROD[STEP_W-1:0];
  localparam [STEP_W-1:0] S_NU = STEP_NU[STEP_W-1:0];
  localparam [STEP_W-1:0] S_SHIFT = STEP_SHIFT[STEP_W-1:0];
  localparam [STEP_W-1:0] S_DIV = STEP_DIV[STEP_W-1:0];
  localparam [STEP_W-1:0] S_RECIP = STEP_RECIP[STEP_W-1:0];
  localparam [STEP_W-1:0] S_CPROD = STEP_CPROD[STEP_W-1:0];
  localparam [STEP_W-1:0] S_COEF = STEP_COEF[STEP_W-1:0];
  localparam [STEP_W-1:0] S_TAP = STEP_TAP[STEP_W-1:0];
  localparam [STEP_W-1:0] S_OUT = STEP_OUT[STEP_W-1:0];
  localparam [STEP_W-1:0] S_WRITE = STEP_WRITE[STEP_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [2*SLICE_W-1:0] x_taps;
  input wire req;
  input wire cancel_next;
  output reg busy;
  output reg write;
  output wire [2*SLICE_W-1:0] y_taps;
  output wire [CNT_W-1:0] sat_cnt;

  // Bits needed by a signed value, sign bit excluded
  function automatic [LEN_W-1:0] bit_len;
    input [SUM_W-1:0] value;
    integer bit_no;
    begin
      bit_len = {LEN_W{1'b0}};
      for (bit_no = 0; bit_no < SUM_W; bit_no = bit_no + 1) begin
        if (value[bit_no]) begin
          bit_len = bit_no[LEN_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  // Scale a DC gain part so that the largest part lands near 2^14
  // verilator lint_off UNUSEDSIGNAL
  function automatic [NRM_W-1:0] scale_gain;
    input [SUM_W-1:0] value;
    input [LEN_W-1:0] len;
    reg signed [SUM_W:0] wide;
    reg signed [SUM_W:0] half;
    reg signed [SUM_W:0] shifted;
    reg [LEN_W-1:0] amount;
    begin
      wide = {value[SUM_W-1], value};
      if (len <= NRM_ONE[LEN_W-1:0]) begin
        amount  = NRM_ONE[LEN_W-1:0] - len;
        half    = {(SUM_W + 1) {1'b0}};
        shifted = wide <<< amount;
      end else begin
        amount  = len - NRM_ONE[LEN_W-1:0];
        half    = {{SUM_W{1'b0}}, 1'b1} <<< (amount - 1'b1);
        shifted = (wide + half) >>> amount;
      end
      scale_gain = shifted[NRM_W-1:0];
    end
  endfunction

  // Round half up after a left shift by t
  function automatic [NRM_W-1:0] scale_ratio;
    input [PROD_W-1:0] value;
    input [1:0] shift;
    reg signed [WIDE_W-1:0] wide;
    reg signed [WIDE_W-1:0] rounded;
    begin
      wide = {{(WIDE_W - PROD_W) {value[PROD_W-1]}}, value} <<< shift;
      rounded = (wide + (1 <<< 15)) >>> 16;
      scale_ratio = rounded[NRM_W-1:0];
    end
  endfunction

  // Round a coefficient product half up to Q1.14
  function automatic [CF_W-1:0] coef_round;
    input [PROD_W-1:0] value;
    reg signed [PROD_W-1:0] rounded;
    begin
      rounded = ($signed(value) + (1 <<< (CF_FRAC - 1))) >>> CF_FRAC;
      coef_round = rounded[CF_W-1:0];
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Control
  reg [STEP_W-1:0] step;
  reg empty;
  reg cancel;

  wire accept = req & !busy & !cancel;
  wire last = busy & (step == S_WRITE);
  wire in_sum = busy & (step <= S_SUM_END);
  wire in_tap = busy & (step >= S_TAP) & (step < S_TAP + ZR_NTAPS[STEP_W-1:0]);
  wire in_out = busy & (step >= S_OUT) & (step < S_WRITE);
  wire rotate = in_sum | in_tap;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= {STEP_W{1'b0}};
    end else if (accept) begin
      busy <= 1'b1;
      step <= S_ONE;
    end else if (busy & (cancel | last)) begin
      busy <= 1'b0;
      step <= {STEP_W{1'b0}};
    end else if (busy) begin
      step <= step + 1'b1;
    end
  end

  // Snapshot of the X taps on the Q0.15 grid, rotated one tap per step
  reg signed [ZR_TAP_W-1:0] xx_re[0:ZR_NTAPS-1];
  reg signed [ZR_TAP_W-1:0] xx_im[0:ZR_NTAPS-1];
  reg signed [ZR_TAP_W-1:0] xy_re[0:ZR_NTAPS-1];
  reg signed [ZR_TAP_W-1:0] xy_im[0:ZR_NTAPS-1];

  genvar tap;

  generate
    for (tap = 0; tap < ZR_NTAPS; tap = tap + 1) begin : g_snap
      localparam integer NEXT = (tap + 1) % ZR_NTAPS;
      localparam integer COEF_XX = ZR_NTAPS * ZR_FILT_XX + tap;
      localparam integer COEF_XY = ZR_NTAPS * ZR_FILT_XY + tap;
      localparam integer SHIFT_XX = ZR_TAP_FRAC - {28'd0, ZR_TAP_BW[4*COEF_XX+:4]};
      localparam integer SHIFT_XY = ZR_TAP_FRAC - {28'd0, ZR_TAP_BW[4*COEF_XY+:4]};

      wire [ZR_TAP_W-1:0] load_xx_re = x_taps[ZR_COEF_W*COEF_XX+:ZR_TAP_W] << SHIFT_XX;
      wire [ZR_TAP_W-1:0] load_xx_im = x_taps[ZR_COEF_W*COEF_XX+ZR_TAP_W+:ZR_TAP_W] << SHIFT_XX;
      wire [ZR_TAP_W-1:0] load_xy_re = x_taps[ZR_COEF_W*COEF_XY+:ZR_TAP_W] << SHIFT_XY;
      wire [ZR_TAP_W-1:0] load_xy_im = x_taps[ZR_COEF_W*COEF_XY+ZR_TAP_W+:ZR_TAP_W] << SHIFT_XY;

      always @(posedge clk) begin
        if (accept) begin
          xx_re[tap] <= load_xx_re;
          xx_im[tap] <= load_xx_im;
          xy_re[tap] <= load_xy_re;
          xy_im[tap] <= load_xy_im;
        end else if (rotate) begin
          xx_re[tap] <= xx_re[NEXT];
          xx_im[tap] <= xx_im[NEXT];
          xy_re[tap] <= xy_re[NEXT];
          xy_im[tap] <= xy_im[NEXT];
        end
      end
    end
  endgenerate

  // Sum the X taps into their DC gains
  reg signed [SUM_W-1:0] gain_a_re;
  reg signed [SUM_W-1:0] gain_a_im;
  reg signed [SUM_W-1:0] gain_b_re;
  reg signed [SUM_W-1:0] gain_b_im;

  always @(posedge clk) begin
    if (accept) begin
      gain_a_re <= {SUM_W{1'b0}};
      gain_a_im <= {SUM_W{1'b0}};
      gain_b_re <= {SUM_W{1'b0}};
      gain_b_im <= {SUM_W{1'b0}};
    end else if (in_sum) begin
      gain_a_re <= gain_a_re + {{(SUM_W - ZR_TAP_W) {xx_re[0][ZR_TAP_W-1]}}, xx_re[0]};
      gain_a_im <= gain_a_im + {{(SUM_W - ZR_TAP_W) {xx_im[0][ZR_TAP_W-1]}}, xx_im[0]};
      gain_b_re <= gain_b_re + {{(SUM_W - ZR_TAP_W) {xy_re[0][ZR_TAP_W-1]}}, xy_re[0]};
      gain_b_im <= gain_b_im + {{(SUM_W - ZR_TAP_W) {xy_im[0][ZR_TAP_W-1]}}, xy_im[0]};
    end
  end

  // Find the common scale of the gains
  wire [SUM_W-1:0] mag_or = (gain_a_re ^ {SUM_W{gain_a_re[SUM_W-1]}})
      | (gain_a_im ^ {SUM_W{gain_a_im[SUM_W-1]}})
      | (gain_b_re ^ {SUM_W{gain_b_re[SUM_W-1]}})
      | (gain_b_im ^ {SUM_W{gain_b_im[SUM_W-1]}});
  wire gains_zero = (gain_a_re == {SUM_W{1'b0}}) & (gain_a_im == {SUM_W{1'b0}})
      & (gain_b_re == {SUM_W{1'b0}}) & (gain_b_im == {SUM_W{1'b0}});

  reg [LEN_W-1:0] gain_len;

  always @(posedge clk) begin
    if (busy & (step == S_LEN)) begin
      gain_len <= bit_len(mag_or);
    end
  end

  wire empty_next = (busy & (step == S_LEN)) ? gains_zero : empty;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty <= 1'b0;
    end else begin
      empty <= empty_next;
    end
  end

  // Register the cancel and the write a cycle ahead. The parent decodes the
  // tap event one beat early, so both flops hold exactly the terms of the
  // cycle they act in and no path from the parent crosses the engine.
  wire last_next = busy & !cancel & (step == S_WRITE - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancel <= 1'b0;
      write  <= 1'b0;
    end else begin
      cancel <= cancel_next;
      write  <= last_next & !cancel_next & !empty_next;
    end
  end

  // Scale the gains to p and q
  reg signed [NRM_W-1:0] p_re;
  reg signed [NRM_W-1:0] p_im;
  reg signed [NRM_W-1:0] q_re;
  reg signed [NRM_W-1:0] q_im;

  always @(posedge clk) begin
    if (busy & (step == S_NRM)) begin
      p_re <= scale_gain(gain_a_re, gain_len);
      p_im <= scale_gain(gain_a_im, gain_len);
      q_re <= scale_gain(gain_b_re, gain_len);
      q_im <= scale_gain(gain_b_im, gain_len);
    end
  end

  // Multiply the scaled gains
  reg signed [PROD_W-1:0] p_rr;
  reg signed [PROD_W-1:0] p_ii;
  reg signed [PROD_W-1:0] p_ri;
  reg signed [PROD_W-1:0] q_rr;
  reg signed [PROD_W-1:0] q_ii;
  reg signed [PROD_W-1:0] q_ri;
  reg signed [PROD_W-1:0] pq_rr;
  reg signed [PROD_W-1:0] pq_ii;
  reg signed [PROD_W-1:0] pq_ri;
  reg signed [PROD_W-1:0] pq_ir;

  always @(posedge clk) begin
    if (busy & (step == S_PROD)) begin
      p_rr  <= p_re * p_re;
      p_ii  <= p_im * p_im;
      p_ri  <= p_re * p_im;
      q_rr  <= q_re * q_re;
      q_ii  <= q_im * q_im;
      q_ri  <= q_re * q_im;
      pq_rr <= p_re * q_re;
      pq_ii <= p_im * q_im;
      pq_ri <= p_re * q_im;
      pq_ir <= p_im * q_re;
    end
  end

  // Form N and the numerators conj(p)^2, conj(p) conj(q), conj(q)^2
  reg [PROD_W-1:0] norm;
  reg signed [PROD_W-1:0] ua_re;
  reg signed [PROD_W-1:0] ua_im;
  reg signed [PROD_W-1:0] ub_re;
  reg signed [PROD_W-1:0] ub_im;
  reg signed [PROD_W-1:0] ud_re;
  reg signed [PROD_W-1:0] ud_im;

  always @(posedge clk) begin
    if (busy & (step == S_NU)) begin
      norm  <= p_rr + p_ii + q_rr + q_ii;
      ua_re <= p_rr - p_ii;
      ua_im <= -(p_ri <<< 1);
      ub_re <= pq_rr - pq_ii;
      ub_im <= -pq_ri - pq_ir;
      ud_re <= q_rr - q_ii;
      ud_im <= -(q_ri <<< 1);
    end
  end

  // Shift N up to at least 2^29
  reg [1:0] norm_shift;

  always @(posedge clk) begin
    if (busy & (step == S_SHIFT)) begin
      norm_shift <= (norm[30] | norm[29]) ? 2'd0 : norm[28] ? 2'd1 : norm[27] ? 2'd2 : 2'd3;
    end
  end

  // Round the divisor and the numerators to 16 bits
  wire [PROD_W-1:0] norm_up = norm << norm_shift;
  // Only the rounded top bits are kept.
  // verilator lint_off UNUSEDSIGNAL
  wire [PROD_W-1:0] divisor_sum = norm_up + (32'd1 << 14);
  // verilator lint_on UNUSEDSIGNAL

  reg [DIV_W-1:0] divisor;
  reg signed [NRM_W-1:0] na_re;
  reg signed [NRM_W-1:0] na_im;
  reg signed [NRM_W-1:0] nb_re;
  reg signed [NRM_W-1:0] nb_im;
  reg signed [NRM_W-1:0] nd_re;
  reg signed [NRM_W-1:0] nd_im;

  always @(posedge clk) begin
    if (busy & (step == S_DIV)) begin
      divisor <= divisor_sum[15+:DIV_W];
      na_re   <= scale_ratio(ua_re, norm_shift);
      na_im   <= scale_ratio(ua_im, norm_shift);
      nb_re   <= scale_ratio(ub_re, norm_shift);
      nb_im   <= scale_ratio(ub_im, norm_shift);
      nd_re   <= scale_ratio(ud_re, norm_shift);
      nd_im   <= scale_ratio(ud_im, norm_shift);
    end
  end

  // Reciprocal R = floor(2^29 / D)
  wire [QUO_W-1:0] recip;

  // Busy and done are implied by the fixed schedule.
  // verilator lint_off PINCONNECTEMPTY
  zr_recip #(
      .DEN_W(DIV_W),
      .QUO_W(QUO_W),
      .POW  (RECIP_POW)
  ) u_recip (
      .clk  (clk),
      .rst_n(rst_n),
      .start(busy & (step == S_RECIP)),
      .den  (divisor),
      .busy (),
      .done (),
      .quo  (recip)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Scale the numerators by R
  wire signed [QUO_W:0] recip_s = {1'b0, recip};

  reg [PROD_W-1:0] ca_re_prod;
  reg [PROD_W-1:0] ca_im_prod;
  reg [PROD_W-1:0] cb_re_prod;
  reg [PROD_W-1:0] cb_im_prod;
  reg [PROD_W-1:0] cd_re_prod;
  reg [PROD_W-1:0] cd_im_prod;

  always @(posedge clk) begin
    if (busy & (step == S_CPROD)) begin
      ca_re_prod <= na_re * recip_s;
      ca_im_prod <= na_im * recip_s;
      cb_re_prod <= nb_re * recip_s;
      cb_im_prod <= nb_im * recip_s;
      cd_re_prod <= nd_re * recip_s;
      cd_im_prod <= nd_im * recip_s;
    end
  end

  // Round alpha, beta and delta to Q1.14
  reg signed [CF_W-1:0] alpha_re;
  reg signed [CF_W-1:0] alpha_im;
  reg signed [CF_W-1:0] beta_re;
  reg signed [CF_W-1:0] beta_im;
  reg signed [CF_W-1:0] delta_re;
  reg signed [CF_W-1:0] delta_im;

  always @(posedge clk) begin
    if (busy & (step == S_COEF)) begin
      alpha_re <= coef_round(ca_re_prod);
      alpha_im <= coef_round(ca_im_prod);
      beta_re  <= coef_round(cb_re_prod);
      beta_im  <= coef_round(cb_im_prod);
      delta_re <= coef_round(cd_re_prod);
      delta_im <= coef_round(cd_im_prod);
    end
  end

  // run the per-tap stages
  zr_upd_reinit_tap u_tap (
      .clk     (clk),
      .rst_n   (rst_n),
      .x_re    (xx_re[0]),
      .x_im    (xx_im[0]),
      .y_re    (xy_re[0]),
      .y_im    (xy_im[0]),
      .coef    ({delta_im, delta_re, beta_im, beta_re, alpha_im, alpha_re}),
      .step_lsb(step[IDX_W-1:0]),
      .out_en  (in_out),
      .clear   (accept),
      .y_taps  (y_taps),
      .sat_cnt (sat_cnt)
  );

endmodule
