module tb_common (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ram_zeroize,
    input  wire        ram_flop_en,
    input  wire        ram_flop_we,
    input  wire [11:0] ram_flop_addr,
    input  wire [71:0] ram_flop_wdata,
    output wire [71:0] ram_flop_rdata,
    output wire        ram_flop_valid,
    input  wire        ram_macro_en,
    input  wire        ram_macro_we,
    input  wire [11:0] ram_macro_addr,
    input  wire [71:0] ram_macro_wdata,
    output wire [71:0] ram_macro_rdata,
    output wire        ram_macro_valid,
    input  wire        ram_deep_en,
    input  wire        ram_deep_we,
    input  wire [11:0] ram_deep_addr,
    input  wire [71:0] ram_deep_wdata,
    output wire [71:0] ram_deep_rdata,
    output wire        ram_deep_valid,
    input  wire        fifo_small_flush,
    input  wire        fifo_small_zeroize,
    output wire        fifo_small_zeroize_busy,
    input  wire        fifo_small_s_valid,
    output wire        fifo_small_s_ready,
    input  wire [71:0] fifo_small_s_data,
    output wire        fifo_small_m_valid,
    input  wire        fifo_small_m_ready,
    output wire [71:0] fifo_small_m_data,
    output wire [11:0] fifo_small_count,
    input  wire        fifo_odd_flush,
    input  wire        fifo_odd_zeroize,
    output wire        fifo_odd_zeroize_busy,
    input  wire        fifo_odd_s_valid,
    output wire        fifo_odd_s_ready,
    input  wire [71:0] fifo_odd_s_data,
    output wire        fifo_odd_m_valid,
    input  wire        fifo_odd_m_ready,
    output wire [71:0] fifo_odd_m_data,
    output wire [11:0] fifo_odd_count,
    input  wire        fifo_large_flush,
    input  wire        fifo_large_zeroize,
    output wire        fifo_large_zeroize_busy,
    input  wire        fifo_large_s_valid,
    output wire        fifo_large_s_ready,
    input  wire [71:0] fifo_large_s_data,
    output wire        fifo_large_m_valid,
    input  wire        fifo_large_m_ready,
    output wire [71:0] fifo_large_m_data,
    output wire [11:0] fifo_large_count,
    input  wire        fifo_vote_flush,
    input  wire        fifo_vote_zeroize,
    output wire        fifo_vote_zeroize_busy,
    input  wire        fifo_vote_s_valid,
    output wire        fifo_vote_s_ready,
    input  wire [71:0] fifo_vote_s_data,
    output wire        fifo_vote_m_valid,
    input  wire        fifo_vote_m_ready,
    output wire [71:0] fifo_vote_m_data,
    output wire [11:0] fifo_vote_count,
    output wire        fifo_vote_fault,
    input  wire [63:0] enc_data,
    output wire [71:0] enc_code,
    input  wire [71:0] dec_code,
    output wire [63:0] dec_data,
    output wire [71:0] dec_code_fixed,
    output wire        dec_single,
    output wire        dec_double
);

  wire [15:0] ram_flop_rdata_raw;

  rpk_ram_sp #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_ram_flop (
      .clk  (clk),
      .rst_n(rst_n),
      .zeroize(ram_zeroize),
      .en   (ram_flop_en),
      .we   (ram_flop_we),
      .addr (ram_flop_addr[5:0]),
      .wdata(ram_flop_wdata[15:0]),
      .rdata(ram_flop_rdata_raw),
      .valid(ram_flop_valid)
  );

  assign ram_flop_rdata = {{56{1'b0}}, ram_flop_rdata_raw};

  wire [71:0] ram_macro_rdata_raw;

  rpk_ram_sp #(
      .WIDTH(72),
      .DEPTH(2048)
  ) u_ram_macro (
      .clk  (clk),
      .rst_n(rst_n),
      .zeroize(ram_zeroize),
      .en   (ram_macro_en),
      .we   (ram_macro_we),
      .addr (ram_macro_addr[10:0]),
      .wdata(ram_macro_wdata[71:0]),
      .rdata(ram_macro_rdata_raw),
      .valid(ram_macro_valid)
  );

  assign ram_macro_rdata = ram_macro_rdata_raw;

  wire [71:0] ram_deep_rdata_raw;

  rpk_ram_sp #(
      .WIDTH(72),
      .DEPTH(4096)
  ) u_ram_deep (
      .clk  (clk),
      .rst_n(rst_n),
      .zeroize(ram_zeroize),
      .en   (ram_deep_en),
      .we   (ram_deep_we),
      .addr (ram_deep_addr[11:0]),
      .wdata(ram_deep_wdata[71:0]),
      .rdata(ram_deep_rdata_raw),
      .valid(ram_deep_valid)
  );

  assign ram_deep_rdata = ram_deep_rdata_raw;

  wire [15:0] fifo_small_m_data_raw;
  wire [ 3:0] fifo_small_count_raw;
  wire        unused_fifo_small_fault;

  rpk_fifo #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_fifo_small (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (fifo_small_flush),
      .zeroize     (fifo_small_zeroize),
      .zeroize_busy(fifo_small_zeroize_busy),
      .s_valid     (fifo_small_s_valid),
      .s_ready     (fifo_small_s_ready),
      .s_data      (fifo_small_s_data[15:0]),
      .m_valid     (fifo_small_m_valid),
      .m_ready     (fifo_small_m_ready),
      .m_data      (fifo_small_m_data_raw),
      .count       (fifo_small_count_raw),
      .fault       (unused_fifo_small_fault)
  );

  assign fifo_small_m_data = {{56{1'b0}}, fifo_small_m_data_raw};
  assign fifo_small_count  = {{8{1'b0}}, fifo_small_count_raw};

  wire [7:0] fifo_odd_m_data_raw;
  wire [2:0] fifo_odd_count_raw;
  wire        unused_fifo_odd_fault;

  rpk_fifo #(
      .WIDTH(8),
      .DEPTH(5)
  ) u_fifo_odd (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (fifo_odd_flush),
      .zeroize     (fifo_odd_zeroize),
      .zeroize_busy(fifo_odd_zeroize_busy),
      .s_valid     (fifo_odd_s_valid),
      .s_ready     (fifo_odd_s_ready),
      .s_data      (fifo_odd_s_data[7:0]),
      .m_valid     (fifo_odd_m_valid),
      .m_ready     (fifo_odd_m_ready),
      .m_data      (fifo_odd_m_data_raw),
      .count       (fifo_odd_count_raw),
      .fault       (unused_fifo_odd_fault)
  );

  assign fifo_odd_m_data = {{64{1'b0}}, fifo_odd_m_data_raw};
  assign fifo_odd_count  = {{9{1'b0}}, fifo_odd_count_raw};

  wire [71:0] fifo_large_m_data_raw;
  wire [11:0] fifo_large_count_raw;
  wire        unused_fifo_large_fault;

  rpk_fifo #(
      .WIDTH(72),
      .DEPTH(2048)
  ) u_fifo_large (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (fifo_large_flush),
      .zeroize     (fifo_large_zeroize),
      .zeroize_busy(fifo_large_zeroize_busy),
      .s_valid     (fifo_large_s_valid),
      .s_ready     (fifo_large_s_ready),
      .s_data      (fifo_large_s_data[71:0]),
      .m_valid     (fifo_large_m_valid),
      .m_ready     (fifo_large_m_ready),
      .m_data      (fifo_large_m_data_raw),
      .count       (fifo_large_count_raw),
      .fault       (unused_fifo_large_fault)
  );

  assign fifo_large_m_data = fifo_large_m_data_raw;
  assign fifo_large_count  = fifo_large_count_raw;

  wire [7:0] fifo_vote_m_data_raw;
  wire [2:0] fifo_vote_count_raw;

  rpk_fifo #(
      .WIDTH(8),
      .DEPTH(5),
      .VOTE (1)
  ) u_fifo_vote (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (fifo_vote_flush),
      .zeroize     (fifo_vote_zeroize),
      .zeroize_busy(fifo_vote_zeroize_busy),
      .s_valid     (fifo_vote_s_valid),
      .s_ready     (fifo_vote_s_ready),
      .s_data      (fifo_vote_s_data[7:0]),
      .m_valid     (fifo_vote_m_valid),
      .m_ready     (fifo_vote_m_ready),
      .m_data      (fifo_vote_m_data_raw),
      .count       (fifo_vote_count_raw),
      .fault       (fifo_vote_fault)
  );

  assign fifo_vote_m_data = {{64{1'b0}}, fifo_vote_m_data_raw};
  assign fifo_vote_count  = {{9{1'b0}}, fifo_vote_count_raw};

  rpk_secded_enc u_enc (
      .data(enc_data),
      .code(enc_code)
  );

  rpk_secded_dec u_dec (
      .code      (dec_code),
      .data      (dec_data),
      .code_fixed(dec_code_fixed),
      .single_err(dec_single),
      .double_err(dec_double)
  );

endmodule
