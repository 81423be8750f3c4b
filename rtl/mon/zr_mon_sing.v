// Polarization singularity detector

module zr_mon_sing (
    clk,
    rst_n,
    csr_sb,
    mimo_xi,
    mimo_xq,
    mimo_yi,
    mimo_yq,
    mimo_sb,
    blk,
    sing_en,
    sing_thr,
    sing_hold,
    mon_sing_req,
    mon_sing_hold
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer TERM_W = 2 * ZR_SMP_W + 1;
  localparam integer TREE_LAT = 6;
  localparam integer SB_LAT = TREE_LAT + 2;
  localparam integer BEAT_W = TERM_W + TREE_LAT;
  localparam integer ACC_W = 48;
  localparam integer NORM_W = 16;
  localparam integer CORR_W = NORM_W + 1;
  localparam integer SQ_W = 2 * CORR_W;
  localparam integer LHS_W = SQ_W + 1 + 8;
  localparam integer RHS_W = 2 * NORM_W + ZR_MON_RATIO_W;
  localparam integer SHIFT_W = 6;
  localparam integer TERMS = 4;
  localparam integer TERM_CR = 0;
  localparam integer TERM_CI = 1;
  localparam integer TERM_PX = 2;
  localparam integer TERM_PY = 3;
  // One cycle before zr_upd writes the event
  localparam integer EARLY_LAT = ZR_LAT_FE + ZR_LAT_TR + ZR_LAT_WIN - ZR_LAT_DIST - 2;

  input wire clk;
  input wire rst_n;
  input wire [ZR_SB_W-1:0] csr_sb;
  input wire [SYM_BUS_W-1:0] mimo_xi;
  input wire [SYM_BUS_W-1:0] mimo_xq;
  input wire [SYM_BUS_W-1:0] mimo_yi;
  input wire [SYM_BUS_W-1:0] mimo_yq;
  input wire [ZR_SB_W-1:0] mimo_sb;
  input wire [ZR_MON_BLK_W-1:0] blk;
  input wire sing_en;
  input wire [ZR_MON_RATIO_W-1:0] sing_thr;
  input wire [ZR_MON_BEATS_W-1:0] sing_hold;
  output reg mon_sing_req;
  output wire mon_sing_hold;

  wire        [ZR_LANES*TERM_W-1:0] terms          [0:TERMS-1];
  wire        [         BEAT_W-1:0] beat_sum       [0:TERMS-1];
  wire        [          ACC_W-1:0] beat_wide      [0:TERMS-1];

  // Sideband beside the tree
  reg         [         SB_LAT-1:0] vld_pipe_q;
  reg         [         SB_LAT-1:0] restart_pipe_q;
  wire                              block_vld;
  wire                              beat_restart;
  wire                              block_restart;

  // Restarts on the input sideband, as zr_upd writes them
  reg         [      EARLY_LAT-1:0] early_pipe_q;
  wire                              early_restart;

  // Hold-off and block stage
  reg         [ ZR_MON_BEATS_W-1:0] hold_q;
  wire                              take;
  wire                              singular;
  wire                              declare;
  wire                              discard;
  wire                              first;
  wire                              last;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [   ZR_MON_BLK_W-1:0] shift;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [          ACC_W-1:0] acc_q          [0:TERMS-1];
  wire        [          ACC_W-1:0] acc_next       [0:TERMS-1];
  reg                               block_en_q;
  reg         [ ZR_MON_RATIO_W-1:0] block_thr_q;

  // Evaluation pipeline
  reg                               done_q;
  reg         [          ACC_W-1:0] total_q        [0:TERMS-1];
  reg                               en_q;
  reg         [ ZR_MON_RATIO_W-1:0] thr_q;
  wire        [        SHIFT_W-1:0] norm_shift;
  reg                               norm_q;
  reg signed  [         CORR_W-1:0] cr_q;
  reg signed  [         CORR_W-1:0] ci_q;
  reg         [         NORM_W-1:0] px_q;
  reg         [         NORM_W-1:0] py_q;
  reg                               square_q;
  wire signed [           SQ_W-1:0] cr_sq;
  wire signed [           SQ_W-1:0] ci_sq;
  reg         [           SQ_W-1:0] cr_sq_q;
  reg         [           SQ_W-1:0] ci_sq_q;
  reg         [       2*NORM_W-1:0] pp_q;
  reg                               compare_q;
  reg         [          LHS_W-1:0] lhs_q;
  reg         [          RHS_W-1:0] rhs_q;

  integer                           s;
  genvar gt;
  genvar gj;

  // Form the correlation and powers of each lane
  generate
    for (gj = 0; gj < ZR_LANES; gj = gj + 1) begin : g_lane
      wire signed [TERM_W-1:0] cr;
      wire signed [TERM_W-1:0] ci;
      wire signed [TERM_W-1:0] px;
      wire signed [TERM_W-1:0] py;

      zr_mon_sing_lane u_lane (
          .clk    (clk),
          .lane_xi(mimo_xi[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_xq(mimo_xq[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_yi(mimo_yi[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_yq(mimo_yq[gj*ZR_SMP_W+:ZR_SMP_W]),
          .lane_cr(cr),
          .lane_ci(ci),
          .lane_px(px),
          .lane_py(py)
      );

      assign terms[TERM_CR][gj*TERM_W+:TERM_W] = cr;
      assign terms[TERM_CI][gj*TERM_W+:TERM_W] = ci;
      assign terms[TERM_PX][gj*TERM_W+:TERM_W] = px;
      assign terms[TERM_PY][gj*TERM_W+:TERM_W] = py;
    end

    // sum each term over the lanes of the beat
    for (gt = 0; gt < TERMS; gt = gt + 1) begin : g_term
      zr_mon_tree #(
          .COUNT (ZR_LANES),
          .IN_W  (TERM_W),
          .SIGNED(1)
      ) u_tree (
          .clk  (clk),
          .terms(terms[gt]),
          .sum  (beat_sum[gt])
      );

      assign beat_wide[gt] = {{(ACC_W - BEAT_W) {beat_sum[gt][BEAT_W-1]}}, beat_sum[gt]};
      assign acc_next[gt]  = (first ? {ACC_W{1'b0}} : acc_q[gt]) + beat_wide[gt];
    end
  endgenerate

  // Delay the sideband to the block stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_pipe_q     <= {SB_LAT{1'b0}};
      restart_pipe_q <= {SB_LAT{1'b0}};
    end else begin
      vld_pipe_q <= {vld_pipe_q[SB_LAT-2:0], mimo_sb[ZR_SB_VLD]};
      restart_pipe_q <= {
        restart_pipe_q[SB_LAT-2:0],
        mimo_sb[ZR_SB_VLD] && (mimo_sb[ZR_SB_REACQ] || (mimo_sb[ZR_SB_CMT] && mimo_sb[ZR_SB_PRE]))
      };
    end
  end

  assign block_vld = vld_pipe_q[SB_LAT-1];
  assign beat_restart = restart_pipe_q[SB_LAT-1];

  // Take each restart also from the input sideband, one cycle before zr_upd
  // writes it, because its beat reaches the block stage 14 cycles after the
  // write and a request must not follow from the taps it replaced
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_pipe_q <= {EARLY_LAT{1'b0}};
    end else begin
      early_pipe_q <= {
        early_pipe_q[EARLY_LAT-2:0],
        csr_sb[ZR_SB_VLD] && (csr_sb[ZR_SB_REACQ] || (csr_sb[ZR_SB_CMT] && csr_sb[ZR_SB_PRE]))
      };
    end
  end

  assign early_restart = early_pipe_q[EARLY_LAT-1];
  assign block_restart = beat_restart || early_restart;

  // Skip beats while the hold-off runs
  assign singular = (lhs_q > {{(LHS_W - RHS_W) {1'b0}}, rhs_q});
  assign declare = compare_q && en_q && singular && !block_restart;
  assign discard = block_restart || declare;
  assign take = block_vld && (hold_q == {ZR_MON_BEATS_W{1'b0}}) && !discard;

  zr_mon_block u_block (
      .clk    (clk),
      .rst_n  (rst_n),
      .take   (take),
      .restart(1'b0),
      .discard(discard),
      .blk    (blk),
      .first  (first),
      .last   (last),
      .shift  (shift)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= ZR_RST_MON_SING_HOLD[ZR_MON_BEATS_W-1:0];
    end else if (discard) begin
      hold_q <= sing_hold;
    end else if (block_vld && (hold_q != {ZR_MON_BEATS_W{1'b0}})) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign mon_sing_hold = (hold_q != {ZR_MON_BEATS_W{1'b0}});

  // Accumulate the block and keep its totals
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < TERMS; s = s + 1) begin
        acc_q[s]   <= {ACC_W{1'b0}};
        total_q[s] <= {ACC_W{1'b0}};
      end
      block_en_q  <= ZR_RST_MON_SING_EN[0];
      block_thr_q <= ZR_RST_MON_SING_THR[ZR_MON_RATIO_W-1:0];
      done_q      <= 1'b0;
      en_q        <= 1'b0;
      thr_q       <= {ZR_MON_RATIO_W{1'b0}};
    end else begin
      done_q <= last && !block_restart;
      if (take) begin
        for (s = 0; s < TERMS; s = s + 1) begin
          acc_q[s] <= acc_next[s];
        end
        if (first) begin
          block_en_q  <= sing_en;
          block_thr_q <= sing_thr;
        end
      end
      if (last) begin
        for (s = 0; s < TERMS; s = s + 1) begin
          total_q[s] <= acc_next[s];
        end
        en_q  <= block_en_q;
        thr_q <= block_thr_q;
      end
    end
  end

  // Normalize the totals to 16 bits
  assign norm_shift = bit_length(total_q[TERM_PX] | total_q[TERM_PY]);

  assign cr_sq = cr_q * cr_q;
  assign ci_sq = ci_q * ci_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_q    <= 1'b0;
      cr_q      <= {CORR_W{1'b0}};
      ci_q      <= {CORR_W{1'b0}};
      px_q      <= {NORM_W{1'b0}};
      py_q      <= {NORM_W{1'b0}};
      square_q  <= 1'b0;
      cr_sq_q   <= {SQ_W{1'b0}};
      ci_sq_q   <= {SQ_W{1'b0}};
      pp_q      <= {(2 * NORM_W) {1'b0}};
      compare_q <= 1'b0;
      lhs_q     <= {LHS_W{1'b0}};
      rhs_q     <= {RHS_W{1'b0}};
    end else begin
      norm_q    <= done_q && !block_restart;
      square_q  <= norm_q && !block_restart;
      compare_q <= square_q && !block_restart;
      if (done_q) begin
        cr_q <= corr_bits($signed(total_q[TERM_CR]) >>> norm_shift);
        ci_q <= corr_bits($signed(total_q[TERM_CI]) >>> norm_shift);
        px_q <= norm_bits(total_q[TERM_PX] >> norm_shift);
        py_q <= norm_bits(total_q[TERM_PY] >> norm_shift);
      end
      if (norm_q) begin
        cr_sq_q <= $unsigned(cr_sq);
        ci_sq_q <= $unsigned(ci_sq);
        pp_q    <= px_q * py_q;
      end
      if (square_q) begin
        lhs_q <= {({1'b0, cr_sq_q} + {1'b0, ci_sq_q}), 8'd0};
        rhs_q <= pp_q * thr_q;
      end
    end
  end

  // Request the reinit for one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_sing_req <= 1'b0;
    end else begin
      mon_sing_req <= declare;
    end
  end

  // Shift that leaves at most 16 significant bits
  function automatic [SHIFT_W-1:0] bit_length;
    input [ACC_W-1:0] value;
    integer b;
    begin
      bit_length = {SHIFT_W{1'b0}};
      for (b = NORM_W; b < ACC_W; b = b + 1) begin
        if (value[b]) begin
          bit_length = b[SHIFT_W-1:0] - NORM_W[SHIFT_W-1:0] + 1'b1;
        end
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [CORR_W-1:0] corr_bits;
    input [ACC_W-1:0] value;
    begin
      corr_bits = value[CORR_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [NORM_W-1:0] norm_bits;
    input [ACC_W-1:0] value;
    begin
      norm_bits = value[NORM_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
