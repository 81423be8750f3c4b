// zr_tr checker

module zr_tr_chk (
    clk,
    rst_n,
    fe_sb,
    tr_sb,
    tr_sat,
    tr_fine,
    syn_phase,
    syn_stb,
    coarse,
    ivl_act,
    reacq_s9
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int SbDelay = ZR_LAT_TR;
  localparam int StbDelay = 3;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] fe_sb;
  input logic [ZR_SB_W-1:0] tr_sb;
  input logic tr_sat;
  input logic [15:0] tr_fine;
  input logic [ZR_SYN_W-1:0] syn_phase;
  input logic syn_stb;
  input logic [15:0] coarse;
  input logic [ZR_TR_IVL_W-1:0] ivl_act;
  input logic reacq_s9;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  int since_reset;
  int since_stb;
  int spacing;
  logic [ZR_TR_IVL_W-1:0] ivl_hist[StbDelay+1];
  logic reacq_since_stb;
  logic reacq_clear_q;
  logic [15:0] coarse_prev;
  logic signed [15:0] coarse_step;

  // track cycles since reset and since the last strobe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      since_stb <= 0;
      spacing <= 0;
      reacq_since_stb <= 1'b1;
      reacq_clear_q <= 1'b0;
      coarse_prev <= '0;
      for (int i = 0; i <= StbDelay; i++) ivl_hist[i] <= '0;
    end else begin
      if (since_reset < 1000) since_reset <= since_reset + 1;
      ivl_hist[0] <= (ivl_act == '0) ? 1 : ivl_act;
      for (int i = 1; i <= StbDelay; i++) ivl_hist[i] <= ivl_hist[i-1];
      coarse_prev   <= coarse;
      reacq_clear_q <= reacq_s9;

      // A reacquisition strobe follows its clear by one cycle and was not
      // decided. ic reloaded at the clear with the interval of that cycle,
      // which can already be the one of a commit that switched in it.
      if (syn_stb) begin
        since_stb <= 1;
        spacing <= reacq_clear_q ? int'(ivl_hist[0]) : int'(ivl_hist[StbDelay-1]);
        reacq_since_stb <= 1'b0;
      end else if (since_stb < 1000) begin
        since_stb <= since_stb + 1;
      end
      if (reacq_s9) reacq_since_stb <= 1'b1;
    end
  end

  assign coarse_step = coarse - coarse_prev;

  // sideband delayed by the unit latency
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= SbDelay) |-> (tr_sb == $past(
      fe_sb, SbDelay
  )))
  else $error("zr_tr_chk: tr_sb is not fe_sb delayed by %0d cycles", SbDelay);

  // the port word moves only with a strobe
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) (since_reset >= 1 && syn_phase != $past(
      syn_phase
  )) |-> syn_stb)
  else $error("zr_tr_chk: syn_phase changed without syn_stb");

  // every coarse step is unambiguous
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
                   (since_reset >= 1 && !reacq_since_stb && syn_stb) |-> (coarse_step >= -128 && coarse_step <= 127))
  else $error("zr_tr_chk: coarse step %0d out of range", coarse_step);

  // strobes respect the interval
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
                   (syn_stb && !reacq_since_stb && spacing > 0) |-> (since_stb >= spacing))
  else $error("zr_tr_chk: strobes %0d cycles apart, interval %0d", since_stb, spacing);

  // fine phase within half a sample
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) ($signed(
      tr_fine
  ) <= 16384 && $signed(
      tr_fine
  ) >= -16384))
  else $error("zr_tr_chk: tr_fine %0d out of range", $signed(tr_fine));

  // saturation is reported for valid beats only
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) tr_sat |-> tr_sb[ZR_SB_VLD])
  else $error("zr_tr_chk: tr_sat on a beat that is not valid");

endmodule

bind zr_tr zr_tr_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .fe_sb    (fe_sb),
    .tr_sb    (tr_sb),
    .tr_sat   (tr_sat),
    .tr_fine  (tr_fine),
    .syn_phase(syn_phase),
    .syn_stb  (syn_stb),
    .coarse   (u_loop.tr_coarse),
    .ivl_act  (u_loop.tr_ivl_act),
    .reacq_s9 (u_loop.tr_reacq_s9)
);
