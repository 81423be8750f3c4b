// Lock hysteresis

module zr_mon_lock (
    clk,
    rst_n,
    clear,
    eval,
    good,
    lock_n,
    unlock_n,
    lock
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire eval;
  input wire good;
  input wire [ZR_MON_CNT_W-1:0] lock_n;
  input wire [ZR_MON_CNT_W-1:0] unlock_n;
  output wire lock;

  reg                     lock_q;
  reg  [ZR_MON_CNT_W-1:0] run_q;
  wire [ZR_MON_CNT_W-1:0] need;
  wire                    toward;
  wire [  ZR_MON_CNT_W:0] run_next;

  // A block counts toward a change when it disagrees with the state
  assign need = lock_q ? unlock_n : lock_n;
  assign toward = lock_q ? !good : good;
  assign run_next = {1'b0, run_q} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= 1'b0;
      run_q  <= {ZR_MON_CNT_W{1'b0}};
    end else if (clear) begin
      lock_q <= 1'b0;
      run_q  <= {ZR_MON_CNT_W{1'b0}};
    end else if (eval) begin
      if (!toward) begin
        run_q <= {ZR_MON_CNT_W{1'b0}};
      end else if (run_next >= {1'b0, need}) begin
        lock_q <= !lock_q;
        run_q  <= {ZR_MON_CNT_W{1'b0}};
      end else begin
        run_q <= run_next[ZR_MON_CNT_W-1:0];
      end
    end
  end

  assign lock = lock_q;

endmodule
