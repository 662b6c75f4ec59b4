`timescale 1ns / 1ps
`include "rpk_defs.vh"

// the netlist starts from unknown values, leaves reset with idle inputs and
// must show every control output known in each cycle after it
module tb_reset;

  localparam RESET_CYCLES = 16;
  localparam CHECK_CYCLES = 2200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1 clk = ~clk;

  wire s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  wire [1:0] s_axil_bresp, s_axil_rresp;
  wire [`RPK_AXIL_DW-1:0] s_axil_rdata;
  wire [`RPK_AXI_IDW-1:0] m_axi_awid, m_axi_arid;
  wire [`RPK_AXI_AW-1:0] m_axi_awaddr, m_axi_araddr;
  wire [7:0] m_axi_awlen, m_axi_arlen;
  wire [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  wire [1:0] m_axi_awburst, m_axi_arburst;
  wire [3:0] m_axi_awcache, m_axi_arcache;
  wire m_axi_awvalid, m_axi_wlast, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  wire [`RPK_AXI_DW-1:0] m_axi_wdata;
  wire [`RPK_AXI_SW-1:0] m_axi_wstrb;
  wire s_entropy_ready, s_key_ready, alarm;
  wire [`RPK_RINGS-1:0] irq;
  wire [`RPK_CAUSE_W-1:0] alarm_cause;

  rpk_top dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awaddr  ({`RPK_AXIL_AW{1'b0}}),
      .s_axil_awprot  (3'b000),
      .s_axil_awvalid (1'b0),
      .s_axil_awready (s_axil_awready),
      .s_axil_wdata   ({`RPK_AXIL_DW{1'b0}}),
      .s_axil_wstrb   (4'b0000),
      .s_axil_wvalid  (1'b0),
      .s_axil_wready  (s_axil_wready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (1'b1),
      .s_axil_araddr  ({`RPK_AXIL_AW{1'b0}}),
      .s_axil_arprot  (3'b000),
      .s_axil_arvalid (1'b0),
      .s_axil_arready (s_axil_arready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (1'b1),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (1'b0),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (1'b0),
      .m_axi_bid      ({`RPK_AXI_IDW{1'b0}}),
      .m_axi_bresp    (2'b00),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (1'b0),
      .m_axi_rid      ({`RPK_AXI_IDW{1'b0}}),
      .m_axi_rdata    ({`RPK_AXI_DW{1'b0}}),
      .m_axi_rresp    (2'b00),
      .m_axi_rlast    (1'b0),
      .m_axi_rvalid   (1'b0),
      .m_axi_rready   (m_axi_rready),
      .s_entropy_valid(1'b0),
      .s_entropy_ready(s_entropy_ready),
      .s_entropy_data ({`RPK_ENT_W{1'b0}}),
      .s_key_valid    (1'b0),
      .s_key_ready    (s_key_ready),
      .s_key_slot     ({`RPK_SLOT_W{1'b0}}),
      .s_key_data     ({`RPK_KEY_W{1'b0}}),
      .s_key_last     (1'b0),
      .irq            (irq),
      .alarm          (alarm),
      .alarm_cause    (alarm_cause)
  );

  // handshakes, responses, interrupts and the alarm; any unknown bit counts
  string unknown;

`define RPK_KNOWN(sig) if (^(sig) === 1'bx) unknown = {unknown, " ", `"sig`"};

  task automatic find_unknown;
    unknown = "";
    `RPK_KNOWN(s_axil_awready)
    `RPK_KNOWN(s_axil_wready)
    `RPK_KNOWN(s_axil_bvalid)
    `RPK_KNOWN(s_axil_bresp)
    `RPK_KNOWN(s_axil_arready)
    `RPK_KNOWN(s_axil_rvalid)
    `RPK_KNOWN(s_axil_rresp)
    `RPK_KNOWN(m_axi_awvalid)
    `RPK_KNOWN(m_axi_wvalid)
    `RPK_KNOWN(m_axi_wlast)
    `RPK_KNOWN(m_axi_bready)
    `RPK_KNOWN(m_axi_arvalid)
    `RPK_KNOWN(m_axi_rready)
    `RPK_KNOWN(s_entropy_ready)
    `RPK_KNOWN(s_key_ready)
    `RPK_KNOWN(irq)
    `RPK_KNOWN(alarm)
    `RPK_KNOWN(alarm_cause)
  endtask

  integer cycle;
  integer unknown_cycles = 0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      find_unknown();
      if (unknown != "") begin
        if (unknown_cycles < 3) $display("cycle %0d after reset: unknown%s", cycle, unknown);
        unknown_cycles = unknown_cycles + 1;
      end
    end
    if (unknown_cycles != 0) begin
      $error("FAIL: control outputs unknown in %0d of %0d cycles after reset", unknown_cycles, CHECK_CYCLES);
    end else if (alarm !== 1'b0) begin
      $error("FAIL: alarm raised after reset from unknown values");
    end else begin
      $display("PASS: every control output known in the %0d cycles after reset", CHECK_CYCLES);
    end
    $finish;
  end

endmodule
