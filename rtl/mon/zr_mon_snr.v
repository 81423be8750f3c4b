// Error power, SNR and LLR scale

module zr_mon_snr (
    clk,
    rst_n,
    cpr_xi,
    cpr_xq,
    cpr_yi,
    cpr_yq,
    cpr_sb,
    cpr_slip_cnt,
    lane_fmt,
    blk,
    eq_thr,
    slip_max,
    llr_gain,
    llr_gain_cmt,
    gain_load,
    lock_n,
    unlock_n,
    mon_llr_scale,
    mon_llr_scale_cmt,
    mon_snr_x,
    mon_snr_y,
    mon_err_pow_x,
    mon_err_pow_y,
    mon_sig_pow_x,
    mon_sig_pow_y,
    mon_blk_slips,
    mon_snr_seq,
    mon_snr_stb,
    mon_eq_lock,
    mon_car_lock
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer SYM_BUS_W = ZR_LANES * ZR_SMP_W;
  localparam integer POLS = 2;
  localparam integer DEC2_W = 19;
  localparam integer ERR2_W = 24;
  localparam integer TREE_LAT = 6;
  localparam integer PAIRS = ZR_LANES / 2;
  localparam integer SB_LAT = TREE_LAT + 2;
  localparam integer ESUM_W = ERR2_W + TREE_LAT;
  localparam integer DSUM_W = DEC2_W + TREE_LAT;
  localparam integer ACC_W = 48;
  localparam integer SLIP_W = 24;
  localparam integer SLIPS_OUT_W = 16;
  localparam integer POW_W = ZR_MON_POW_W;
  localparam integer SNR_W = ZR_MON_SNR_W;
  localparam integer SHIFT_W = 5;
  localparam integer RECIP_W = 16;
  localparam integer PROD_W = POW_W + RECIP_W;
  localparam integer HALF_W = 16;
  localparam integer KEEP_W = SNR_W + 1;
  localparam integer SCALE_PROD_W = ZR_MON_RATIO_W + SNR_W + 1;
  localparam integer SCALE_SHIFT = 15;

  input wire clk;
  input wire rst_n;
  input wire [SYM_BUS_W-1:0] cpr_xi;
  input wire [SYM_BUS_W-1:0] cpr_xq;
  input wire [SYM_BUS_W-1:0] cpr_yi;
  input wire [SYM_BUS_W-1:0] cpr_yq;
  input wire [ZR_SB_W-1:0] cpr_sb;
  input wire [7:0] cpr_slip_cnt;
  input wire [ZR_LANES-1:0] lane_fmt;
  input wire [ZR_MON_BLK_W-1:0] blk;
  input wire [ZR_MON_RATIO_W-1:0] eq_thr;
  input wire [ZR_MON_RATIO_W-1:0] slip_max;
  input wire [ZR_MON_RATIO_W-1:0] llr_gain;
  input wire [ZR_MON_RATIO_W-1:0] llr_gain_cmt;
  input wire gain_load;
  input wire [ZR_MON_CNT_W-1:0] lock_n;
  input wire [ZR_MON_CNT_W-1:0] unlock_n;
  output reg [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  output reg [ZR_LLR_SCALE_W-1:0] mon_llr_scale_cmt;
  output wire [SNR_W-1:0] mon_snr_x;
  output wire [SNR_W-1:0] mon_snr_y;
  output wire [POW_W-1:0] mon_err_pow_x;
  output wire [POW_W-1:0] mon_err_pow_y;
  output wire [POW_W-1:0] mon_sig_pow_x;
  output wire [POW_W-1:0] mon_sig_pow_y;
  output reg [SLIPS_OUT_W-1:0] mon_blk_slips;
  output reg [SNR_W-1:0] mon_snr_seq;
  output reg mon_snr_stb;
  output wire mon_eq_lock;
  output wire mon_car_lock;

  reg  [       SYM_BUS_W-1:0] in_data          [0:2*POLS-1];
  reg  [        ZR_LANES-1:0] in_fmt;
  wire [PAIRS*(ERR2_W+1)-1:0] err_terms        [  0:POLS-1];
  wire [PAIRS*(DEC2_W+1)-1:0] dec_terms        [  0:POLS-1];
  wire [          ESUM_W-1:0] err_beat         [  0:POLS-1];
  wire [          DSUM_W-1:0] dec_beat         [  0:POLS-1];

  // Sideband beside the tree
  reg  [          SB_LAT-1:0] vld_pipe_q;
  reg  [          SB_LAT-1:0] restart_pipe_q;
  reg  [                 7:0] slip_pipe_q      [0:SB_LAT-1];

  // Block stage
  wire                        block_vld;
  wire                        block_restart;
  wire                        first;
  wire                        last;
  wire [    ZR_MON_BLK_W-1:0] shift;
  reg  [           ACC_W-1:0] err_acc_q        [  0:POLS-1];
  reg  [           ACC_W-1:0] dec_acc_q        [  0:POLS-1];
  reg  [          SLIP_W-1:0] slip_acc_q;
  reg  [  ZR_MON_RATIO_W-1:0] block_eq_thr_q;
  reg  [  ZR_MON_RATIO_W-1:0] block_slip_max_q;
  wire [           ACC_W-1:0] err_next         [  0:POLS-1];
  wire [           ACC_W-1:0] dec_next         [  0:POLS-1];
  wire [          SLIP_W-1:0] slip_next;

  // Block totals
  reg                         done_q;
  reg  [           ACC_W-1:0] err_total_q      [  0:POLS-1];
  reg  [           ACC_W-1:0] dec_total_q      [  0:POLS-1];
  reg  [          SLIP_W-1:0] slip_total_q;
  reg  [    ZR_MON_BLK_W-1:0] shift_q;
  reg  [  ZR_MON_RATIO_W-1:0] eq_thr_q;
  reg  [  ZR_MON_RATIO_W-1:0] slip_max_q;

  // Means, normalization and the reciprocal
  reg                         mean_q;
  reg                         pow_q;
  reg  [           POW_W-1:0] err_pow_q        [  0:POLS-1];
  reg  [           POW_W-1:0] sig_pow_q        [  0:POLS-1];
  reg                         norm_q;
  reg  [           POW_W-1:0] err_norm_q       [  0:POLS-1];
  reg  [         SHIFT_W-1:0] zeros_q          [  0:POLS-1];
  reg                         err_zero_q       [  0:POLS-1];
  wire                        recip_done       [  0:POLS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        recip_busy       [  0:POLS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         RECIP_W-1:0] recip_quo        [  0:POLS-1];

  // Product, shift and rounding
  reg                         part_q;
  reg  [           POW_W-1:0] part_lo_q        [  0:POLS-1];
  reg  [           POW_W-1:0] part_hi_q        [  0:POLS-1];
  reg                         prod_q;
  reg  [          PROD_W-1:0] product_q        [  0:POLS-1];
  reg                         keep_q;
  reg  [          KEEP_W-1:0] keep_value_q     [  0:POLS-1];
  reg                         keep_over_q      [  0:POLS-1];
  reg  [           SNR_W-1:0] snr_q            [  0:POLS-1];
  wire [          PROD_W-1:0] kept             [  0:POLS-1];

  // LLR scale
  wire [             SNR_W:0] snr_sum;
  wire [  ZR_LLR_SCALE_W-1:0] scale_active;
  wire [  ZR_LLR_SCALE_W-1:0] scale_cmt;
  reg                         estimated_q;
  reg  [  ZR_MON_RATIO_W-1:0] gain_cmt_q;

  // Lock evaluation
  wire                        eq_good;
  wire                        car_good;

  genvar gp;
  genvar gj;

  // Register the beat and its slicer formats
  always @(posedge clk) begin
    in_data[0] <= cpr_xi;
    in_data[1] <= cpr_xq;
    in_data[2] <= cpr_yi;
    in_data[3] <= cpr_yq;
    in_fmt     <= lane_fmt;
  end

  // Form the error and decision energies of each pair of lanes
  generate
    for (gp = 0; gp < POLS; gp = gp + 1) begin : g_pol
      for (gj = 0; gj < PAIRS; gj = gj + 1) begin : g_pair
        zr_mon_snr_pair u_pair (
            .clk      (clk),
            .pair_fmt (in_fmt[2*gj+:2]),
            .pair_i   (in_data[2*gp][2*gj*ZR_SMP_W+:2*ZR_SMP_W]),
            .pair_q   (in_data[2*gp+1][2*gj*ZR_SMP_W+:2*ZR_SMP_W]),
            .pair_err2(err_terms[gp][gj*(ERR2_W+1)+:ERR2_W+1]),
            .pair_dec2(dec_terms[gp][gj*(DEC2_W+1)+:DEC2_W+1])
        );
      end

      // sum the pairs of the beat
      zr_mon_tree #(
          .COUNT (PAIRS),
          .IN_W  (ERR2_W + 1),
          .LEVELS(TREE_LAT - 1),
          .SIGNED(0)
      ) u_err_tree (
          .clk  (clk),
          .terms(err_terms[gp]),
          .sum  (err_beat[gp])
      );

      zr_mon_tree #(
          .COUNT (PAIRS),
          .IN_W  (DEC2_W + 1),
          .LEVELS(TREE_LAT - 1),
          .SIGNED(0)
      ) u_dec_tree (
          .clk  (clk),
          .terms(dec_terms[gp]),
          .sum  (dec_beat[gp])
      );

      assign err_next[gp] = (first ? {ACC_W{1'b0}} : err_acc_q[gp])
          + {{(ACC_W - ESUM_W) {1'b0}}, err_beat[gp]};
      assign dec_next[gp] = (first ? {ACC_W{1'b0}} : dec_acc_q[gp])
          + {{(ACC_W - DSUM_W) {1'b0}}, dec_beat[gp]};
    end
  endgenerate

  // Delay the sideband to the block stage
  always @(posedge clk or negedge rst_n) begin : vld_pipe_seq
    integer s;
    if (!rst_n) begin
      vld_pipe_q     <= {SB_LAT{1'b0}};
      restart_pipe_q <= {SB_LAT{1'b0}};
      for (s = 0; s < SB_LAT; s = s + 1) begin
        slip_pipe_q[s] <= 8'd0;
      end
    end else begin
      vld_pipe_q     <= {vld_pipe_q[SB_LAT-2:0], cpr_sb[ZR_SB_VLD]};
      restart_pipe_q <= {restart_pipe_q[SB_LAT-2:0], cpr_sb[ZR_SB_VLD] && cpr_sb[ZR_SB_REACQ]};
      slip_pipe_q[0] <= cpr_sb[ZR_SB_VLD] ? cpr_slip_cnt : 8'd0;
      for (s = 1; s < SB_LAT; s = s + 1) begin
        slip_pipe_q[s] <= slip_pipe_q[s-1];
      end
    end
  end

  assign block_vld = vld_pipe_q[SB_LAT-1];
  assign block_restart = restart_pipe_q[SB_LAT-1];

  zr_mon_block u_block (
      .clk    (clk),
      .rst_n  (rst_n),
      .take   (block_vld),
      .restart(block_restart),
      .discard(1'b0),
      .blk    (blk),
      .first  (first),
      .last   (last),
      .shift  (shift)
  );

  assign slip_next = (first ? {SLIP_W{1'b0}} : slip_acc_q)
      + {{(SLIP_W - 8) {1'b0}}, slip_pipe_q[SB_LAT-1]};

  // Accumulate the block and keep its totals
  always @(posedge clk or negedge rst_n) begin : err_acc_seq
    integer s;
    if (!rst_n) begin
      for (s = 0; s < POLS; s = s + 1) begin
        err_acc_q[s]   <= {ACC_W{1'b0}};
        dec_acc_q[s]   <= {ACC_W{1'b0}};
        err_total_q[s] <= {ACC_W{1'b0}};
        dec_total_q[s] <= {ACC_W{1'b0}};
      end
      slip_acc_q       <= {SLIP_W{1'b0}};
      slip_total_q     <= {SLIP_W{1'b0}};
      block_eq_thr_q   <= ZR_RST_MON_EQ_THR[ZR_MON_RATIO_W-1:0];
      block_slip_max_q <= ZR_RST_MON_SLIP_MAX[ZR_MON_RATIO_W-1:0];
      done_q           <= 1'b0;
      shift_q          <= {ZR_MON_BLK_W{1'b0}};
      eq_thr_q         <= {ZR_MON_RATIO_W{1'b0}};
      slip_max_q       <= {ZR_MON_RATIO_W{1'b0}};
    end else begin
      done_q <= last;
      if (block_vld) begin
        for (s = 0; s < POLS; s = s + 1) begin
          err_acc_q[s] <= err_next[s];
          dec_acc_q[s] <= dec_next[s];
        end
        slip_acc_q <= slip_next;
        if (first) begin
          block_eq_thr_q   <= eq_thr;
          block_slip_max_q <= slip_max;
        end
      end
      if (last) begin
        for (s = 0; s < POLS; s = s + 1) begin
          err_total_q[s] <= err_next[s];
          dec_total_q[s] <= dec_next[s];
        end
        slip_total_q <= slip_next;
        shift_q      <= shift;
        eq_thr_q     <= block_eq_thr_q;
        slip_max_q   <= block_slip_max_q;
      end
    end
  end

  // Scale the totals to one beat
  always @(posedge clk or negedge rst_n) begin : mean_seq
    integer s;
    if (!rst_n) begin
      mean_q <= 1'b0;
      pow_q  <= 1'b0;
      for (s = 0; s < POLS; s = s + 1) begin
        err_pow_q[s] <= {POW_W{1'b0}};
        sig_pow_q[s] <= {POW_W{1'b0}};
      end
      mon_blk_slips <= {SLIPS_OUT_W{1'b0}};
    end else begin
      mean_q <= done_q && !block_restart;
      pow_q  <= done_q;
      if (done_q) begin
        for (s = 0; s < POLS; s = s + 1) begin
          err_pow_q[s] <= sat_pow(err_total_q[s] >> shift_q);
          sig_pow_q[s] <= sat_pow(dec_total_q[s] >> shift_q);
        end
        mon_blk_slips <= (slip_total_q[SLIP_W-1:SLIPS_OUT_W] != {(SLIP_W - SLIPS_OUT_W) {1'b0}})
            ? {SLIPS_OUT_W{1'b1}} : slip_total_q[SLIPS_OUT_W-1:0];
      end
    end
  end

  // Judge the block for equalizer and carrier lock
  assign eq_good = ({err_pow_q[0], 8'd0} < (sig_pow_q[0] * eq_thr_q))
      && ({err_pow_q[1], 8'd0} < (sig_pow_q[1] * eq_thr_q));
  assign car_good = (slip_total_q <= {{(SLIP_W - ZR_MON_RATIO_W) {1'b0}}, slip_max_q});

  zr_mon_lock u_eq_lock (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (block_restart),
      .eval    (mean_q),
      .good    (eq_good),
      .lock_n  (lock_n),
      .unlock_n(unlock_n),
      .lock    (mon_eq_lock)
  );

  zr_mon_lock u_car_lock (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (block_restart),
      .eval    (mean_q),
      .good    (car_good),
      .lock_n  (lock_n),
      .unlock_n(unlock_n),
      .lock    (mon_car_lock)
  );

  // Normalize the error power and start the reciprocals
  always @(posedge clk or negedge rst_n) begin : norm_seq
    integer s;
    if (!rst_n) begin
      norm_q <= 1'b0;
      for (s = 0; s < POLS; s = s + 1) begin
        err_norm_q[s] <= {POW_W{1'b0}};
        zeros_q[s]    <= {SHIFT_W{1'b0}};
        err_zero_q[s] <= 1'b0;
      end
    end else begin
      norm_q <= pow_q;
      if (pow_q) begin
        for (s = 0; s < POLS; s = s + 1) begin
          zeros_q[s]    <= lead_zeros(err_pow_q[s]);
          err_norm_q[s] <= err_pow_q[s] << lead_zeros(err_pow_q[s]);
          err_zero_q[s] <= (err_pow_q[s] == {POW_W{1'b0}});
        end
      end
    end
  end

  generate
    for (gp = 0; gp < POLS; gp = gp + 1) begin : g_recip
      zr_recip #(
          .DEN_W(POW_W),
          .QUO_W(RECIP_W),
          .POW  (47)
      ) u_recip (
          .clk  (clk),
          .rst_n(rst_n),
          .start(norm_q),
          .den  (err_norm_q[gp]),
          .busy (recip_busy[gp]),
          .done (recip_done[gp]),
          .quo  (recip_quo[gp])
      );
    end
  endgenerate

  // Keep one bit below the rounding point
  assign kept[0] = product_q[0] >> (6'd40 - {1'b0, zeros_q[0]});
  assign kept[1] = product_q[1] >> (6'd40 - {1'b0, zeros_q[1]});

  // Multiply the signal power by the reciprocal, shift and round
  always @(posedge clk or negedge rst_n) begin : snr_seq
    integer s;
    if (!rst_n) begin
      part_q      <= 1'b0;
      prod_q      <= 1'b0;
      keep_q      <= 1'b0;
      mon_snr_stb <= 1'b0;
      mon_snr_seq <= {SNR_W{1'b0}};
      for (s = 0; s < POLS; s = s + 1) begin
        part_lo_q[s]    <= {POW_W{1'b0}};
        part_hi_q[s]    <= {POW_W{1'b0}};
        product_q[s]    <= {PROD_W{1'b0}};
        keep_value_q[s] <= {KEEP_W{1'b0}};
        keep_over_q[s]  <= 1'b0;
        snr_q[s]        <= {SNR_W{1'b0}};
      end
    end else begin
      part_q      <= recip_done[0];
      prod_q      <= part_q;
      keep_q      <= prod_q;
      mon_snr_stb <= keep_q;
      for (s = 0; s < POLS; s = s + 1) begin
        if (recip_done[0]) begin
          part_lo_q[s] <= sig_pow_q[s][HALF_W-1:0] * recip_quo[s];
          part_hi_q[s] <= sig_pow_q[s][POW_W-1:HALF_W] * recip_quo[s];
        end
        if (part_q) begin
          product_q[s] <= {
            part_hi_q[s] + {{HALF_W{1'b0}}, part_lo_q[s][POW_W-1:HALF_W]}, part_lo_q[s][HALF_W-1:0]
          };
        end
        if (prod_q) begin
          keep_over_q[s]  <= (kept[s] >> KEEP_W) != {PROD_W{1'b0}};
          keep_value_q[s] <= keep_bits(kept[s]);
        end
        if (keep_q) begin
          if (err_zero_q[s] || keep_over_q[s] || (keep_value_q[s] == {KEEP_W{1'b1}})) begin
            snr_q[s] <= {SNR_W{1'b1}};
          end else begin
            snr_q[s] <= keep_snr(keep_value_q[s] + 1'b1);
          end
        end
      end
      if (keep_q) begin
        mon_snr_seq <= mon_snr_seq + 1'b1;
      end
    end
  end

  // Scale the last SNR by the active and by the committed gain
  assign snr_sum = {1'b0, snr_q[0]} + {1'b0, snr_q[1]};
  assign scale_active = llr_scale_of(llr_gain, snr_sum);
  assign scale_cmt = llr_scale_of(gain_cmt_q, snr_sum);

  // Load the scale of the gain active in the next cycle, so that a gain
  // committed on the beat in cpr_* reaches the following beats at once
  // Register the committed gain
  // The bank holds it from the arm of a commit to its completion, so the
  // register is never a cycle behind on a commit beat.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_cmt_q <= ZR_RST_MON_LLR_GAIN[ZR_MON_RATIO_W-1:0];
    end else begin
      gain_cmt_q <= llr_gain_cmt;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      estimated_q       <= 1'b0;
      mon_llr_scale     <= ZR_RST_LLR_SCALE[ZR_LLR_SCALE_W-1:0];
      mon_llr_scale_cmt <= ZR_RST_LLR_SCALE[ZR_LLR_SCALE_W-1:0];
    end else if (estimated_q || mon_snr_stb) begin
      estimated_q       <= 1'b1;
      mon_llr_scale     <= gain_load ? scale_cmt : scale_active;
      mon_llr_scale_cmt <= scale_cmt;
    end
  end

  assign mon_snr_x = snr_q[0];
  assign mon_snr_y = snr_q[1];
  assign mon_err_pow_x = err_pow_q[0];
  assign mon_err_pow_y = err_pow_q[1];
  assign mon_sig_pow_x = sig_pow_q[0];
  assign mon_sig_pow_y = sig_pow_q[1];

  // LLR scale of a gain, rounded and saturated
  function automatic [ZR_LLR_SCALE_W-1:0] llr_scale_of;
    input [ZR_MON_RATIO_W-1:0] gain;
    input [SNR_W:0] sum;
    reg [SCALE_PROD_W-1:0] product;
    reg [SCALE_PROD_W-1:0] shifted;
    begin
      product = gain * sum + (1 << (SCALE_SHIFT - 1));
      shifted = product >> SCALE_SHIFT;
      if ((shifted >> ZR_LLR_SCALE_W) != {SCALE_PROD_W{1'b0}}) begin
        llr_scale_of = {ZR_LLR_SCALE_W{1'b1}};
      end else begin
        llr_scale_of = shifted[ZR_LLR_SCALE_W-1:0];
      end
    end
  endfunction

  // Saturate a total to the power width
  function automatic [POW_W-1:0] sat_pow;
    input [ACC_W-1:0] value;
    begin
      if (value[ACC_W-1:POW_W] != {(ACC_W - POW_W) {1'b0}}) begin
        sat_pow = {POW_W{1'b1}};
      end else begin
        sat_pow = value[POW_W-1:0];
      end
    end
  endfunction

  // Count leading zeros of a nonzero power
  function automatic [SHIFT_W-1:0] lead_zeros;
    input [POW_W-1:0] value;
    integer b;
    begin
      lead_zeros = {SHIFT_W{1'b0}};
      for (b = 0; b < POW_W; b = b + 1) begin
        if (value[b]) begin
          lead_zeros = POW_W[SHIFT_W-1:0] - 1'b1 - b[SHIFT_W-1:0];
        end
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [KEEP_W-1:0] keep_bits;
    input [PROD_W-1:0] value;
    begin
      keep_bits = value[KEEP_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [SNR_W-1:0] keep_snr;
    input [KEEP_W-1:0] value;
    begin
      keep_snr = value[KEEP_W-1:1];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
