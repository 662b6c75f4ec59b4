`include "rpk_defs.vh"

module rpk_formal_gate (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   closed,
    input logic                   drop,
    input logic                   zeroize,
    input logic                   slot_fire,
    input logic                   slot_first,
    input logic                   slot_second,
    input logic                   slot_read,
    input logic [`RPK_WORD_W-1:0] slot_literal,
    input logic [`RPK_AXI_SW-1:0] slot_strb,
    input logic                   slot_last,
    input logic                   slot_burst_first,
    input logic                   slot_cmd_first,
    input logic                   slot_kind,
    input logic                   slot_kind_n,
    input logic                   slot_keep,
    input logic [`RPK_GATE_W-1:0] slot_gate,
    input logic [`RPK_GATE_W-1:0] slot_gate_n,
    input logic [            2:0] slot_pad,
    input logic                   slot_le,
    input logic [`RPK_CODE_W-1:0] d_rcode,
    input logic                   place_push,
    input logic                   place_record,
    input logic                   place_bank,
    input logic                   place_le,
    input logic [`RPK_OPM_AW-1:0] place_start,
    input logic [           10:0] place_words,
    input logic [            9:0] place_beats,
    input logic                   aw_credit,
    input logic                   m_axi_wready
);

  localparam logic [`RPK_GATE_W-1:0] OPEN = `RPK_GATE_OPEN;

  logic                   init_reg = 1'b1;
  logic                   closed_reg;

  logic                   beat_room;
  logic                   place_room;
  logic                   burst_start;
  logic [`RPK_AXI_DW-1:0] m_axi_wdata;
  logic [`RPK_AXI_SW-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_wvalid;
  logic                   mark_valid;
  logic                   mark_int;
  logic                   mark_kill;
  logic                   fault_gate;
  logic                   fault_state;
  logic                   fault_counter;
  logic                   zeroize_busy;
  logic                   busy;

  // reset in the first cycle
  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      assume (!rst_n);
    end
  end

  // write data path of one job whose gate stays closed, chosen during reset
  always @(posedge clk) begin
    if (!rst_n) begin
      closed_reg <= closed;
    end
  end

  always @(posedge clk) begin
    if (closed_reg) begin
      assume (!slot_kind && slot_kind_n && !((slot_gate == OPEN) && (slot_gate_n == ~OPEN)));
    end
  end

  rpk_dma_wr_data u_wr_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .drop              (drop),
      .drop_n            (!drop),
      .zeroize           (zeroize),
      .slot_fire         (slot_fire),
      .slot_first        (slot_first),
      .slot_second       (slot_second),
      .slot_read         (slot_read),
      .slot_literal      (slot_literal),
      .slot_strb         (slot_strb),
      .slot_last         (slot_last),
      .slot_last_n       (!slot_last),
      .slot_last_t       (slot_last),
      .slot_burst_first  (slot_burst_first),
      .slot_burst_first_n(!slot_burst_first),
      .slot_burst_first_t(slot_burst_first),
      .slot_cmd_first    (slot_cmd_first),
      .slot_cmd_first_n  (!slot_cmd_first),
      .slot_kind         (slot_kind),
      .slot_kind_n       (slot_kind_n),
      .slot_keep         (slot_keep),
      .slot_gate         (slot_gate),
      .slot_gate_n       (slot_gate_n),
      .slot_pad          (slot_pad),
      .slot_le           (slot_le),
      .d_rcode           (d_rcode),
      .place_push        (place_push),
      .place_record      (place_record),
      .place_bank        (place_bank),
      .place_le          (place_le),
      .place_start       (place_start),
      .place_words       (place_words),
      .place_beats       (place_beats),
      .place_room        (place_room),
      .beat_room         (beat_room),
      .aw_credit         (aw_credit),
      .burst_start       (burst_start),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .mark_valid        (mark_valid),
      .mark_int          (mark_int),
      .mark_kill         (mark_kill),
      .fault_gate        (fault_gate),
      .fault_state       (fault_state),
      .fault_counter     (fault_counter),
      .zeroize_busy      (zeroize_busy),
      .busy              (busy)
  );

  // voted copies agree without upsets, which also keeps the induction small
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!u_wr_data.line_bad && !u_wr_data.marks_bad && !u_wr_data.beat_fault && !u_wr_data.place_fault);
      assert ((u_wr_data.w_valid_reg != u_wr_data.w_valid_n_reg) && (u_wr_data.w_valid_reg == u_wr_data.w_valid_t_reg));
    end
  end

  // a field beat presented behind a gate that is not open carries no data
  always @(posedge clk) begin
    if (rst_n && m_axi_wvalid && !u_wr_data.w_kind_reg && u_wr_data.w_kind_n_reg &&
        !((u_wr_data.w_gate_reg == OPEN) && (u_wr_data.w_gate_n_reg == ~OPEN))) begin
      assert ((m_axi_wdata == {`RPK_AXI_DW{1'b0}}) || (m_axi_wstrb == {`RPK_AXI_SW{1'b0}}));
    end
  end

  // every beat of the closed job
  always @(posedge clk) begin
    if (rst_n && closed_reg && m_axi_wvalid) begin
      assert ((m_axi_wdata == {`RPK_AXI_DW{1'b0}}) || (m_axi_wstrb == {`RPK_AXI_SW{1'b0}}));
    end
  end

endmodule
