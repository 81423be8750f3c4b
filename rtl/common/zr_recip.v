// Serial reciprocal

module zr_recip (
    clk,
    rst_n,
    start,
    den,
    busy,
    done,
    quo
);

  parameter integer DEN_W = 32;
  parameter integer QUO_W = 32;
  parameter integer POW = 63;

  localparam integer STEPS = QUO_W / 2;
  localparam integer COUNT_W = $clog2(STEPS + 1);
  localparam integer REM_W = DEN_W + 2;
  localparam integer SEED_BIT = POW - QUO_W;
  localparam [DEN_W-1:0] SEED = {{(DEN_W - 1) {1'b0}}, 1'b1} << SEED_BIT;
  localparam [COUNT_W-1:0] COUNT_LOAD = STEPS[COUNT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_ONE = {{(COUNT_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [DEN_W-1:0] den;
  output wire busy;
  output wire done;
  output wire [QUO_W-1:0] quo;

  reg  [  DEN_W-1:0] rem_q;
  reg  [  REM_W-1:0] den1_q;
  reg  [  REM_W-1:0] den3_q;
  reg  [  QUO_W-1:0] quo_q;
  reg                over_q;
  reg  [COUNT_W-1:0] count_q;
  reg                done_q;
  wire [  REM_W-1:0] den_wide;
  wire [  REM_W-1:0] rem4;
  wire [    REM_W:0] diff1;
  wire [    REM_W:0] diff2;
  wire [    REM_W:0] diff3;
  reg  [        1:0] digit;
  reg  [  DEN_W-1:0] rem_next;

  assign den_wide = {2'b00, den};

  // Compare four times the remainder with d, 2d and 3d in parallel
  assign rem4 = {rem_q, 2'b00};
  assign diff1 = {1'b0, rem4} - {1'b0, den1_q};
  assign diff2 = {1'b0, rem4} - {1'b0, den1_q[REM_W-2:0], 1'b0};
  assign diff3 = {1'b0, rem4} - {1'b0, den3_q};

  // Pick the largest digit that leaves a non-negative remainder
  always @* begin
    if (!diff3[REM_W]) begin
      digit    = 2'd3;
      rem_next = diff3[DEN_W-1:0];
    end else if (!diff2[REM_W]) begin
      digit    = 2'd2;
      rem_next = diff2[DEN_W-1:0];
    end else if (!diff1[REM_W]) begin
      digit    = 2'd1;
      rem_next = diff1[DEN_W-1:0];
    end else begin
      digit    = 2'd0;
      rem_next = rem4[DEN_W-1:0];
    end
  end

  // Load on start, then take two quotient bits per cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rem_q   <= {DEN_W{1'b0}};
      den1_q  <= {REM_W{1'b0}};
      den3_q  <= {REM_W{1'b0}};
      quo_q   <= {QUO_W{1'b0}};
      over_q  <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
      done_q  <= 1'b0;
    end else if (start) begin
      rem_q   <= SEED;
      den1_q  <= den_wide;
      den3_q  <= den_wide + {den_wide[REM_W-2:0], 1'b0};
      quo_q   <= {QUO_W{1'b0}};
      over_q  <= (den <= SEED);
      count_q <= COUNT_LOAD;
      done_q  <= 1'b0;
    end else if (count_q != {COUNT_W{1'b0}}) begin
      rem_q   <= rem_next;
      quo_q   <= {quo_q[QUO_W-3:0], digit};
      count_q <= count_q - COUNT_ONE;
      done_q  <= (count_q == COUNT_ONE);
    end else begin
      done_q <= 1'b0;
    end
  end

  assign busy = (count_q != {COUNT_W{1'b0}});
  assign done = done_q;
  assign quo  = over_q ? {QUO_W{1'b1}} : quo_q;

endmodule
