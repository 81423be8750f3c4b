// FEC port continuity proof top

module zr_fec_fv (
    clk,
    rst_n,
    adc_xi,
    adc_xq,
    adc_yi,
    adc_yq,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot
);

  `include "zr_params.vh"
  `include "zr_cfg.vh"

  localparam int IDX_W = ZR_IDX_W;
  localparam int INDEX_LIMIT_W = 62;
  localparam [IDX_W-1:0] LANES = IDX_W'(ZR_LANES);

  input logic clk;
  input logic rst_n;
  input logic [ZR_SMPS*ZR_ADC_W-1:0] adc_xi;
  input logic [ZR_SMPS*ZR_ADC_W-1:0] adc_xq;
  input logic [ZR_SMPS*ZR_ADC_W-1:0] adc_yi;
  input logic [ZR_SMPS*ZR_ADC_W-1:0] adc_yq;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [11:0] paddr;
  input logic [31:0] pwdata;
  input logic [3:0] pstrb;
  input logic [2:0] pprot;

  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic fec_vld;
  logic [IDX_W-1:0] fec_idx;
  logic [ZR_LANES*ZR_HARD_W-1:0] fec_x_hard;
  logic [ZR_LANES*4*ZR_LLR_W-1:0] fec_x_llr;
  logic [ZR_LANES*ZR_HARD_W-1:0] fec_y_hard;
  logic [ZR_LANES*4*ZR_LLR_W-1:0] fec_y_llr;
  logic [ZR_SYN_W-1:0] syn_phase;
  logic syn_stb;
  logic irq;

  zr_top u_top (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc_xi    (adc_xi),
      .adc_xq    (adc_xq),
      .adc_yi    (adc_yi),
      .adc_yq    (adc_yq),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .pready    (pready),
      .prdata    (prdata),
      .pslverr   (pslverr),
      .fec_vld   (fec_vld),
      .fec_idx   (fec_idx),
      .fec_x_hard(fec_x_hard),
      .fec_x_llr (fec_x_llr),
      .fec_y_hard(fec_y_hard),
      .fec_y_llr (fec_y_llr),
      .syn_phase (syn_phase),
      .syn_stb   (syn_stb),
      .irq       (irq)
  );

  // Start in reset, then let reset fall and rise at will
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) begin
      m_reset : assume (!rst_n);
    end
  end

  // Previous port values, and whether a reset was seen since them
  logic past_vld;
  logic [IDX_W-1:0] past_idx;
  logic past_rst_n;

  always_ff @(posedge clk) begin
    past_vld   <= fec_vld;
    past_idx   <= fec_idx;
    past_rst_n <= rst_n;
  end

  // Stay inside the first 2^62 symbols so that the index never wraps
  always_comb begin
    m_index_range : assume (fec_idx[IDX_W-1:INDEX_LIMIT_W] == '0);
  end

  // Valid never falls between resets
  always_comb begin
    if (!first && rst_n && past_rst_n && past_vld) begin
      a_vld_stays : assert (fec_vld);
    end
  end

  // The index steps by the lane count in every valid cycle
  always_comb begin
    if (!first && rst_n && past_rst_n && past_vld) begin
      a_idx_step : assert (fec_idx == past_idx + LANES);
    end
  end

  // The first valid beat carries index 0
  always_comb begin
    if (!first && rst_n && past_rst_n && !past_vld && fec_vld) begin
      a_idx_first : assert (fec_idx == '0);
    end
  end

  // Reach a commit and a reacquisition at the FEC port
  wire [ZR_SB_W-1:0] out_sb = u_top.dmap_sb;

  always_comb begin
    if (!first && rst_n) begin
      c_first : cover (past_vld && fec_vld && (fec_idx == LANES));
      c_commit : cover (fec_vld && out_sb[ZR_SB_VLD] && out_sb[ZR_SB_CMT]);
      c_reacq : cover (fec_vld && out_sb[ZR_SB_VLD] && out_sb[ZR_SB_REACQ]);
    end
  end

  // Nothing leaves while the block is in reset
  always_comb begin
    if (!rst_n) begin
      a_vld_reset : assert (!fec_vld);
    end
  end

  // Count the edges since reset was released, up to the third
  localparam int RELEASE_EDGES = 3;

  logic [1:0] released;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released <= '0;
    end else if (released != 2'(RELEASE_EDGES)) begin
      released <= released + 1'b1;
    end
  end

  wire running = rst_n && (released == 2'(RELEASE_EDGES));

  // The host port opens, and input beats start, exactly at the third edge
  always_comb begin
    a_ready_release : assert (pready == running);
    a_beat_release : assert (u_top.csr_sb[ZR_SB_VLD] == running);
    if (!running) begin
      a_quiet_release : assert (!irq && !fec_vld);
    end
  end

endmodule
