// Top-level port and sideband checker

module zr_top_chk (
    clk,
    rst_n,
    rst_sync_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    fec_vld,
    fec_idx,
    fec_x_llr,
    fec_y_llr,
    syn_phase,
    syn_stb,
    irq,
    csr_tr_ivl,
    csr_sb,
    fe_sb,
    tr_sb,
    win_sb,
    mimo_sb,
    dmap_sb,
    mimo_ep,
    upd_taps_ep,
    upd_taps_pre,
    upd_taps_off
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  input logic clk;
  input logic rst_n;
  input logic rst_sync_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic pready;
  input logic fec_vld;
  input logic [63:0] fec_idx;
  input logic [ZR_LANES*24-1:0] fec_x_llr;
  input logic [ZR_LANES*24-1:0] fec_y_llr;
  input logic [7:0] syn_phase;
  input logic syn_stb;
  input logic irq;
  input logic [7:0] csr_tr_ivl;
  input logic [ZR_SB_W-1:0] csr_sb;
  input logic [ZR_SB_W-1:0] fe_sb;
  input logic [ZR_SB_W-1:0] tr_sb;
  input logic [ZR_SB_W-1:0] win_sb;
  input logic [ZR_SB_W-1:0] mimo_sb;
  input logic [ZR_SB_W-1:0] dmap_sb;
  input logic [ZR_LANES*ZR_EPOCH_W-1:0] mimo_ep;
  input logic [ZR_EPOCH_W-1:0] upd_taps_ep;
  input logic upd_taps_pre;
  input logic [ZR_OFF_W-1:0] upd_taps_off;

  localparam int L = ZR_LANES;
  localparam int BACK_LAT = ZR_LAT_FOE + ZR_LAT_CPR + ZR_LAT_DMAP;
  localparam int EP_LAT = ZR_LAT_DIST + ZR_LAT_MIMO;

  // Wait for the first reset
  // Registers here and in the design hold random values until a clock edge
  // has met rst_n low, because rst_n may be low from time zero without a
  // falling edge. The checks start one edge after that. The flag is set by a
  // testbench process, so random initial values cannot set it early.
  bit rst_seen = 1'b0;

  initial begin
    wait (rst_n === 1'b0);
    @(posedge clk);
    @(posedge clk);
    rst_seen = 1'b1;
  end

  // Reject -32, which the LLR saturation never produces
  function automatic logic llr_in_range(input logic [L*24-1:0] llr);
    for (int i = 0; i < 4 * L; i++) if (llr[6*i+:6] == 6'b100000) return 1'b0;
    return 1'b1;
  endfunction

  // input beat count and index
  logic [63:0] in_idx;
  logic [63:0] in_beats;
  logic [ZR_LAT_TOTAL-1:0] out_vld_pipe;
  logic [63:0] out_idx_pipe[ZR_LAT_TOTAL];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      in_idx <= '0;
      in_beats <= '0;
      out_vld_pipe <= '0;
      for (int i = 0; i < ZR_LAT_TOTAL; i++) out_idx_pipe[i] <= '0;
    end else begin
      if (csr_sb[ZR_SB_VLD]) begin
        in_idx   <= in_idx + 64'(L);
        in_beats <= in_beats + 64'd1;
      end
      out_vld_pipe <= {out_vld_pipe[ZR_LAT_TOTAL-2:0], csr_sb[ZR_SB_VLD]};
      out_idx_pipe[0] <= in_idx;
      for (int i = 1; i < ZR_LAT_TOTAL; i++) out_idx_pipe[i] <= out_idx_pipe[i-1];
    end
  end

  // sideband delay lines, one per unit boundary
  logic [ZR_SB_W-1:0] fe_exp[ZR_LAT_FE];
  logic [ZR_SB_W-1:0] tr_exp[ZR_LAT_TR];
  logic [ZR_SB_W-1:0] win_exp[ZR_LAT_WIN];
  logic [ZR_SB_W-1:0] mimo_exp[ZR_LAT_MIMO];
  logic [ZR_SB_W-1:0] dmap_exp[BACK_LAT];

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int i = 0; i < ZR_LAT_FE; i++) fe_exp[i] <= '0;
      for (int i = 0; i < ZR_LAT_TR; i++) tr_exp[i] <= '0;
      for (int i = 0; i < ZR_LAT_WIN; i++) win_exp[i] <= '0;
      for (int i = 0; i < ZR_LAT_MIMO; i++) mimo_exp[i] <= '0;
      for (int i = 0; i < BACK_LAT; i++) dmap_exp[i] <= '0;
    end else begin
      fe_exp[0] <= csr_sb;
      for (int i = 1; i < ZR_LAT_FE; i++) fe_exp[i] <= fe_exp[i-1];
      tr_exp[0] <= fe_sb;
      for (int i = 1; i < ZR_LAT_TR; i++) tr_exp[i] <= tr_exp[i-1];
      win_exp[0] <= tr_sb;
      for (int i = 1; i < ZR_LAT_WIN; i++) win_exp[i] <= win_exp[i-1];
      mimo_exp[0] <= win_sb;
      for (int i = 1; i < ZR_LAT_MIMO; i++) mimo_exp[i] <= mimo_exp[i-1];
      dmap_exp[0] <= mimo_sb;
      for (int i = 1; i < BACK_LAT; i++) dmap_exp[i] <= dmap_exp[i-1];
    end
  end

  // sample-domain switch point of the commit in flight
  logic [63:0] scmt_point;
  logic scmt_seen;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      scmt_point <= '0;
      scmt_seen  <= 1'b0;
    end else if (csr_sb[ZR_SB_VLD] && csr_sb[ZR_SB_SCMT]) begin
      scmt_point <= 2 * in_idx + 64'(csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]);
      scmt_seen  <= 1'b1;
    end else if (csr_sb[ZR_SB_VLD] && csr_sb[ZR_SB_CMT]) begin
      scmt_seen <= 1'b0;
    end
  end

  logic [63:0] cmt_symbol;
  logic [63:0] cmt_point;
  logic [63:0] soff_now;
  assign cmt_symbol = in_idx + 64'(csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]);
  assign cmt_point  = 2 * cmt_symbol - 64'(10 + ZR_SMP_LOOKBACK);
  assign soff_now   = 64'(csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]);

  // epoch that each lane of the beat on mimo_* must report
  logic [ZR_EPOCH_W-1:0] ep_pipe[EP_LAT];
  logic [EP_LAT-1:0] pre_pipe;
  logic [ZR_OFF_W-1:0] off_pipe[EP_LAT];
  logic [L*ZR_EPOCH_W-1:0] mimo_ep_last;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int i = 0; i < EP_LAT; i++) begin
        ep_pipe[i]  <= '0;
        off_pipe[i] <= '0;
      end
      pre_pipe <= '0;
      mimo_ep_last <= '0;
    end else begin
      ep_pipe[0] <= upd_taps_ep;
      off_pipe[0] <= upd_taps_off;
      pre_pipe <= {pre_pipe[EP_LAT-2:0], upd_taps_pre};
      for (int i = 1; i < EP_LAT; i++) begin
        ep_pipe[i]  <= ep_pipe[i-1];
        off_pipe[i] <= off_pipe[i-1];
      end
      mimo_ep_last <= mimo_ep;
    end
  end

  function automatic logic lane_epochs_ok();
    for (int j = 0; j < L; j++) begin
      if (pre_pipe[EP_LAT-1] && j < int'(off_pipe[EP_LAT-1])) begin
        if (mimo_ep[ZR_EPOCH_W*j+:ZR_EPOCH_W] != mimo_ep_last[ZR_EPOCH_W*j+:ZR_EPOCH_W])
          return 1'b0;
      end else if (mimo_ep[ZR_EPOCH_W*j+:ZR_EPOCH_W] != ep_pipe[EP_LAT-1]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // synthesizer strobe spacing, against the smallest interval in force
  logic [7:0] ivl_active;
  logic [7:0] ivl_old;
  logic [8:0] ivl_settle;
  logic [7:0] ivl_floor;
  logic [15:0] since_stb;
  logic stb_seen;
  logic [4:0] reacq_hold;
  logic [7:0] ivl_start;

  // Take the smaller interval of an scmt beat in the cycle of a strobe. A
  // reacquisition after the switch reloads the counter with the new value,
  // and the clear makes no strobe when the word is already 0.
  always_comb begin
    ivl_start = (ivl_settle != '0 && ivl_old < ivl_active) ? ivl_old : ivl_active;
    if (fe_sb[ZR_SB_VLD] && fe_sb[ZR_SB_SCMT] && csr_tr_ivl < ivl_start) ivl_start = csr_tr_ivl;
  end

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      ivl_active <= 8'(ZR_RST_TR_IVL);
      ivl_old    <= 8'(ZR_RST_TR_IVL);
      ivl_settle <= '0;
      ivl_floor  <= 8'(ZR_RST_TR_IVL);
      since_stb  <= '0;
      stb_seen   <= 1'b0;
      reacq_hold <= '0;
    end else begin
      // the counter may still run out an interval loaded before a change
      if (fe_sb[ZR_SB_VLD] && fe_sb[ZR_SB_SCMT]) begin
        ivl_active <= csr_tr_ivl;
        if (csr_tr_ivl != ivl_active) begin
          ivl_old    <= ivl_active;
          ivl_settle <= 9'd300;
        end
      end else if (ivl_settle != '0) begin
        ivl_settle <= ivl_settle - 9'd1;
      end

      // a reacquisition restarts the interval, so spacing is not checked around it
      if (fe_sb[ZR_SB_VLD] && fe_sb[ZR_SB_REACQ]) reacq_hold <= 5'd16;
      else if (reacq_hold != '0) reacq_hold <= reacq_hold - 5'd1;

      if (syn_stb) begin
        since_stb <= 16'd1;
        stb_seen  <= (reacq_hold == '0);
        ivl_floor <= ivl_start;
      end else begin
        if (since_stb != 16'hffff) since_stb <= since_stb + 16'd1;
        if (fe_sb[ZR_SB_VLD] && fe_sb[ZR_SB_SCMT] && csr_tr_ivl < ivl_floor)
          ivl_floor <= csr_tr_ivl;
      end
    end
  end

  // Reset release: two synchronizer edges, then PREADY and the first beat together
  a_sync_release :
  assert property (@(posedge clk) disable iff (!rst_seen) $rose(
      rst_sync_n
  ) |-> $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) && !$past(
      rst_n, 3
  ))
  else $error("zr_top_chk: synchronized reset not released two edges after rst_n");

  a_reset_quiet :
  assert property (@(posedge clk) disable iff (!rst_seen)
      !rst_sync_n |-> !pready && !fec_vld && !syn_stb && !irq && syn_phase == '0)
  else $error("zr_top_chk: output active while the synchronized reset is low");

  a_pready_wait :
  assert property (@(posedge clk) disable iff (!rst_seen) rst_sync_n && !$past(
      rst_sync_n
  ) |-> !pready)
  else $error("zr_top_chk: PREADY high in the cycle the synchronized reset is released");

  a_pready_up :
  assert property (@(posedge clk) disable iff (!rst_seen) rst_sync_n && $past(
      rst_sync_n
  ) |-> pready)
  else $error("zr_top_chk: PREADY low outside reset");

  a_first_beat :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) $rose(
      pready
  ) == $rose(
      csr_sb[ZR_SB_VLD]
  ))
  else $error("zr_top_chk: input valid and PREADY do not rise at the same edge");

  // FEC port
  a_fec_vld_stays :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) fec_vld |=> fec_vld)
  else $error("zr_top_chk: fec_vld fell");

  a_fec_idx_step :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) fec_vld |=> fec_idx == $past(
      fec_idx
  ) + 64'(L))
  else $error("zr_top_chk: fec_idx did not step by %0d", L);

  a_fec_first_idx :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) $rose(
      fec_vld
  ) |-> fec_idx == '0)
  else $error("zr_top_chk: first fec_idx is %0d", fec_idx);

  a_fec_vld_latency :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) fec_vld == out_vld_pipe[ZR_LAT_TOTAL-1])
  else $error("zr_top_chk: fec_vld is not the input valid delayed by %0d", ZR_LAT_TOTAL);

  a_fec_idx_latency :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      fec_vld |-> fec_idx == out_idx_pipe[ZR_LAT_TOTAL-1])
  else
    $error(
        "zr_top_chk: fec_idx %0d is not the input index %0d delayed by %0d",
        fec_idx,
        out_idx_pipe[ZR_LAT_TOTAL-1],
        ZR_LAT_TOTAL
    );

  a_fec_llr_range :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) fec_vld |-> llr_in_range(
      fec_x_llr
  ) && llr_in_range(
      fec_y_llr
  ))
  else $error("zr_top_chk: LLR of -32 on the FEC port");

  // Sideband through the units
  a_sb_fe :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) fe_sb == fe_exp[ZR_LAT_FE-1])
  else $error("zr_top_chk: fe_sb is not csr_sb delayed by %0d", ZR_LAT_FE);

  a_sb_tr :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) tr_sb == tr_exp[ZR_LAT_TR-1])
  else $error("zr_top_chk: tr_sb is not fe_sb delayed by %0d", ZR_LAT_TR);

  a_sb_win :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) win_sb == win_exp[ZR_LAT_WIN-1])
  else $error("zr_top_chk: win_sb is not tr_sb delayed by %0d", ZR_LAT_WIN);

  a_sb_mimo :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) mimo_sb == mimo_exp[ZR_LAT_MIMO-1])
  else $error("zr_top_chk: mimo_sb is not win_sb delayed by %0d", ZR_LAT_MIMO);

  a_sb_dmap :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) dmap_sb == dmap_exp[BACK_LAT-1])
  else $error("zr_top_chk: dmap_sb is not mimo_sb delayed by %0d", BACK_LAT);

  // Input sideband fields
  a_sb_idle :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      !csr_sb[ZR_SB_VLD] |-> !csr_sb[ZR_SB_CMT] && !csr_sb[ZR_SB_SCMT] && !csr_sb[ZR_SB_REACQ]
      && !csr_sb[ZR_SB_PRE])
  else $error("zr_top_chk: marker on an empty input beat");

  a_sb_vld_stays :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) csr_sb[ZR_SB_VLD] |=> csr_sb[ZR_SB_VLD])
  else $error("zr_top_chk: input valid fell");

  a_sb_off_range :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      csr_sb[ZR_SB_CMT] |-> int'(csr_sb[ZR_SB_OFF_LSB+:ZR_OFF_W]) < L)
  else $error("zr_top_chk: commit offset out of range");

  a_sb_soff_range :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      csr_sb[ZR_SB_SCMT] |-> int'(csr_sb[ZR_SB_SOFF_LSB+:ZR_SOFF_W]) < 2 * L)
  else $error("zr_top_chk: sample offset out of range");

  a_sb_pre_cmt :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) csr_sb[ZR_SB_PRE] |-> csr_sb[ZR_SB_CMT])
  else $error("zr_top_chk: preload flag without a commit marker");

  a_sb_reacq_cmt :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      csr_sb[ZR_SB_REACQ] |-> !csr_sb[ZR_SB_CMT])
  else $error("zr_top_chk: reacquisition on a commit beat");

  // The sample switch point must sit 10 plus the look-back samples ahead of 2S
  a_sb_switch_point :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      csr_sb[ZR_SB_CMT] |-> (csr_sb[ZR_SB_SCMT] ? (2 * in_idx + soff_now) : scmt_point) == cmt_point
      && (csr_sb[ZR_SB_SCMT] || scmt_seen))
  else $error("zr_top_chk: sample switch point does not match commit symbol %0d", cmt_symbol);

  // Tap epochs reported by the equalizer lanes
  a_preload_marker :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      upd_taps_pre |-> ##2 win_sb[ZR_SB_CMT] && win_sb[ZR_SB_PRE]
      && win_sb[ZR_SB_OFF_LSB+:ZR_OFF_W] == $past(
      upd_taps_off, 2
  ))
  else $error("zr_top_chk: preload on upd_taps does not meet its marker on win_sb");

  a_lane_epochs :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) mimo_sb[ZR_SB_VLD] && $past(
      mimo_sb[ZR_SB_VLD]
  ) |-> lane_epochs_ok())
  else $error("zr_top_chk: mimo_ep lanes do not follow upd_taps_ep delayed by %0d", EP_LAT);

  // Synthesizer strobe
  a_syn_stb_change :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n) syn_stb == (syn_phase != $past(
      syn_phase
  )))
  else $error("zr_top_chk: syn_stb does not mark a syn_phase change");

  a_syn_stb_spacing :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_sync_n)
      syn_stb && stb_seen && reacq_hold == '0 |-> since_stb >= 16'(ivl_floor))
  else $error("zr_top_chk: syn_stb %0d cycles after the last, interval %0d", since_stb, ivl_floor);

  // Host side of the APB protocol
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_n) psel && !penable |=> psel && penable)
  else $error("zr_top_chk: APB setup phase not followed by access");

  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("zr_top_chk: APB request changed during wait states");

  a_apb_read_strb :
  assert property (@(posedge clk) disable iff (!rst_seen || !rst_n) psel && !pwrite |-> pstrb == '0)
  else $error("zr_top_chk: PSTRB set on a read");

endmodule
