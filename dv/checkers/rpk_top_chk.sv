module rpk_top_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_arready,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [ 47:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 47:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_rready,
    input logic         m_axi_bready,
    input logic         s_entropy_ready,
    input logic         s_key_ready,
    input logic [  3:0] irq,
    input logic         alarm,
    input logic [  7:0] alarm_cause,
    input logic [191:0] win_base,
    input logic [191:0] win_limit,
    input logic         rec_fire,
    input logic [  1:0] rec_ring,
    input logic [ 15:0] rec_seq,
    input logic         abort_clear,
    input logic [ 63:0] ring_tail,
    input logic         fm_zeroize,
    input logic         engine_clear,
    input logic         arith_zeroize_busy,
    input logic         fm_mismatch,
    input logic         ecc_zeroize_busy,
    input logic         banks_active,
    input logic         banks_active_n,
    input logic         banks_active_bank,
    input logic         banks_active_bank_n,
    input logic         scrub_busy,
    input logic         scrub_done,
    input logic         scrub_bank
);

  logic [15:0] next_seq[4];
  logic        tail_frozen_reg;
  logic [63:0] tail_clear_reg;

  function automatic logic inside_any(input logic [47:0] addr, input logic [7:0] len);
    logic [48:0] last;
    inside_any = 1'b0;
    last = {1'b0, addr} + {37'd0, len, 4'd0} + 49'd16;
    for (int r = 0; r < 4; r++) begin
      if ((addr >= win_base[48*r+:48]) && (last <= {1'b0, win_limit[48*r+:48]})) begin
        inside_any = 1'b1;
      end
    end
  endfunction

  // every output valid or ready is low in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
                   !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
                   !s_axil_rvalid && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_rready && !m_axi_bready && !s_entropy_ready && !s_key_ready &&
                   (irq == 4'd0) && !alarm);

  a_axil_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid);
  a_axil_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid);

  // no burst leaves the windows
  a_read_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && m_axi_arready |-> inside_any(
      m_axi_araddr, m_axi_arlen
  ));
  a_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && m_axi_awready |-> inside_any(
      m_axi_awaddr, m_axi_awlen
  ));

  // completions of a ring leave in descriptor order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < 4; r++) next_seq[r] <= 16'd0;
    end else if (abort_clear) begin
      for (int r = 0; r < 4; r++) next_seq[r] <= ring_tail[16*r+:16];
    end else if (rec_fire) begin
      next_seq[rec_ring] <= rec_seq + 16'd1;
    end
  end

  a_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n) rec_fire |-> (rec_seq == next_seq[rec_ring]));

  // the fetch points reload from TAIL at the engine abort's clear, so no record answered before
  // it may reach TAIL after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_frozen_reg <= 1'b0;
    end else if (abort_clear) begin
      tail_frozen_reg <= 1'b1;
    end else if (rec_fire) begin
      tail_frozen_reg <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_clear) begin
      tail_clear_reg <= ring_tail;
    end
  end

  a_abort_tail_final :
  assert property (@(posedge clk) disable iff (!rst_n) tail_frozen_reg |-> (ring_tail == tail_clear_reg))
  else $error("top_chk: TAIL moved after the engine abort reloaded the fetch points");

  // the alarm and its cause hold until reset
  a_alarm_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |=> alarm && $stable(alarm_cause));

  c_record :
  cover property (@(posedge clk) rec_fire);


  // the multiplier stores and the field register file are clear before the zeroization ends
  a_alarm_clears_engine :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(fm_zeroize) |=> engine_clear)
  else $error("top_chk: zeroization began without clearing the arithmetic");

  // a split of the monitor's own state drops zeroize for a cycle to start the sweeps again
  a_zeroize_waits_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
    fm_zeroize && (arith_zeroize_busy || ecc_zeroize_busy) && !fm_mismatch |=> fm_zeroize)
  else $error("top_chk: zeroization ended while the arithmetic or ecc complex was busy");

  // The bank bookkeeping marks a clear from the cycle after its request to the cycle of its
  // end, as the operand memory runs it. Split marks are left to the fault monitor.
  a_scrub_tracked :
  assert property (@(posedge clk) disable iff (!rst_n || alarm)
    (banks_active != banks_active_n) |-> (banks_active == (scrub_busy || scrub_done)))
  else $error("top_chk: bank clear mark disagrees with the operand memory's clear");

  a_scrub_bank_tracked :
  assert property (@(posedge clk) disable iff (!rst_n || alarm)
    scrub_busy && (banks_active_bank != banks_active_bank_n) |-> (banks_active_bank == scrub_bank))
  else $error("top_chk: bank clear booked to another bank than the one cleared");

endmodule

bind rpk_top rpk_top_chk u_top_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_arready (s_axil_arready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .m_axi_arvalid  (m_axi_arvalid),
    .m_axi_arready  (m_axi_arready),
    .m_axi_araddr   (m_axi_araddr),
    .m_axi_arlen    (m_axi_arlen),
    .m_axi_awvalid  (m_axi_awvalid),
    .m_axi_awready  (m_axi_awready),
    .m_axi_awaddr   (m_axi_awaddr),
    .m_axi_awlen    (m_axi_awlen),
    .m_axi_wvalid   (m_axi_wvalid),
    .m_axi_rready   (m_axi_rready),
    .m_axi_bready   (m_axi_bready),
    .s_entropy_ready(s_entropy_ready),
    .s_key_ready    (s_key_ready),
    .irq            (irq),
    .alarm          (alarm),
    .alarm_cause    (alarm_cause),
    .win_base       (win_base),
    .win_limit      (win_limit),
    .rec_fire       (rec_valid && rec_ready),
    .rec_ring       (rec_ring),
    .rec_seq        (rec_seq),
    .abort_clear    (abort_clear),
    .ring_tail      (ring_tail),
    .fm_zeroize     (fm_zeroize),
    .engine_clear   (engine_clear),
    .arith_zeroize_busy(arith_zeroize_busy),
    .fm_mismatch       (u_fault_mon.mismatch),
    .ecc_zeroize_busy(ecc_zeroize_busy),
    .banks_active       (u_job.u_banks.active_reg),
    .banks_active_n     (u_job.u_banks.active_n_reg),
    .banks_active_bank  (u_job.u_banks.active_bank_reg),
    .banks_active_bank_n(u_job.u_banks.active_bank_n_reg),
    .scrub_busy         (scrub_busy),
    .scrub_done         (scrub_done),
    .scrub_bank         (u_opmem.scrub_bank_reg)
);
