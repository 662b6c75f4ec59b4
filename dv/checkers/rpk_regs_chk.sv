module rpk_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        aw_have_reg,
    input logic        w_have_reg,
    input logic        ar_have_reg,
    input logic [ 3:0] irq,
    input logic        write_go,
    input logic        write_ok,
    input logic [15:0] aw_addr_reg,
    input logic [ 7:0] zeroize_slots,
    input logic        zeroize_all_cmd,
    input logic        fault_parity
);

  // nothing is accepted or answered in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
                   !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && (irq == 4'd0));

  // responses hold until taken
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));

  // a write answers only once both halves arrived
  a_b_after_both :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      s_axil_bvalid
  ) |-> $past(
      aw_have_reg && w_have_reg
  ));
  a_r_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(s_axil_rvalid) |-> $past(ar_have_reg));

  // one transaction of each kind at a time
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid |-> !s_axil_awready && !s_axil_wready);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready);

  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_axil_bvalid |-> (s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10)) and
                   (s_axil_rvalid |-> (s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10)));

  // slot zeroize pulses come only from an accepted SLOT_ZEROIZE write and last one cycle
  a_zeroize_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (zeroize_slots != 8'd0) || zeroize_all_cmd |->
                   $past(
      write_go && write_ok && ({aw_addr_reg[15:2], 2'b00} == 16'h0010)
  ));
  a_zeroize_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (zeroize_slots != 8'd0) || zeroize_all_cmd |=>
                   (zeroize_slots == 8'd0) && !zeroize_all_cmd);
  a_parity_quiet_reset :
  assert property (@(posedge clk) !rst_n |=> !fault_parity);

  c_parity :
  cover property (@(posedge clk) fault_parity);
  c_write :
  cover property (@(posedge clk) s_axil_bvalid && s_axil_bready);
  c_slverr :
  cover property (@(posedge clk) s_axil_bvalid && s_axil_bresp == 2'b10);

endmodule

bind rpk_regs rpk_regs_chk u_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .aw_have_reg    (aw_have_reg),
    .w_have_reg     (w_have_reg),
    .ar_have_reg    (ar_have_reg),
    .irq            (irq),
    .write_go       (write_go),
    .write_ok       (write_ok),
    .aw_addr_reg    (aw_addr_reg),
    .zeroize_slots  (zeroize_slots),
    .zeroize_all_cmd(zeroize_all_cmd),
    .fault_parity   (fault_parity)
);
