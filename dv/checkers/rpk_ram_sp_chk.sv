module rpk_ram_sp_chk #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     en,
    input wire                     we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire                     valid
);

  localparam [$clog2(DEPTH):0] LIMIT = DEPTH;

  reg past_read_reg;
  reg past_rst_n_reg;

  always @(posedge clk) begin
    past_read_reg  <= rst_n && en && !we;
    past_rst_n_reg <= rst_n;
  end

  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) en |-> ({1'b0, addr} < LIMIT))
  else $error("ram_sp_chk: address out of range");

  a_valid_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) past_rst_n_reg |-> (valid == past_read_reg))
  else $error("ram_sp_chk: valid differs from a read in the previous cycle");

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({en, we}))
  else $error("ram_sp_chk: unknown enable");

endmodule

bind rpk_ram_sp rpk_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .en   (en),
    .we   (we),
    .addr (addr),
    .valid(valid)
);
