`include "rpk_defs.vh"

module rpk_dma (
    input  wire                              clk,
    input  wire                              rst_n,
    output wire [          `RPK_AXI_IDW-1:0] m_axi_awid,
    output wire [           `RPK_AXI_AW-1:0] m_axi_awaddr,
    output wire [                       7:0] m_axi_awlen,
    output wire [                       2:0] m_axi_awsize,
    output wire [                       1:0] m_axi_awburst,
    output wire [                       3:0] m_axi_awcache,
    output wire [                       2:0] m_axi_awprot,
    output wire                              m_axi_awvalid,
    input  wire                              m_axi_awready,
    output wire [           `RPK_AXI_DW-1:0] m_axi_wdata,
    output wire [           `RPK_AXI_SW-1:0] m_axi_wstrb,
    output wire                              m_axi_wlast,
    output wire                              m_axi_wvalid,
    input  wire                              m_axi_wready,
    input  wire [          `RPK_AXI_IDW-1:0] m_axi_bid,
    input  wire [                       1:0] m_axi_bresp,
    input  wire                              m_axi_bvalid,
    output wire                              m_axi_bready,
    output wire [          `RPK_AXI_IDW-1:0] m_axi_arid,
    output wire [           `RPK_AXI_AW-1:0] m_axi_araddr,
    output wire [                       7:0] m_axi_arlen,
    output wire [                       2:0] m_axi_arsize,
    output wire [                       1:0] m_axi_arburst,
    output wire [                       3:0] m_axi_arcache,
    output wire [                       2:0] m_axi_arprot,
    output wire                              m_axi_arvalid,
    input  wire                              m_axi_arready,
    input  wire [          `RPK_AXI_IDW-1:0] m_axi_rid,
    input  wire [           `RPK_AXI_DW-1:0] m_axi_rdata,
    input  wire [                       1:0] m_axi_rresp,
    input  wire                              m_axi_rlast,
    input  wire                              m_axi_rvalid,
    output wire                              m_axi_rready,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_base,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_limit,
    input  wire                              rdc_valid,
    output wire                              rdc_ready,
    input  wire [           `RPK_RING_W-1:0] rdc_ring,
    input  wire [           `RPK_AXI_AW-1:0] rdc_addr,
    input  wire [                      12:0] rdc_bytes,
    input  wire                              rdc_desc,
    input  wire                              rdc_bank,
    input  wire [           `RPK_OPM_AW-1:0] rdc_word,
    input  wire                              rdc_le,
    input  wire [           `RPK_SLOT_W-1:0] rdc_tag,
    output wire                              rdr_valid,
    output wire [                       1:0] rdr_err,
    output wire [           `RPK_SLOT_W-1:0] rdr_tag,
    output wire                              rdd_valid,
    output wire [           `RPK_AXI_DW-1:0] rdd_data,
    output wire                              rd_ar_fire,
    output wire [           `RPK_SLOT_W-1:0] rd_ar_tag,
    input  wire                              wrc_valid,
    output wire                              wrc_ready,
    input  wire [           `RPK_RING_W-1:0] wrc_ring,
    input  wire [           `RPK_AXI_AW-1:0] wrc_addr,
    input  wire [                      12:0] wrc_bytes,
    input  wire                              wrc_le,
    input  wire                              wrc_kind,
    input  wire                              wrc_kind_n,
    input  wire [           `RPK_AXI_DW-1:0] wrc_record,
    input  wire                              wrc_bank,
    input  wire                              wrc_bank_n,
    input  wire [           `RPK_OPM_AW-1:0] wrc_word,
    input  wire [           `RPK_GATE_W-1:0] wrc_gate,
    input  wire [           `RPK_GATE_W-1:0] wrc_gate_n,
    input  wire                              wrc_keep,
    input  wire                              wrc_keep_n,
    input  wire [           `RPK_SLOT_W-1:0] wrc_tag,
    output wire                              wrr_valid,
    output wire [                       1:0] wrr_err,
    output wire [           `RPK_SLOT_W-1:0] wrr_tag,
    output wire                              wrr_flush,
    output wire                              wr_aw_fire,
    output wire [           `RPK_SLOT_W-1:0] wr_aw_tag,
    output wire                              d_en,
    output wire                              d_we,
    output wire                              d_bank,
    output wire [           `RPK_OPM_AW-1:0] d_addr,
    output wire [           `RPK_WORD_W-1:0] d_wdata,
    input  wire [           `RPK_CODE_W-1:0] d_rcode,
    input  wire                              flush,
    input  wire                              flush_bad,
    input  wire                              alarm,
    input  wire                              zeroize,
    output wire                              zeroize_busy,
    output wire                              idle,
    output wire                              fault_gate,
    output wire                              fault_state,
    output wire                              fault_counter
);

  localparam [2:0] AXI_SIZE_16 = 3'd4;
  localparam [1:0] AXI_INCR = 2'd1;

  reg                     hold_reg;
  reg                     hold_n_reg;
  reg                     hold_fault_reg;

  wire                    drop;
  wire                    flush_held;
  wire                    drop_t;
  wire                    drop_n;
  wire                    rd_fault_state;
  wire                    wr_fault_state;
  wire                    rd_fault_counter;
  wire                    wr_fault_counter;
  wire                    rd_idle;
  wire                    wr_idle;
  wire                    fill_req;
  wire                    fill_gnt;
  wire                    fill_bank;
  wire [ `RPK_OPM_AW-1:0] fill_addr;
  wire [ `RPK_WORD_W-1:0] fill_data;
  wire                    drain_req;
  wire                    drain_gnt;
  wire                    drain_bank;
  wire [ `RPK_OPM_AW-1:0] drain_addr;
  wire [`RPK_AXI_IDW-1:0] unused_bid;
  wire [`RPK_AXI_IDW-1:0] unused_rid;

  // A flush or zeroize holds until everything issued before it has completed.
  // The hold is kept with a complement that follows its own rail, and either
  // rail that asks for the drop is obeyed.
  // An abort register that disagrees with its parity flushes at once, until
  // the alarm it raises two cycles later zeroizes in its place. An upset that
  // clears the abort thus lets no burst or beat through, and one of the parity
  // copy does not hold the flush against the alarm's zero writes.
  assign flush_held = flush_bad && !alarm;
  assign drop_t = flush || flush_held || zeroize || hold_reg;
  assign drop_n = !flush && !flush_held && !zeroize && hold_n_reg;
  assign drop = drop_t || !drop_n;
  assign fault_state = rd_fault_state || wr_fault_state || hold_fault_reg;
  assign fault_counter = rd_fault_counter || wr_fault_counter;
  assign idle = rd_idle && wr_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg       <= 1'b0;
      hold_n_reg     <= 1'b1;
      hold_fault_reg <= 1'b0;
    end else begin
      hold_reg       <= drop_t && !idle;
      hold_n_reg     <= drop_n || idle;
      hold_fault_reg <= hold_reg == hold_n_reg;
    end
  end

  // fixed address attributes
  assign m_axi_awid    = {`RPK_AXI_IDW{1'b0}};
  assign m_axi_awsize  = AXI_SIZE_16;
  assign m_axi_awburst = AXI_INCR;
  assign m_axi_awcache = 4'h0;
  assign m_axi_awprot  = 3'h0;
  assign m_axi_arid    = {`RPK_AXI_IDW{1'b0}};
  assign m_axi_arsize  = AXI_SIZE_16;
  assign m_axi_arburst = AXI_INCR;
  assign m_axi_arcache = 4'h0;
  assign m_axi_arprot  = 3'h0;
  assign unused_bid    = m_axi_bid;
  assign unused_rid    = m_axi_rid;

  rpk_dma_rd u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .drop         (drop),
      .zeroize      (zeroize),
      .win_base     (win_base),
      .win_limit    (win_limit),
      .rdc_valid    (rdc_valid),
      .rdc_ready    (rdc_ready),
      .rdc_ring     (rdc_ring),
      .rdc_addr     (rdc_addr),
      .rdc_bytes    (rdc_bytes),
      .rdc_desc     (rdc_desc),
      .rdc_bank     (rdc_bank),
      .rdc_word     (rdc_word),
      .rdc_le       (rdc_le),
      .rdc_tag      (rdc_tag),
      .rdr_valid    (rdr_valid),
      .rdr_err      (rdr_err),
      .rdr_tag      (rdr_tag),
      .rdd_valid    (rdd_valid),
      .rdd_data     (rdd_data),
      .rd_ar_fire   (rd_ar_fire),
      .rd_ar_tag    (rd_ar_tag),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .fill_req     (fill_req),
      .fill_gnt     (fill_gnt),
      .fill_bank    (fill_bank),
      .fill_addr    (fill_addr),
      .fill_data    (fill_data),
      .idle         (rd_idle),
      .fault_state  (rd_fault_state),
      .fault_counter(rd_fault_counter)
  );

  rpk_dma_wr u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .drop         (drop),
      .drop_n       (drop_n),
      .zeroize      (zeroize),
      .win_base     (win_base),
      .win_limit    (win_limit),
      .wrc_valid    (wrc_valid),
      .wrc_ready    (wrc_ready),
      .wrc_ring     (wrc_ring),
      .wrc_addr     (wrc_addr),
      .wrc_bytes    (wrc_bytes),
      .wrc_le       (wrc_le),
      .wrc_kind     (wrc_kind),
      .wrc_kind_n   (wrc_kind_n),
      .wrc_record   (wrc_record),
      .wrc_bank     (wrc_bank),
      .wrc_bank_n   (wrc_bank_n),
      .wrc_word     (wrc_word),
      .wrc_gate     (wrc_gate),
      .wrc_gate_n   (wrc_gate_n),
      .wrc_keep     (wrc_keep),
      .wrc_keep_n   (wrc_keep_n),
      .wrc_tag      (wrc_tag),
      .wrr_valid    (wrr_valid),
      .wrr_err      (wrr_err),
      .wrr_tag      (wrr_tag),
      .wrr_flush    (wrr_flush),
      .wr_aw_fire   (wr_aw_fire),
      .wr_aw_tag    (wr_aw_tag),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .drain_req    (drain_req),
      .drain_gnt    (drain_gnt),
      .drain_bank   (drain_bank),
      .drain_addr   (drain_addr),
      .d_rcode      (d_rcode),
      .fault_gate   (fault_gate),
      .fault_state  (wr_fault_state),
      .fault_counter(wr_fault_counter),
      .zeroize_busy (zeroize_busy),
      .idle         (wr_idle)
  );

  rpk_dma_opm_arb u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .fill_req  (fill_req),
      .fill_gnt  (fill_gnt),
      .fill_bank (fill_bank),
      .fill_addr (fill_addr),
      .fill_data (fill_data),
      .drain_req (drain_req),
      .drain_gnt (drain_gnt),
      .drain_bank(drain_bank),
      .drain_addr(drain_addr),
      .d_en      (d_en),
      .d_we      (d_we),
      .d_bank    (d_bank),
      .d_addr    (d_addr),
      .d_wdata   (d_wdata)
  );

endmodule
