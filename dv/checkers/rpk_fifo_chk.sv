module rpk_fifo_chk #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 32,
    parameter ZERO_W = WIDTH
) (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       flush,
    input wire                       zeroize,
    input wire                       zeroize_busy,
    input wire                       s_valid,
    input wire                       s_ready,
    input wire [          WIDTH-1:0] s_data,
    input wire                       m_valid,
    input wire                       m_ready,
    input wire [          WIDTH-1:0] m_data,
    input wire [$clog2(DEPTH+1)-1:0] count
);

  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [CNT_W:0] FULL = DEPTH;
  localparam USE_FLOPS = (WIDTH * DEPTH) <= 4096;
  localparam [CNT_W:0] WIPE_BOUND = DEPTH + 2;

  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;
  reg              past_live_reg;
  reg  [  CNT_W:0] expect_count_reg;
  reg  [  CNT_W:0] wipe_cycles_reg;
  wire             empties = !USE_FLOPS && (zeroize || zeroize_busy);
  wire [WIDTH-1:0] cleared;

  genvar k;
  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : gen_cleared
      assign cleared[k] = k < ZERO_W;
    end
  endgenerate

  // count one cycle ahead
  always @(posedge clk) begin
    past_live_reg <= rst_n && !flush && !empties;
    if (!rst_n || !zeroize_busy) begin
      wipe_cycles_reg <= {(CNT_W + 1) {1'b0}};
    end else begin
      wipe_cycles_reg <= wipe_cycles_reg + 1'b1;
    end
    expect_count_reg <= {1'b0, count} + {{CNT_W{1'b0}}, push} - {{CNT_W{1'b0}}, pop};
  end

  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} <= FULL)
  else $error("fifo_chk: count above depth");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready |-> ({1'b0, count} < FULL))
  else $error("fifo_chk: ready while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> (count != {CNT_W{1'b0}}))
  else $error("fifo_chk: valid while empty");

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_live_reg |-> ({1'b0, count} == expect_count_reg))
  else $error("fifo_chk: count does not follow the handshakes");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> (count == {CNT_W{1'b0}}) && !m_valid)
  else $error("fifo_chk: flush left words behind");

  a_m_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready && !flush && !zeroize |=> m_valid && (m_data == $past(
      m_data
  )))
  else $error("fifo_chk: output withdrawn or changed before it was taken");

  a_s_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready && !flush |=> s_valid && (s_data == $past(
      s_data
  )))
  else $error("fifo_chk: input withdrawn or changed before it was accepted");

  a_zeroize_flops :
  assert property (@(posedge clk) disable iff (!rst_n) USE_FLOPS && zeroize |=>
                   ((m_data & cleared) == {WIDTH{1'b0}}) && !zeroize_busy)
  else $error("fifo_chk: data left after a zeroize");

  a_zeroize_ram :
  assert property (@(posedge clk) disable iff (!rst_n) !USE_FLOPS && zeroize |=> !m_valid && (count == {CNT_W{1'b0}}))
  else $error("fifo_chk: ram fifo not emptied by a zeroize");

  a_wipe_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wipe_cycles_reg <= WIPE_BOUND)
  else $error("fifo_chk: zeroize of the ram fifo past its bound");

endmodule

bind rpk_fifo rpk_fifo_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ZERO_W(ZERO_W)
) u_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (flush),
    .zeroize     (zeroize),
    .zeroize_busy(zeroize_busy),
    .s_valid     (s_valid),
    .s_ready     (s_ready),
    .s_data      (s_data),
    .m_valid     (m_valid),
    .m_ready     (m_ready),
    .m_data      (m_data),
    .count       (count)
);
