// Block of valid beats

module zr_mon_block (
    clk,
    rst_n,
    take,
    restart,
    discard,
    blk,
    first,
    last,
    shift
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam integer COUNT_W = 16;
  localparam [ZR_MON_BLK_W-1:0] BLK_MIN = 6;

  input wire clk;
  input wire rst_n;
  input wire take;
  input wire restart;
  input wire discard;
  input wire [ZR_MON_BLK_W-1:0] blk;
  output wire first;
  output wire last;
  output wire [ZR_MON_BLK_W-1:0] shift;

  reg  [     COUNT_W-1:0] count_q;
  reg  [ZR_MON_BLK_W-1:0] shift_q;
  wire [ZR_MON_BLK_W-1:0] blk_floor;
  wire [     COUNT_W-1:0] count_next;
  wire [     COUNT_W-1:0] length;

  // Start a block on a restart beat or after a completed block
  assign blk_floor = (blk < BLK_MIN) ? BLK_MIN : blk;
  assign first = take && (restart || (count_q == {COUNT_W{1'b0}}));
  assign shift = first ? blk_floor : shift_q;
  assign length = {{(COUNT_W - 1) {1'b0}}, 1'b1} << shift;
  assign count_next = first ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : count_q + 1'b1;
  assign last = take && !discard && (count_next == length);

  // Count the beats of the block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {COUNT_W{1'b0}};
      shift_q <= BLK_MIN;
    end else if (discard) begin
      count_q <= {COUNT_W{1'b0}};
    end else if (take) begin
      count_q <= last ? {COUNT_W{1'b0}} : count_next;
      if (first) begin
        shift_q <= blk_floor;
      end
    end
  end

endmodule
