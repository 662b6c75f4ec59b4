`include "rpk_defs.vh"

module rpk_dma_opm_arb (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   fill_req,
    output wire                   fill_gnt,
    input  wire                   fill_bank,
    input  wire [`RPK_OPM_AW-1:0] fill_addr,
    input  wire [`RPK_WORD_W-1:0] fill_data,
    input  wire                   drain_req,
    output wire                   drain_gnt,
    input  wire                   drain_bank,
    input  wire [`RPK_OPM_AW-1:0] drain_addr,
    output wire                   d_en,
    output wire                   d_we,
    output wire                   d_bank,
    output wire [`RPK_OPM_AW-1:0] d_addr,
    output wire [`RPK_WORD_W-1:0] d_wdata
);

  reg                   last_fill_reg;
  reg                   en_reg;
  reg                   we_reg;
  reg                   bank_reg;
  reg [`RPK_OPM_AW-1:0] addr_reg;
  reg [`RPK_WORD_W-1:0] wdata_reg;

  // round robin, the side not served last wins a tie
  assign fill_gnt  = fill_req && (!drain_req || !last_fill_reg);
  assign drain_gnt = drain_req && (!fill_req || last_fill_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      last_fill_reg <= 1'b0;
      en_reg        <= 1'b0;
      we_reg        <= 1'b0;
    end else begin
      if (fill_gnt || drain_gnt) begin
        last_fill_reg <= fill_gnt;
      end
      en_reg <= fill_gnt || drain_gnt;
      we_reg <= fill_gnt;
    end
  end

  always @(posedge clk) begin
    bank_reg  <= fill_gnt ? fill_bank : drain_bank;
    addr_reg  <= fill_gnt ? fill_addr : drain_addr;
    wdata_reg <= fill_gnt ? fill_data : {`RPK_WORD_W{1'b0}};
  end

  assign d_en    = en_reg;
  assign d_we    = we_reg;
  assign d_bank  = bank_reg;
  assign d_addr  = addr_reg;
  assign d_wdata = wdata_reg;

endmodule
