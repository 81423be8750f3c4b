// Snapshot coherence properties

module zr_upd_snap_prop (
    clk,
    rst_n,
    csr_snap,
    csr_tap_addr,
    taps,
    upd_tap_rdata,
    upd_snap_seq
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"
  `include "zr_taps.vh"

  localparam int ADDR_W = 7;
  localparam int SEQ_W = 16;
  localparam int BW_W = 4;

  input logic clk;
  input logic rst_n;
  input logic csr_snap;
  input logic [ADDR_W-1:0] csr_tap_addr;
  input logic [ZR_TAPBUS_W-1:0] taps;
  input logic [ZR_COEF_W-1:0] upd_tap_rdata;
  input logic [SEQ_W-1:0] upd_snap_seq;

  // Copy every coefficient on a snapshot command
  logic [ZR_TAPBUS_W-1:0] shadow;
  logic [SEQ_W-1:0] snap_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow     <= '0;
      snap_count <= '0;
    end else if (csr_snap) begin
      shadow     <= taps;
      snap_count <= snap_count + 1'b1;
    end
  end

  // Keep the previous cycle for the step properties
  logic past_ok;
  logic past_snap;
  logic [ADDR_W-1:0] past_addr;
  logic [ZR_COEF_W-1:0] past_rdata;
  logic [SEQ_W-1:0] past_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      past_ok <= 1'b0;
    end else begin
      past_ok <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    past_snap  <= csr_snap;
    past_addr  <= csr_tap_addr;
    past_rdata <= upd_tap_rdata;
    past_seq   <= upd_snap_seq;
  end

  // Read data is the addressed coefficient of the last snapshot
  for (genvar c = 0; c < ZR_NCOEF; c++) begin : g_coef
    localparam int SHIFT = ZR_TAP_FRAC - int'(ZR_TAP_BW[BW_W*c+:BW_W]);

    wire [ ZR_TAP_W-1:0] shadow_re = shadow[ZR_COEF_W*c+:ZR_TAP_W];
    wire [ ZR_TAP_W-1:0] shadow_im = shadow[ZR_COEF_W*c+ZR_TAP_W+:ZR_TAP_W];
    wire [ZR_COEF_W-1:0] expect_rdata = {shadow_im << SHIFT, shadow_re << SHIFT};

    always_comb begin
      if (rst_n && (csr_tap_addr == ADDR_W'(c))) begin
        a_read_snapshot : assert (upd_tap_rdata == expect_rdata);
      end
    end
  end

  always_comb begin
    if (rst_n && (csr_tap_addr >= ADDR_W'(ZR_NCOEF))) begin
      a_read_outside : assert (upd_tap_rdata == '0);
    end
  end

  // Read data only moves after a snapshot command
  always_comb begin
    if (rst_n && past_ok && (csr_tap_addr == past_addr) && !past_snap) begin
      a_read_stable : assert (upd_tap_rdata == past_rdata);
    end
  end

  // Sequence number counts the commands one for one
  always_comb begin
    if (rst_n) begin
      a_seq_count : assert (upd_snap_seq == snap_count);
    end
  end

  always_comb begin
    if (rst_n && past_ok) begin
      a_seq_step : assert (upd_snap_seq == past_seq + SEQ_W'(past_snap));
    end
  end

  // Reach a read that changes with a snapshot
  always_comb begin
    if (rst_n) begin
      c_read_new :
      cover (past_ok && past_snap && (csr_tap_addr == past_addr) && (upd_tap_rdata != past_rdata));
      c_seq_two : cover (upd_snap_seq == SEQ_W'(2));
    end
  end

endmodule
