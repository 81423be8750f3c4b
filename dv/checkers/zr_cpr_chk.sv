// zr_cpr invariants

module zr_cpr_chk (
    clk,
    rst_n,
    foe_sb,
    cpr_sb,
    cpr_slip_cnt,
    cpr_slip_idx
);

  `include "zr_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] foe_sb;
  input logic [ZR_SB_W-1:0] cpr_sb;
  input logic [7:0] cpr_slip_cnt;
  input logic [ZR_IDX_W-1:0] cpr_slip_idx;

  // Wait for the first reset
  // At the top level rst_n comes from the reset synchronizer, whose flops
  // hold random values until the first clock edge of a run from random
  // initial state. The checks start one edge after an edge that met rst_n
  // low, and the flag is cleared by an initial block, not by rst_n.
  bit rst_seen;

  initial rst_seen = 1'b0;

  always @(posedge clk) if (!rst_n) rst_seen <= 1'b1;

  int unsigned since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // delay the input sideband by the unit latency
  logic [ZR_SB_W-1:0] sb_pipe[ZR_LAT_CPR];

  always_ff @(posedge clk) begin
    sb_pipe[0] <= foe_sb;
    for (int i = 1; i < ZR_LAT_CPR; i++) sb_pipe[i] <= sb_pipe[i-1];
  end

  // the sideband leaves exactly ZR_LAT_CPR cycles after it arrived
  sb_delay :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      since_reset >= ZR_LAT_CPR |-> cpr_sb == sb_pipe[ZR_LAT_CPR-1]);

  // at most one counted slip per polarization, and only in valid beats
  slip_range :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      int'(cpr_slip_cnt) <= 2 && (cpr_sb[ZR_SB_VLD] || cpr_slip_cnt == 0));

  // the slip index moves only with a slip
  slip_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_seen)
      since_reset > 0 && cpr_slip_cnt == 0 |-> cpr_slip_idx == $past(
      cpr_slip_idx
  ));

endmodule

bind zr_cpr zr_cpr_chk u_cpr_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .foe_sb      (foe_sb),
    .cpr_sb      (cpr_sb),
    .cpr_slip_cnt(cpr_slip_cnt),
    .cpr_slip_idx(cpr_slip_idx)
);
