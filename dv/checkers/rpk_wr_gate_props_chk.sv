`include "rpk_defs.vh"

module rpk_wr_gate_props_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   m_axi_wvalid,
    input logic [`RPK_AXI_DW-1:0] m_axi_wdata,
    input logic [`RPK_AXI_SW-1:0] m_axi_wstrb,
    input logic                   w_kind_reg,
    input logic                   w_kind_n_reg,
    input logic [`RPK_GATE_W-1:0] w_gate_reg,
    input logic [`RPK_GATE_W-1:0] w_gate_n_reg
);

  localparam logic [`RPK_GATE_W-1:0] OPEN = `RPK_GATE_OPEN;

  logic field;
  logic gate_open;

  assign field = !w_kind_reg && w_kind_n_reg;
  assign gate_open = (w_gate_reg == OPEN) && (w_gate_n_reg == ~OPEN);

  a_closed_beat_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && field && !gate_open |->
                   (m_axi_wdata == '0) || (m_axi_wstrb == '0))
  else $error("field beat with data behind a closed release gate");

endmodule

bind rpk_dma_wr_data rpk_wr_gate_props_chk u_wr_gate_props_chk (.*);
