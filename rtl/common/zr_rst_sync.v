// Reset synchronizer

module zr_rst_sync #(
    parameter integer STAGES = 2
) (
    input  wire clk,
    input  wire rst_async_n,
    output wire rst_sync_n
);

  // The last stage drives asynchronous resets downstream, by design.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  // assert at once, release on the clock
  always @(posedge clk or negedge rst_async_n) begin
    if (!rst_async_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = sync_q[STAGES-1];

endmodule
