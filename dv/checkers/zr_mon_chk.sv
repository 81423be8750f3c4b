// zr_mon invariants

module zr_mon_chk (
    clk,
    rst_n,
    fe_sb,
    los_en,
    mon_los,
    mon_sing_req,
    mon_snr_stb,
    mon_snr_x,
    mon_snr_y,
    mon_snr_seq,
    mon_llr_scale,
    gain_load,
    early_restart
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] fe_sb;
  input logic los_en;
  input logic mon_los;
  input logic mon_sing_req;
  input logic mon_snr_stb;
  input logic [ZR_MON_SNR_W-1:0] mon_snr_x;
  input logic [ZR_MON_SNR_W-1:0] mon_snr_y;
  input logic [ZR_MON_SNR_W-1:0] mon_snr_seq;
  input logic [ZR_LLR_SCALE_W-1:0] mon_llr_scale;
  input logic gain_load;
  input logic early_restart;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  // the reinit request and the estimate strobe are single-cycle pulses
  sing_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) mon_sing_req |=> !mon_sing_req);

  // a restart taken from the input sideband drops the request of that edge
  sing_early :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) early_restart |=> !mon_sing_req);

  snr_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) mon_snr_stb |=> !mon_snr_stb);

  // the estimates change only with their strobe, and the scale one cycle after it or
  // after a gain commit
  snr_with_stb :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !mon_snr_stb |=> $stable(
      {mon_snr_x, mon_snr_y, mon_snr_seq}
  ) || mon_snr_stb);

  scale_after_stb :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !mon_snr_stb && !gain_load |=> $stable(
      mon_llr_scale
  ));

  // loss of signal moves only on a valid beat or when it is switched off
  los_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !fe_sb[ZR_SB_VLD] && los_en |=> $stable(
      mon_los
  ));

  los_off :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen) !los_en |=> !mon_los);

endmodule

bind zr_mon zr_mon_chk u_mon_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fe_sb        (fe_sb),
    .los_en       (act_los_en_q),
    .mon_los      (mon_los),
    .mon_sing_req (mon_sing_req),
    .mon_snr_stb  (mon_snr_stb),
    .mon_snr_x    (mon_snr_x),
    .mon_snr_y    (mon_snr_y),
    .mon_snr_seq  (mon_snr_seq),
    .mon_llr_scale(mon_llr_scale),
    .gain_load    (load),
    .early_restart(u_sing.early_restart)
);
