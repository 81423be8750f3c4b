// Window sample pick

module zr_win_pick (
    pick_take,
    pick_slot,
    pick_main,
    pick_dual,
    pick_smp
);

  `include "zr_params.vh"

  localparam integer SLOT_W = 5;
  localparam integer SLOT_BUS_W = ZR_DUAL_SLOTS * ZR_SMP_W;

  input wire pick_take;
  input wire [SLOT_W-1:0] pick_slot;
  input wire [ZR_SMP_W-1:0] pick_main;
  input wire [SLOT_BUS_W-1:0] pick_dual;
  output wire [ZR_SMP_W-1:0] pick_smp;

  // take the dual-path slot of an alternate sample
  assign pick_smp = pick_take ? pick_dual[ZR_SMP_W*pick_slot+:ZR_SMP_W] : pick_main;

endmodule
