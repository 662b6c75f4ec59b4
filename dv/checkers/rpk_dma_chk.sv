`include "rpk_defs.vh"

module rpk_dma_chk (
    input wire                              clk,
    input wire                              rst_n,
    input wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_base,
    input wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_limit,
    input wire [           `RPK_AXI_AW-1:0] m_axi_awaddr,
    input wire [                       7:0] m_axi_awlen,
    input wire [                       2:0] m_axi_awsize,
    input wire [                       1:0] m_axi_awburst,
    input wire                              m_axi_awvalid,
    input wire                              m_axi_awready,
    input wire [           `RPK_AXI_DW-1:0] m_axi_wdata,
    input wire [           `RPK_AXI_SW-1:0] m_axi_wstrb,
    input wire                              m_axi_wlast,
    input wire                              m_axi_wvalid,
    input wire                              m_axi_wready,
    input wire                              m_axi_bvalid,
    input wire                              m_axi_bready,
    input wire [           `RPK_AXI_AW-1:0] m_axi_araddr,
    input wire [                       7:0] m_axi_arlen,
    input wire [                       2:0] m_axi_arsize,
    input wire [                       1:0] m_axi_arburst,
    input wire                              m_axi_arvalid,
    input wire                              m_axi_arready,
    input wire                              m_axi_rlast,
    input wire                              m_axi_rvalid,
    input wire                              m_axi_rready,
    input wire                              rdc_valid,
    input wire                              rdc_ready,
    input wire                              rdr_valid,
    input wire                              wrc_valid,
    input wire                              wrc_ready,
    input wire                              wrr_valid,
    input wire [                       1:0] wrr_err,
    input wire                              wrr_flush,
    input wire                              flush,
    input wire                              idle,
    input wire                              rd_issue,
    input wire [           `RPK_RING_W-1:0] rd_ring,
    input wire                              wr_issue,
    input wire [           `RPK_RING_W-1:0] wr_ring,
    input wire                              wr_cmd_valid,
    input wire                              wr_refuse,
    input wire                              drop,
    input wire                              int_push,
    input wire                              int_room,
    input wire                              int_valid,
    input wire                              beat_push,
    input wire                              beat_room,
    input wire [           `RPK_GATE_W-1:0] last_gate,
    input wire [           `RPK_GATE_W-1:0] last_gate_n,
    input wire                              last_kind,
    input wire                              last_kind_n,
    input wire                              last_code_bad,
    input wire                              last_keep,
    input wire                              last_keep_n,
    input wire                              last_int,
    input wire                              last_int_n,
    input wire                              zeroize,
    input wire                              zeroize_busy,
    input wire                              buffers_nonzero,
    input wire                              last_codes_nonzero,
    input wire                              fault_any
);

  localparam CNT_W = 8;
  localparam [CNT_W-1:0] OUT_MAX = `RPK_AXI_MAX_OUTST;

  reg [CNT_W-1:0] rd_out_reg;
  reg [CNT_W-1:0] wr_out_reg;
  reg [CNT_W-1:0] aw_ahead_reg;
  reg w_in_burst_reg;
  reg fault_seen_reg;
  reg [CNT_W-1:0] rd_cmds_reg;
  reg [CNT_W-1:0] wr_cmds_reg;
  reg [`RPK_RING_W-1:0] ar_ring_reg;
  reg [`RPK_RING_W-1:0] aw_ring_reg;
  reg [3:0] aw_len_reg[0:15];
  reg [3:0] aw_wr_ptr_reg;
  reg [3:0] aw_rd_ptr_reg;
  reg [4:0] w_beat_reg;
  reg drop_seen_reg;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire rd_take = rdc_valid && rdc_ready;
  wire wr_take = wrc_valid && wrc_ready;
  wire [`RPK_AXI_AW:0]   ar_end = {1'b0, m_axi_araddr} + {{(`RPK_AXI_AW - 8) {1'b0}}, m_axi_arlen[3:0] + 5'd1, 4'h0};
  wire [`RPK_AXI_AW:0]   aw_end = {1'b0, m_axi_awaddr} + {{(`RPK_AXI_AW - 8) {1'b0}}, m_axi_awlen[3:0] + 5'd1, 4'h0};
  wire [`RPK_AXI_AW-1:0] ar_base = win_base[ar_ring_reg*`RPK_AXI_AW+:`RPK_AXI_AW];
  wire [`RPK_AXI_AW-1:0] ar_limit = win_limit[ar_ring_reg*`RPK_AXI_AW+:`RPK_AXI_AW];
  wire [`RPK_AXI_AW-1:0] aw_base = win_base[aw_ring_reg*`RPK_AXI_AW+:`RPK_AXI_AW];
  wire [`RPK_AXI_AW-1:0] aw_limit = win_limit[aw_ring_reg*`RPK_AXI_AW+:`RPK_AXI_AW];
  wire quiet = !m_axi_awvalid && (wr_out_reg == {CNT_W{1'b0}}) && !wr_cmd_valid && !drop;

  // shadow counters
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_out_reg     <= {CNT_W{1'b0}};
      wr_out_reg     <= {CNT_W{1'b0}};
      aw_ahead_reg   <= {CNT_W{1'b0}};
      w_in_burst_reg <= 1'b0;
      rd_cmds_reg    <= {CNT_W{1'b0}};
      wr_cmds_reg    <= {CNT_W{1'b0}};
      aw_wr_ptr_reg  <= 4'd0;
      aw_rd_ptr_reg  <= 4'd0;
      w_beat_reg     <= 5'd0;
    end else begin
      rd_out_reg <= rd_out_reg + {{(CNT_W - 1) {1'b0}}, ar_fire} - {{(CNT_W - 1) {1'b0}}, r_end};
      wr_out_reg <= wr_out_reg + {{(CNT_W - 1) {1'b0}}, aw_fire} - {{(CNT_W - 1) {1'b0}}, b_fire};
      aw_ahead_reg <= aw_ahead_reg + {{(CNT_W - 1) {1'b0}}, aw_fire} -
                      {{(CNT_W - 1) {1'b0}}, w_fire && !w_in_burst_reg};
      rd_cmds_reg  <= rd_cmds_reg + {{(CNT_W - 1) {1'b0}}, rd_take} - {{(CNT_W - 1) {1'b0}}, rdr_valid};
      wr_cmds_reg  <= wr_cmds_reg + {{(CNT_W - 1) {1'b0}}, wr_take} - {{(CNT_W - 1) {1'b0}}, wrr_valid};
      if (w_fire) begin
        w_in_burst_reg <= !m_axi_wlast;
        w_beat_reg     <= m_axi_wlast ? 5'd0 : w_beat_reg + 5'd1;
        if (m_axi_wlast) begin
          aw_rd_ptr_reg <= aw_rd_ptr_reg + 4'd1;
        end
      end
      if (aw_fire) begin
        aw_wr_ptr_reg <= aw_wr_ptr_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (aw_fire) begin
      aw_len_reg[aw_wr_ptr_reg] <= m_axi_awlen[3:0];
    end
    if (rd_issue) begin
      ar_ring_reg <= rd_ring;
    end
    if (wr_issue) begin
      aw_ring_reg <= wr_ring;
    end
  end

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
                   !m_axi_rready && !m_axi_bready && !rdc_ready && !wrc_ready)
  else $error("dma_chk: valid or ready high in reset");

  a_bready :
  assert property (@(posedge clk) rst_n |-> m_axi_bready)
  else $error("dma_chk: bready low outside reset");

  // handshakes hold
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("dma_chk: read address withdrawn or changed");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("dma_chk: write address withdrawn or changed");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("dma_chk: write data withdrawn or changed");

  // burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   (m_axi_arlen[7:4] == 4'h0) && (m_axi_araddr[3:0] == 4'h0) &&
                   (m_axi_arsize == 3'd4) && (m_axi_arburst == 2'd1))
  else $error("dma_chk: read burst shape");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   (m_axi_awlen[7:4] == 4'h0) && (m_axi_awaddr[3:0] == 4'h0) &&
                   (m_axi_awsize == 3'd4) && (m_axi_awburst == 2'd1))
  else $error("dma_chk: write burst shape");

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   ({2'b00, m_axi_araddr[11:0]} + {5'b00000, m_axi_arlen[3:0] + 5'd1, 4'h0} <= 14'd4096))
  else $error("dma_chk: read burst crosses 4 KiB");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   ({2'b00, m_axi_awaddr[11:0]} + {5'b00000, m_axi_awlen[3:0] + 5'd1, 4'h0} <= 14'd4096))
  else $error("dma_chk: write burst crosses 4 KiB");

  // windows
  a_ar_window :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
                   (m_axi_araddr >= ar_base) && (ar_end <= {1'b0, ar_limit}))
  else $error("dma_chk: read burst outside its ring's window");

  a_aw_window :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
                   (m_axi_awaddr >= aw_base) && (aw_end <= {1'b0, aw_limit}))
  else $error("dma_chk: write burst outside its ring's window");

  // outstanding limits
  a_rd_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out_reg <= OUT_MAX)
  else $error("dma_chk: more than eight reads outstanding");

  a_wr_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out_reg <= OUT_MAX)
  else $error("dma_chk: more than eight writes outstanding");

  // write data follows its address and ends on the burst's last beat
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !w_in_burst_reg |->
                   aw_ahead_reg != {CNT_W{1'b0}})
  else $error("dma_chk: write data ahead of its address");

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && (aw_ahead_reg != {CNT_W{1'b0}} || w_in_burst_reg) |->
                   m_axi_wlast == (w_beat_reg[3:0] == aw_len_reg[aw_rd_ptr_reg]))
  else $error("dma_chk: wlast on the wrong beat");

  // a drop met by a write command still to be answered
  always @(posedge clk) begin
    if (!rst_n) begin
      drop_seen_reg <= 1'b0;
    end else if (drop) begin
      drop_seen_reg <= 1'b1;
    end else if (wr_cmds_reg == {CNT_W{1'b0}}) begin
      drop_seen_reg <= 1'b0;
    end
  end

  // after a fault of the DMA's own marks or the alarm, a split mark may stop beats by itself
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_seen_reg <= 1'b0;
    end else if (fault_any) begin
      fault_seen_reg <= 1'b1;
    end
  end

  // a response reports the flush only after one, and with a bus error
  a_flush_mark :
  assert property (@(posedge clk) disable iff (!rst_n || fault_seen_reg || fault_any) wrr_valid && wrr_flush |->
                   (drop_seen_reg || drop) && (wrr_err == `RPK_DERR_BUS))
  else $error("dma_chk: write response marked flushed without a flush or a bus error");

  // flush, also the one that a mismatch of the engine abort asks for
  a_flush_no_issue :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !rd_issue && !wr_issue)
  else $error("dma_chk: address issued during a flush");

  a_flush_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      drop
  ) && m_axi_wvalid && !$past(
      m_axi_wvalid && !m_axi_wready
  ) |-> (m_axi_wstrb == {`RPK_AXI_SW{1'b0}}) && (m_axi_wdata == {`RPK_AXI_DW{1'b0}}))
  else $error("dma_chk: write beat with data after a flush");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |->
                   (rd_out_reg == {CNT_W{1'b0}}) && (wr_out_reg == {CNT_W{1'b0}}) &&
                   !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else $error("dma_chk: idle with a transaction outstanding");

  // responses never outrun commands
  a_rd_responses :
  assert property (@(posedge clk) disable iff (!rst_n) rdr_valid |-> rd_cmds_reg != {CNT_W{1'b0}})
  else $error("dma_chk: read response without a command");

  a_wr_responses :
  assert property (@(posedge clk) disable iff (!rst_n) wrr_valid |-> wr_cmds_reg != {CNT_W{1'b0}})
  else $error("dma_chk: write response without a command");

  // first write address two cycles after a command taken while quiet
  a_aw_delay_early :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take && quiet |=> !m_axi_awvalid)
  else $error("dma_chk: write address before its delay");

  a_aw_delay :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take && quiet ##1 (!wr_refuse && !drop) |=> m_axi_awvalid)
  else $error("dma_chk: write address later than RPK_WR_AW_DELAY");

  // internal queues sized by the outstanding limit
  a_int_room :
  assert property (@(posedge clk) disable iff (!rst_n) int_push |-> int_room)
  else $error("dma_chk: burst mark queue overflow");

  a_int_valid :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> int_valid)
  else $error("dma_chk: write response ahead of its last beat");

  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n) beat_push |-> beat_room)
  else $error("dma_chk: beat queue overflow");

  // the last register decides: data leaves only for a record pair or a field
  // pair with the open code, and never with a bad syndrome
  a_gate_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && (m_axi_wdata != {`RPK_AXI_DW{1'b0}}) |->
                   (last_kind && !last_kind_n) ||
                   (!last_kind && last_kind_n && (last_gate == `RPK_GATE_OPEN) && (last_gate_n == `RPK_GATE_SHUT)))
  else $error("dma_chk: write data past a closed gate");

  a_integrity_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && last_code_bad |->
                   (m_axi_wdata == {`RPK_AXI_DW{1'b0}}))
  else $error("dma_chk: write data with a bad syndrome in the last register");

  // a pair beat that failed its check, or follows one in its command, keeps memory
  a_integrity_pair :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && (last_keep || !last_keep_n) &&
                   (last_int || !last_int_n) |-> (m_axi_wstrb == {`RPK_AXI_SW{1'b0}}))
  else $error("dma_chk: pair beat with strobes after a failed check in its command");

  // every buffer is clear the cycle after a zeroize, except the codewords of
  // a beat still presented, which report busy
  a_zeroize_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      zeroize
  ) |-> !buffers_nonzero && (!last_codes_nonzero || zeroize_busy))
  else $error("dma_chk: buffer holds data after a zeroize");

  a_zeroize_idle :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize |-> !rd_issue && !wr_issue)
  else $error("dma_chk: address issued during a zeroize");

endmodule

bind rpk_dma rpk_dma_chk u_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .win_base(win_base),
    .win_limit(win_limit),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awsize(m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wstrb(m_axi_wstrb),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .rdc_valid(rdc_valid),
    .rdc_ready(rdc_ready),
    .rdr_valid(rdr_valid),
    .wrc_valid(wrc_valid),
    .wrc_ready(wrc_ready),
    .wrr_valid(wrr_valid),
    .wrr_err(wrr_err),
    .wrr_flush(wrr_flush),
    .flush(flush || flush_held),
    .idle(idle),
    .rd_issue(u_rd.issue),
    .rd_ring(u_rd.cmd_ring_reg),
    .wr_issue(u_wr.issue),
    .wr_ring(u_wr.cmd_ring_reg),
    .wr_cmd_valid(u_wr.cmd_valid_reg),
    .wr_refuse(u_wr.refuse),
    .drop(drop),
    .int_push(u_wr.mark_valid),
    .int_room(u_wr.unused_int_s_ready),
    .int_valid(u_wr.unused_int_m_valid),
    .beat_push(u_wr.u_data.as_push),
    .beat_room(u_wr.u_data.unused_beat_s_ready),
    .last_gate(u_wr.u_data.w_gate_reg),
    .last_gate_n(u_wr.u_data.w_gate_n_reg),
    .last_kind(u_wr.u_data.w_kind_reg),
    .last_kind_n(u_wr.u_data.w_kind_n_reg),
    .last_code_bad(|u_wr.u_data.code_bad),
    .last_keep(u_wr.u_data.w_keep_reg),
    .last_keep_n(u_wr.u_data.w_keep_n_reg),
    .last_int(u_wr.u_data.int_now),
    .last_int_n(u_wr.u_data.int_now_n),
    .zeroize(zeroize),
    .zeroize_busy(zeroize_busy),
    .buffers_nonzero(
        (|u_rd.pk_data_reg) || (|u_rd.pk_carry_reg) || (|u_rd.rdd_data_reg) ||
        (|u_rd.u_beat_fifo.gen_flops.mem_reg[0][`RPK_AXI_DW-1:0]) ||
        (|u_rd.u_beat_fifo.gen_flops.mem_reg[1][`RPK_AXI_DW-1:0]) ||
        (|u_rd.u_beat_fifo.gen_flops.mem_reg[2][`RPK_AXI_DW-1:0]) ||
        (|u_rd.u_beat_fifo.gen_flops.mem_reg[3][`RPK_AXI_DW-1:0]) ||
        (|u_wr.cmd_record_reg) || (|u_wr.rb_record_reg) ||
        (|u_wr.cmd_record_t_reg) || (|u_wr.rb_record_t_reg) ||
        (~&u_wr.cmd_record_n_reg) || (~&u_wr.rb_record_n_reg) ||
        (|u_wr.u_burst_fifo.gen_flops.mem_reg[0][`RPK_AXI_DW-1:0]) ||
        (|u_wr.u_burst_fifo.gen_flops.mem_reg[1][`RPK_AXI_DW-1:0]) ||
        (|u_wr.u_burst_fifo.gen_flops.mem_reg[2][`RPK_AXI_DW-1:0]) ||
        (|u_wr.u_burst_fifo.gen_flops.mem_reg[3][`RPK_AXI_DW-1:0]) ||
        (|u_wr.u_data.dl_literal_reg[0]) || (|u_wr.u_data.dl_literal_reg[1]) ||
        (|u_wr.u_data.dl_literal_reg[2]) || (|u_wr.u_data.as_carry_reg) || (|u_wr.u_data.as_first_reg) ||
        (|u_wr.u_data.u_beat_fifo.gen_flops.mem_reg[0][3*`RPK_CODE_W-1:0]) ||
        (|u_wr.u_data.u_beat_fifo.gen_flops.mem_reg[1][3*`RPK_CODE_W-1:0]) ||
        (|u_wr.u_data.u_beat_fifo.gen_flops.mem_reg[2][3*`RPK_CODE_W-1:0]) ||
        (|u_wr.u_data.u_beat_fifo.gen_flops.mem_reg[3][3*`RPK_CODE_W-1:0])),
    .last_codes_nonzero(
        (|u_wr.u_data.w_code_0_reg) || (|u_wr.u_data.w_code_1_reg) || (|u_wr.u_data.w_code_2_reg)),
    .fault_any(fault_gate || fault_state || fault_counter || zeroize)
);
