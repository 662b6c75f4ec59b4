module rpk_dma_cmd_mux #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s0_valid,
    output wire             s0_ready,
    input  wire [WIDTH-1:0] s0_data,
    input  wire             s1_valid,
    output wire             s1_ready,
    input  wire [WIDTH-1:0] s1_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg  lock_reg;
  reg  lock_sel_reg;
  wire sel;

  // a presented command keeps its source until accepted
  assign sel = lock_reg ? lock_sel_reg : !s0_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg     <= 1'b0;
      lock_sel_reg <= 1'b0;
    end else begin
      lock_reg     <= m_valid && !m_ready;
      lock_sel_reg <= sel;
    end
  end

  assign m_valid  = sel ? s1_valid : s0_valid;
  assign m_data   = sel ? s1_data : s0_data;
  assign s0_ready = m_ready && !sel;
  assign s1_ready = m_ready && sel;

endmodule
