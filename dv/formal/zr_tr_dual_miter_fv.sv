// Slot flag reset miter of zr_tr_dual

module zr_tr_dual_miter_fv (
    clk,
    rst_n,
    fe_sb,
    fe_dual_xi,
    fe_dual_xq,
    fe_dual_yi,
    fe_dual_yq,
    coef_s1
);

  `include "zr_params.vh"
  `include "zr_farrow.vh"

  localparam integer SLOTS = ZR_DUAL_SLOTS;
  localparam integer LANES = 4;
  localparam integer BUS_W = SLOTS * ZR_SMP_W;

  input logic clk;
  input logic rst_n;
  input logic [ZR_SB_W-1:0] fe_sb;
  input logic [BUS_W-1:0] fe_dual_xi;
  input logic [BUS_W-1:0] fe_dual_xq;
  input logic [BUS_W-1:0] fe_dual_yi;
  input logic [BUS_W-1:0] fe_dual_yq;
  input logic [COEF_BUS_W-1:0] coef_s1;

  // The outputs come from the cut slots, so the proof compares what they take.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BUS_W-1:0] product_y[LANES];
  logic [BUS_W-1:0] mutant_y [LANES];
  /* verilator lint_on UNUSEDSIGNAL */

  // product and mutant on the same inputs and reset
  zr_tr_dual u_product (
      .clk       (clk),
      .rst_n     (rst_n),
      .fe_sb     (fe_sb),
      .fe_dual_xi(fe_dual_xi),
      .fe_dual_xq(fe_dual_xq),
      .fe_dual_yi(fe_dual_yi),
      .fe_dual_yq(fe_dual_yq),
      .coef_s1   (coef_s1),
      .tr_dual_xi(product_y[0]),
      .tr_dual_xq(product_y[1]),
      .tr_dual_yi(product_y[2]),
      .tr_dual_yq(product_y[3])
  );

  zr_tr_dual_mutant u_mutant (
      .clk       (clk),
      .rst_n     (rst_n),
      .fe_sb     (fe_sb),
      .fe_dual_xi(fe_dual_xi),
      .fe_dual_xq(fe_dual_xq),
      .fe_dual_yi(fe_dual_yi),
      .fe_dual_yq(fe_dual_yq),
      .coef_s1   (coef_s1),
      .tr_dual_xi(mutant_y[0]),
      .tr_dual_xq(mutant_y[1]),
      .tr_dual_yi(mutant_y[2]),
      .tr_dual_yq(mutant_y[3])
  );

  wire [SLOTS*5-1:0] in_q = u_product.dual_in_q;

  // start in reset
  logic first = 1'b1;
  logic [1:0] age = 2'd0;

  always_ff @(posedge clk) begin
    first <= 1'b0;
    if (age != 2'd3) begin
      age <= age + 2'd1;
    end
  end

  // The checker of zr_fe asserts that no scmt beat meets the slots of the
  // previous commit. Without this rule a window can read a neighbour that the
  // restarted commit has not written yet, and the fault shows.
  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
`ifndef ZR_FV_OPEN
    if (fe_sb[ZR_SB_SCMT]) begin
      assume (!u_product.u_track.dual_act_q);
    end
`endif
  end

  // slots written since reset
  logic [SLOTS-1:0] seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= '0;
    end else begin
      seen <= seen | u_product.dual_in_s0;
    end
  end

  // equal tracking, flags that differ only before a slot is written
  always_comb begin
    assert (u_product.u_track.dual_act_q == u_mutant.u_track.dual_act_q);
    assert (u_product.u_track.dual_base_q == u_mutant.u_track.dual_base_q);
    assert (u_product.dual_in_q == u_mutant.dual_in_q);
    if (age >= 2'd2) begin
      assert (u_product.dual_coef_s3 == u_mutant.dual_coef_s3);
    end
  end

  for (genvar c = 0; c < SLOTS; c++) begin : g_flag
    always_comb begin
      if (seen[c]) begin
        assert (u_product.dual_vld_q[c] == u_mutant.dual_vld_q[c]);
      end else begin
        assert (!u_product.dual_vld_q[c] && u_mutant.dual_vld_q[c]);
      end
    end
  end

  // every slot takes equal weights and an equal window
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar s = ZR_DUAL_ALT_FIRST; s <= ZR_DUAL_ALT_LAST; s++) begin : g_slot
      always_comb begin
        if (in_q[SLOTS*3+s]) begin
          assert (u_product.g_lane[lane].u_lane.g_slot[s].window ==
              u_mutant.g_lane[lane].u_lane.g_slot[s].window);
        end
      end
    end
  end

endmodule
