// Monitor registers and event counters

module zr_csr_mon (
    clk,
    rst_n,
    addr,
    write_en,
    read_en,
    write_data,
    write_mask,
    csr_sb,
    dmap_sb,
    mon_hit,
    mon_shadow,
    mon_word,
    mon_int_set,
    mon_status,
    csr_mon_blk,
    csr_mon_los_en,
    csr_mon_sing_en,
    csr_mon_lock_n,
    csr_mon_unlock_n,
    csr_mon_los_lo,
    csr_mon_los_hi,
    csr_mon_los_on,
    csr_mon_los_off,
    csr_mon_eq_thr,
    csr_mon_slip_max,
    csr_mon_tr_thr,
    csr_mon_sing_thr,
    csr_mon_sing_hold,
    csr_mon_llr_gain,
    mon_llr_scale,
    mon_los,
    mon_sing_req,
    mon_snr_x,
    mon_snr_y,
    mon_err_pow_x,
    mon_err_pow_y,
    mon_sig_pow_x,
    mon_sig_pow_y,
    mon_tr_act,
    mon_blk_slips,
    mon_snr_seq,
    mon_eq_lock,
    mon_car_lock,
    mon_tim_lock,
    mon_sing_hold,
    mon_snr_stb
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer DATA_W = 32;
  localparam integer HALF_W = 32;
  localparam integer WORD_W = 10;
  localparam integer ACT_W = 16;
  localparam integer INT_MON_W = 6;
  localparam integer STATUS_MON_W = 5;
  localparam integer COUNTERS = 4;

  // Register word addresses
  localparam [WORD_W-1:0] REG_MON_CTRL = 10'h068;
  localparam [WORD_W-1:0] REG_MON_LOS_THR = 10'h069;
  localparam [WORD_W-1:0] REG_MON_LOS_BEATS = 10'h06A;
  localparam [WORD_W-1:0] REG_MON_LOCK = 10'h06B;
  localparam [WORD_W-1:0] REG_MON_SING = 10'h06C;
  localparam [WORD_W-1:0] REG_MON_LLR = 10'h06D;
  localparam [WORD_W-1:0] REG_MON_SNR_X = 10'h08C;
  localparam [WORD_W-1:0] REG_MON_SNR_Y = 10'h08D;
  localparam [WORD_W-1:0] REG_MON_ERR_POW_X = 10'h08E;
  localparam [WORD_W-1:0] REG_MON_ERR_POW_Y = 10'h08F;
  localparam [WORD_W-1:0] REG_MON_SIG_POW_X = 10'h090;
  localparam [WORD_W-1:0] REG_MON_SIG_POW_Y = 10'h091;
  localparam [WORD_W-1:0] REG_MON_LLR_SCALE = 10'h092;
  localparam [WORD_W-1:0] REG_MON_ACT = 10'h093;
  localparam [WORD_W-1:0] REG_MON_SNR_SEQ = 10'h094;
  localparam [WORD_W-1:0] REG_CNT_BASE = 10'h098;
  localparam [WORD_W-1:0] REG_CNT_LAST = 10'h09F;

  // Counter numbers
  localparam integer CNT_SYM = 0;
  localparam integer CNT_LOS = 1;
  localparam integer CNT_REACQ = 2;
  localparam integer CNT_SING = 3;

  // Field positions
  localparam integer CTRL_LOS_EN = 8;
  localparam integer CTRL_SING_EN = 9;
  localparam integer CTRL_LOCK_N_LSB = 16;
  localparam integer CTRL_UNLOCK_N_LSB = 20;
  localparam integer HIGH_LSB = 16;
  localparam integer LOCK_SLIP_LSB = 8;

  input wire clk;
  input wire rst_n;
  input wire [WORD_W-1:0] addr;
  input wire write_en;
  input wire read_en;
  input wire [DATA_W-1:0] write_data;
  input wire [DATA_W-1:0] write_mask;
  input wire [ZR_SB_W-1:0] csr_sb;
  input wire [ZR_SB_W-1:0] dmap_sb;
  output reg mon_hit;
  output reg mon_shadow;
  output reg [DATA_W-1:0] mon_word;
  output wire [INT_MON_W-1:0] mon_int_set;
  output wire [STATUS_MON_W-1:0] mon_status;
  output reg [ZR_MON_BLK_W-1:0] csr_mon_blk;
  output reg csr_mon_los_en;
  output reg csr_mon_sing_en;
  output reg [ZR_MON_CNT_W-1:0] csr_mon_lock_n;
  output reg [ZR_MON_CNT_W-1:0] csr_mon_unlock_n;
  output reg [ZR_MON_THR_W-1:0] csr_mon_los_lo;
  output reg [ZR_MON_THR_W-1:0] csr_mon_los_hi;
  output reg [ZR_MON_BEATS_W-1:0] csr_mon_los_on;
  output reg [ZR_MON_BEATS_W-1:0] csr_mon_los_off;
  output reg [ZR_MON_RATIO_W-1:0] csr_mon_eq_thr;
  output reg [ZR_MON_RATIO_W-1:0] csr_mon_slip_max;
  output reg [ZR_MON_THR_W-1:0] csr_mon_tr_thr;
  output reg [ZR_MON_RATIO_W-1:0] csr_mon_sing_thr;
  output reg [ZR_MON_BEATS_W-1:0] csr_mon_sing_hold;
  output reg [ZR_MON_RATIO_W-1:0] csr_mon_llr_gain;
  input wire [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  input wire mon_los;
  input wire mon_sing_req;
  input wire [ZR_MON_SNR_W-1:0] mon_snr_x;
  input wire [ZR_MON_SNR_W-1:0] mon_snr_y;
  input wire [ZR_MON_POW_W-1:0] mon_err_pow_x;
  input wire [ZR_MON_POW_W-1:0] mon_err_pow_y;
  input wire [ZR_MON_POW_W-1:0] mon_sig_pow_x;
  input wire [ZR_MON_POW_W-1:0] mon_sig_pow_y;
  input wire [ACT_W-1:0] mon_tr_act;
  input wire [ACT_W-1:0] mon_blk_slips;
  input wire [ZR_MON_SNR_W-1:0] mon_snr_seq;
  input wire mon_eq_lock;
  input wire mon_car_lock;
  input wire mon_tim_lock;
  input wire mon_sing_hold;
  input wire mon_snr_stb;

  // Reserved bits of the merged word are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [  DATA_W-1:0] write_word;
  /* verilator lint_on UNUSEDSIGNAL */

  wire    [         2:0] locks;
  reg     [         2:0] locks_q;
  reg                    los_q;
  reg                    reacq_prev_q;
  wire                   sb_reacq;
  wire                   sb_cmt;
  wire    [2*HALF_W-1:0] count        [0:COUNTERS-1];
  reg     [  HALF_W-1:0] high_q       [0:COUNTERS-1];
  wire    [COUNTERS-1:0] advance;
  wire    [         1:0] count_sel;
  wire                   count_high;
  integer                k;
  genvar gc;

  // Select read data
  assign count_sel  = addr[2:1];
  assign count_high = addr[0];

  always @* begin
    mon_hit    = 1'b1;
    mon_shadow = 1'b0;
    mon_word   = {DATA_W{1'b0}};
    case (addr)
      REG_MON_CTRL: begin
        mon_shadow = 1'b1;
        mon_word[ZR_MON_BLK_W-1:0] = csr_mon_blk;
        mon_word[CTRL_LOS_EN] = csr_mon_los_en;
        mon_word[CTRL_SING_EN] = csr_mon_sing_en;
        mon_word[CTRL_LOCK_N_LSB+:ZR_MON_CNT_W] = csr_mon_lock_n;
        mon_word[CTRL_UNLOCK_N_LSB+:ZR_MON_CNT_W] = csr_mon_unlock_n;
      end
      REG_MON_LOS_THR: begin
        mon_shadow = 1'b1;
        mon_word   = {csr_mon_los_hi, csr_mon_los_lo};
      end
      REG_MON_LOS_BEATS: begin
        mon_shadow = 1'b1;
        mon_word   = {csr_mon_los_off, csr_mon_los_on};
      end
      REG_MON_LOCK: begin
        mon_shadow = 1'b1;
        mon_word   = {csr_mon_tr_thr, csr_mon_slip_max, csr_mon_eq_thr};
      end
      REG_MON_SING: begin
        mon_shadow = 1'b1;
        mon_word[ZR_MON_RATIO_W-1:0] = csr_mon_sing_thr;
        mon_word[HIGH_LSB+:ZR_MON_BEATS_W] = csr_mon_sing_hold;
      end
      REG_MON_LLR: begin
        mon_shadow = 1'b1;
        mon_word[ZR_MON_RATIO_W-1:0] = csr_mon_llr_gain;
      end
      REG_MON_SNR_X: begin
        mon_word[ZR_MON_SNR_W-1:0] = mon_snr_x;
      end
      REG_MON_SNR_Y: begin
        mon_word[ZR_MON_SNR_W-1:0] = mon_snr_y;
      end
      REG_MON_ERR_POW_X: begin
        mon_word = mon_err_pow_x;
      end
      REG_MON_ERR_POW_Y: begin
        mon_word = mon_err_pow_y;
      end
      REG_MON_SIG_POW_X: begin
        mon_word = mon_sig_pow_x;
      end
      REG_MON_SIG_POW_Y: begin
        mon_word = mon_sig_pow_y;
      end
      REG_MON_LLR_SCALE: begin
        mon_word[ZR_LLR_SCALE_W-1:0] = mon_llr_scale;
      end
      REG_MON_ACT: begin
        mon_word = {mon_blk_slips, mon_tr_act};
      end
      REG_MON_SNR_SEQ: begin
        mon_word[ZR_MON_SNR_W-1:0] = mon_snr_seq;
      end
      default: begin
        if ((addr >= REG_CNT_BASE) && (addr <= REG_CNT_LAST)) begin
          mon_word = count_high ? high_q[count_sel] : count[count_sel][HALF_W-1:0];
        end else begin
          mon_hit = 1'b0;
        end
      end
    endcase
  end

  // Merge the strobed bytes into the register's own word
  assign write_word = (mon_word & ~write_mask) | (write_data & write_mask);

  // Write the shadow settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_mon_blk       <= ZR_RST_MON_BLK[ZR_MON_BLK_W-1:0];
      csr_mon_los_en    <= ZR_RST_MON_LOS_EN[0];
      csr_mon_sing_en   <= ZR_RST_MON_SING_EN[0];
      csr_mon_lock_n    <= ZR_RST_MON_LOCK_N[ZR_MON_CNT_W-1:0];
      csr_mon_unlock_n  <= ZR_RST_MON_UNLOCK_N[ZR_MON_CNT_W-1:0];
      csr_mon_los_lo    <= ZR_RST_MON_LOS_LO[ZR_MON_THR_W-1:0];
      csr_mon_los_hi    <= ZR_RST_MON_LOS_HI[ZR_MON_THR_W-1:0];
      csr_mon_los_on    <= ZR_RST_MON_LOS_ON[ZR_MON_BEATS_W-1:0];
      csr_mon_los_off   <= ZR_RST_MON_LOS_OFF[ZR_MON_BEATS_W-1:0];
      csr_mon_eq_thr    <= ZR_RST_MON_EQ_THR[ZR_MON_RATIO_W-1:0];
      csr_mon_slip_max  <= ZR_RST_MON_SLIP_MAX[ZR_MON_RATIO_W-1:0];
      csr_mon_tr_thr    <= ZR_RST_MON_TR_THR[ZR_MON_THR_W-1:0];
      csr_mon_sing_thr  <= ZR_RST_MON_SING_THR[ZR_MON_RATIO_W-1:0];
      csr_mon_sing_hold <= ZR_RST_MON_SING_HOLD[ZR_MON_BEATS_W-1:0];
      csr_mon_llr_gain  <= ZR_RST_MON_LLR_GAIN[ZR_MON_RATIO_W-1:0];
    end else if (write_en) begin
      case (addr)
        REG_MON_CTRL: begin
          csr_mon_blk      <= write_word[ZR_MON_BLK_W-1:0];
          csr_mon_los_en   <= write_word[CTRL_LOS_EN];
          csr_mon_sing_en  <= write_word[CTRL_SING_EN];
          csr_mon_lock_n   <= write_word[CTRL_LOCK_N_LSB+:ZR_MON_CNT_W];
          csr_mon_unlock_n <= write_word[CTRL_UNLOCK_N_LSB+:ZR_MON_CNT_W];
        end
        REG_MON_LOS_THR: begin
          csr_mon_los_lo <= write_word[ZR_MON_THR_W-1:0];
          csr_mon_los_hi <= write_word[HIGH_LSB+:ZR_MON_THR_W];
        end
        REG_MON_LOS_BEATS: begin
          csr_mon_los_on  <= write_word[ZR_MON_BEATS_W-1:0];
          csr_mon_los_off <= write_word[HIGH_LSB+:ZR_MON_BEATS_W];
        end
        REG_MON_LOCK: begin
          csr_mon_eq_thr   <= write_word[ZR_MON_RATIO_W-1:0];
          csr_mon_slip_max <= write_word[LOCK_SLIP_LSB+:ZR_MON_RATIO_W];
          csr_mon_tr_thr   <= write_word[HIGH_LSB+:ZR_MON_THR_W];
        end
        REG_MON_SING: begin
          csr_mon_sing_thr  <= write_word[ZR_MON_RATIO_W-1:0];
          csr_mon_sing_hold <= write_word[HIGH_LSB+:ZR_MON_BEATS_W];
        end
        REG_MON_LLR: begin
          csr_mon_llr_gain <= write_word[ZR_MON_RATIO_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  // Find the first beat of each reacquisition run
  assign sb_reacq = csr_sb[ZR_SB_VLD] && csr_sb[ZR_SB_REACQ];
  assign sb_cmt   = csr_sb[ZR_SB_VLD] && csr_sb[ZR_SB_CMT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reacq_prev_q <= 1'b0;
    end else if (csr_sb[ZR_SB_VLD] && !sb_cmt) begin
      reacq_prev_q <= sb_reacq;
    end
  end

  // Count symbols and events
  assign advance[CNT_SYM]   = dmap_sb[ZR_SB_VLD];
  assign advance[CNT_LOS]   = mon_los && !los_q;
  assign advance[CNT_REACQ] = sb_reacq && !reacq_prev_q;
  assign advance[CNT_SING]  = mon_sing_req;

  generate
    for (gc = 0; gc < COUNTERS; gc = gc + 1) begin : g_count
      zr_csr_cnt64 #(
          .STEP       ((gc == CNT_SYM) ? ZR_LANES : 1),
          .DOWN       (0),
          .RESET_VALUE(64'd0)
      ) u_count (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (1'b0),
          .load_value(64'd0),
          .advance   (advance[gc]),
          .value     (count[gc])
      );
    end
  endgenerate

  // Latch the high word on a low-word read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < COUNTERS; k = k + 1) begin
        high_q[k] <= {HALF_W{1'b0}};
      end
    end else if (read_en && mon_hit && (addr >= REG_CNT_BASE) && !count_high) begin
      high_q[count_sel] <= count[count_sel][2*HALF_W-1:HALF_W];
    end
  end

  // Raise the monitor interrupts on state changes
  assign locks = {mon_tim_lock, mon_car_lock, mon_eq_lock};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locks_q <= 3'b000;
      los_q   <= 1'b0;
    end else begin
      locks_q <= locks;
      los_q   <= mon_los;
    end
  end

  assign mon_int_set = {
    mon_snr_stb,
    mon_sing_req,
    !mon_los && los_q,
    mon_los && !los_q,
    |(locks_q & ~locks),
    |(locks & ~locks_q)
  };
  assign mon_status = {mon_sing_hold, mon_los, mon_tim_lock, mon_car_lock, mon_eq_lock};

endmodule
