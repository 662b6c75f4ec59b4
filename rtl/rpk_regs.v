`include "rpk_defs.vh"

module rpk_regs (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [          `RPK_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [                       2:0] s_axil_awprot,
    input  wire                              s_axil_awvalid,
    output wire                              s_axil_awready,
    input  wire [          `RPK_AXIL_DW-1:0] s_axil_wdata,
    input  wire [        `RPK_AXIL_DW/8-1:0] s_axil_wstrb,
    input  wire                              s_axil_wvalid,
    output wire                              s_axil_wready,
    output wire [                       1:0] s_axil_bresp,
    output wire                              s_axil_bvalid,
    input  wire                              s_axil_bready,
    input  wire [          `RPK_AXIL_AW-1:0] s_axil_araddr,
    input  wire [                       2:0] s_axil_arprot,
    input  wire                              s_axil_arvalid,
    output wire                              s_axil_arready,
    output wire [          `RPK_AXIL_DW-1:0] s_axil_rdata,
    output wire [                       1:0] s_axil_rresp,
    output wire                              s_axil_rvalid,
    input  wire                              s_axil_rready,
    input  wire                              zeroized,
    input  wire                              dma_idle,
    input  wire [            `RPK_RINGS-1:0] ring_busy,
    output wire [            `RPK_RINGS-1:0] ring_enable,
    output wire [            `RPK_RINGS-1:0] ring_abort,
    output wire                              engine_abort,
    output wire [`RPK_RINGS*`RPK_AXI_AW-1:0] ring_base,
    output wire [          `RPK_RINGS*4-1:0] ring_size,
    output wire [          `RPK_RINGS*5-1:0] ring_weight,
    output wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_base,
    output wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_limit,
    output wire [ `RPK_RINGS*`RPK_SEQ_W-1:0] ring_head,
    output wire [ `RPK_RINGS*`RPK_SEQ_W-1:0] ring_tail,
    input  wire                              cpl_valid,
    input  wire [           `RPK_RING_W-1:0] cpl_ring,
    input  wire [            `RPK_ERR_W-1:0] cpl_code,
    input  wire                              cpl_irq_done,
    input  wire                              cpl_irq_error,
    input  wire [            `RPK_RINGS-1:0] ring_abort_done,
    input  wire                              engine_abort_done,
    output wire [            `RPK_RINGS-1:0] irq,
    input  wire [         `RPK_SLOTS*32-1:0] slot_status,
    input  wire                              keystore_zeroized,
    input  wire                              alarm,
    input  wire [          `RPK_CAUSE_W-1:0] alarm_cause,
    output wire [            `RPK_SLOTS-1:0] zeroize_slots,
    output wire                              zeroize_all_cmd,
    output wire                              engine_abort_bad,
    output wire                              fault_parity
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam AW = `RPK_AXI_AW;
  localparam SW = `RPK_SEQ_W;
  localparam WIN_LO = `RPK_WIN_SHIFT;
  localparam COUNTERS = `RPK_ERR_LAST + 1;
  localparam [7:0] PAGE_CONTROL = 8'd0;
  localparam [7:0] PAGE_LAST = `RPK_RINGS;
  localparam [3:0] SIZE_RESET = `RPK_RING_LOG2_MIN;
  localparam [4:0] WEIGHT_RESET = 5'd1;
  localparam CNT_W = 5;
  localparam [`RPK_AXIL_AW-1:0] ERRCNT_LAST = `RPK_REG_ERRCNT + 4 * `RPK_ERR_LAST;
  localparam [`RPK_AXIL_AW-1:0] SLOT_STATUS_LAST = `RPK_REG_SLOT_STATUS + 4 * (`RPK_SLOTS - 1);
  localparam [`RPK_AXIL_AW-1:0] ERRCNT_WORD = `RPK_REG_ERRCNT >> 2;

  // ring registers
  reg     [            AW-1:6] base_reg             [0:`RPK_RINGS-1];
  reg     [               3:0] size_reg             [0:`RPK_RINGS-1];
  reg     [            SW-1:0] head_reg             [0:`RPK_RINGS-1];
  reg     [            SW-1:0] tail_reg             [0:`RPK_RINGS-1];
  reg     [       AW-1:WIN_LO] win_base_reg         [0:`RPK_RINGS-1];
  reg     [       AW-1:WIN_LO] win_limit_reg        [0:`RPK_RINGS-1];
  reg     [               4:0] weight_reg           [0:`RPK_RINGS-1];
  reg     [    `RPK_RINGS-1:0] enable_reg;
  reg     [    `RPK_RINGS-1:0] abort_reg;
  reg     [               1:0] irq_status_reg       [0:`RPK_RINGS-1];
  reg     [               1:0] irq_enable_reg       [0:`RPK_RINGS-1];
  reg                          engine_abort_reg;
  reg     [              31:0] errcnt_reg           [  0:COUNTERS-1];

  // parity of each configuration register
  reg     [    `RPK_RINGS-1:0] base_par_reg;
  reg     [    `RPK_RINGS-1:0] size_par_reg;
  reg     [    `RPK_RINGS-1:0] win_base_par_reg;
  reg     [    `RPK_RINGS-1:0] win_limit_par_reg;
  reg     [    `RPK_RINGS-1:0] weight_par_reg;
  reg     [    `RPK_RINGS-1:0] irq_enable_par_reg;
  reg     [    `RPK_RINGS-1:0] ctrl_par_reg;
  reg                          engine_abort_par_reg;
  reg                          fault_parity_reg;
  reg     [    `RPK_RINGS-1:0] enable_next;
  reg     [    `RPK_RINGS-1:0] abort_next;
  reg                          engine_abort_next;
  reg     [    `RPK_RINGS-1:0] parity_bad;

  // slot zeroize pulses
  reg     [    `RPK_SLOTS-1:0] zeroize_slots_reg;
  reg                          zeroize_all_reg;
  wire                         all_zeroized;
  wire    [              31:0] slot_read;

  // write channel
  reg                          aw_have_reg;
  reg     [  `RPK_AXIL_AW-1:0] aw_addr_reg;
  reg                          w_have_reg;
  reg     [  `RPK_AXIL_DW-1:0] w_data_reg;
  reg     [`RPK_AXIL_DW/8-1:0] w_strb_reg;
  reg                          bvalid_reg;
  reg     [               1:0] bresp_reg;

  // read channel
  reg                          ar_have_reg;
  reg     [  `RPK_AXIL_AW-1:0] ar_addr_reg;
  reg                          rvalid_reg;
  reg     [  `RPK_AXIL_DW-1:0] rdata_reg;
  reg     [               1:0] rresp_reg;

  wire                         write_go;
  wire    [               7:0] w_page;
  wire    [               7:0] w_offset;
  wire    [  `RPK_AXIL_AW-1:0] w_word;
  wire    [   `RPK_RING_W-1:0] w_ring;
  wire                         w_ring_page;
  wire                         w_strb_full;
  wire    [              31:0] wdata;
  wire                         w_locked;
  wire    [            SW-1:0] w_pending;
  wire    [              32:0] doorbell_sum;
  wire    [              11:0] w_entries;
  wire    [              AW:0] area_end;
  wire                         area_inside;
  wire                         w_ctrl_enable;
  wire                         w_ctrl_abort;
  reg                          write_ok;

  wire                         read_go;
  wire    [               7:0] r_page;
  wire    [               7:0] r_offset;
  wire    [  `RPK_AXIL_AW-1:0] r_word;
  wire    [   `RPK_RING_W-1:0] r_ring;
  wire    [            SW-1:0] r_pending;
  reg     [              31:0] read_data;
  reg                          read_ok;

  wire    [  `RPK_AXIL_AW-1:0] r_counter;
  wire    [         CNT_W-1:0] cpl_counter;

  reg     [              31:0] errcnt_read;
  integer                      i;

  // write decode
  assign write_go = aw_have_reg && w_have_reg && !bvalid_reg;
  assign w_page = aw_addr_reg[15:8];
  assign w_word = {aw_addr_reg[15:2], 2'b00};
  assign w_offset = w_word[7:0];
  assign w_ring = w_page[`RPK_RING_W-1:0] - 1'b1;
  assign w_ring_page = (w_page != PAGE_CONTROL) && (w_page <= PAGE_LAST);
  assign w_strb_full = &w_strb_reg;
  assign wdata = w_data_reg;
  assign w_locked = enable_reg[w_ring] || abort_reg[w_ring] || engine_abort_reg;
  assign w_pending = head_reg[w_ring] - tail_reg[w_ring];
  assign doorbell_sum = {17'd0, w_pending} + {1'b0, wdata};
  assign w_entries = 12'd1 << size_reg[w_ring];
  assign area_end = {1'b0, base_reg[w_ring], 6'd0} + ({{(AW - 11) {1'b0}}, w_entries} << 6);
  assign area_inside = ({base_reg[w_ring], 6'd0} >= {win_base_reg[w_ring], {WIN_LO{1'b0}}}) &&
                       (area_end <= {1'b0, win_limit_reg[w_ring], {WIN_LO{1'b0}}});
  assign w_ctrl_enable = wdata[`RPK_RCTRL_ENABLE];
  assign w_ctrl_abort = wdata[`RPK_RCTRL_ABORT];
  assign all_zeroized = zeroized && keystore_zeroized;

  always @(*) begin
    write_ok = 1'b0;
    if (!w_strb_full) begin
      write_ok = 1'b0;
    end else if (w_page == PAGE_CONTROL) begin
      case (w_word)
        `RPK_REG_CTRL, `RPK_REG_SLOT_ZEROIZE: write_ok = 1'b1;
        default: write_ok = (w_word >= `RPK_REG_ERRCNT) && (w_word <= ERRCNT_LAST);
      endcase
    end else if (w_ring_page) begin
      case (w_offset)
        `RPK_RREG_BASE_LO, `RPK_RREG_BASE_HI, `RPK_RREG_WIN_BASE_LO, `RPK_RREG_WIN_BASE_HI,
        `RPK_RREG_WIN_LIMIT_LO, `RPK_RREG_WIN_LIMIT_HI:
        write_ok = !w_locked;
        `RPK_RREG_SIZE:
        write_ok = !w_locked && (wdata >= `RPK_RING_LOG2_MIN) && (wdata <= `RPK_RING_LOG2_MAX) &&
            (w_pending == {SW{1'b0}});
        `RPK_RREG_WEIGHT: write_ok = !w_locked && (wdata >= 32'd1) && (wdata <= `RPK_WEIGHT_MAX);
        `RPK_RREG_DOORBELL: write_ok = doorbell_sum <= {21'd0, w_entries};
        `RPK_RREG_CTRL: begin
          if (w_ctrl_enable && w_ctrl_abort) begin
            write_ok = 1'b0;
          end else if (w_ctrl_enable) begin
            write_ok = all_zeroized && !engine_abort_reg && !abort_reg[w_ring] && area_inside;
          end else begin
            write_ok = 1'b1;
          end
        end
        `RPK_RREG_IRQ_STATUS, `RPK_RREG_IRQ_ENABLE: write_ok = 1'b1;
        default: write_ok = 1'b0;
      endcase
    end
  end

  // write channel handshakes
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_have_reg <= 1'b0;
      w_have_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_have_reg <= 1'b1;
      end else if (write_go) begin
        aw_have_reg <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_have_reg <= 1'b1;
      end else if (write_go) begin
        w_have_reg <= 1'b0;
      end
      if (write_go) begin
        bvalid_reg <= 1'b1;
        bresp_reg  <= write_ok ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_reg <= s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // ring configuration
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `RPK_RINGS; i = i + 1) begin
        base_reg[i]       <= {(AW - 6) {1'b0}};
        size_reg[i]       <= SIZE_RESET;
        win_base_reg[i]   <= {(AW - WIN_LO) {1'b0}};
        win_limit_reg[i]  <= {(AW - WIN_LO) {1'b0}};
        weight_reg[i]     <= WEIGHT_RESET;
        irq_enable_reg[i] <= 2'b00;
      end
      base_par_reg       <= {`RPK_RINGS{1'b0}};
      size_par_reg       <= {`RPK_RINGS{^SIZE_RESET}};
      win_base_par_reg   <= {`RPK_RINGS{1'b0}};
      win_limit_par_reg  <= {`RPK_RINGS{1'b0}};
      weight_par_reg     <= {`RPK_RINGS{^WEIGHT_RESET}};
      irq_enable_par_reg <= {`RPK_RINGS{1'b0}};
    end else if (write_go && write_ok && w_ring_page) begin
      case (w_offset)
        `RPK_RREG_BASE_LO: begin
          base_reg[w_ring][31:6] <= wdata[31:6];
          base_par_reg[w_ring]   <= ^{wdata[31:6], base_reg[w_ring][AW-1:32]};
        end
        `RPK_RREG_BASE_HI: begin
          base_reg[w_ring][AW-1:32] <= wdata[AW-33:0];
          base_par_reg[w_ring]      <= ^{base_reg[w_ring][31:6], wdata[AW-33:0]};
        end
        `RPK_RREG_SIZE: begin
          size_reg[w_ring]     <= wdata[3:0];
          size_par_reg[w_ring] <= ^wdata[3:0];
        end
        `RPK_RREG_WIN_BASE_LO: begin
          win_base_reg[w_ring][31:WIN_LO] <= wdata[31:WIN_LO];
          win_base_par_reg[w_ring] <= ^{wdata[31:WIN_LO], win_base_reg[w_ring][AW-1:32]};
        end
        `RPK_RREG_WIN_BASE_HI: begin
          win_base_reg[w_ring][AW-1:32] <= wdata[AW-33:0];
          win_base_par_reg[w_ring] <= ^{win_base_reg[w_ring][31:WIN_LO], wdata[AW-33:0]};
        end
        `RPK_RREG_WIN_LIMIT_LO: begin
          win_limit_reg[w_ring][31:WIN_LO] <= wdata[31:WIN_LO];
          win_limit_par_reg[w_ring] <= ^{wdata[31:WIN_LO], win_limit_reg[w_ring][AW-1:32]};
        end
        `RPK_RREG_WIN_LIMIT_HI: begin
          win_limit_reg[w_ring][AW-1:32] <= wdata[AW-33:0];
          win_limit_par_reg[w_ring] <= ^{win_limit_reg[w_ring][31:WIN_LO], wdata[AW-33:0]};
        end
        `RPK_RREG_WEIGHT: begin
          weight_reg[w_ring]     <= wdata[4:0];
          weight_par_reg[w_ring] <= ^wdata[4:0];
        end
        `RPK_RREG_IRQ_ENABLE: begin
          irq_enable_reg[w_ring]     <= wdata[1:0];
          irq_enable_par_reg[w_ring] <= ^wdata[1:0];
        end
        default: ;
      endcase
    end
  end

  // ring and engine control
  always @(*) begin
    enable_next       = enable_reg;
    abort_next        = abort_reg;
    engine_abort_next = engine_abort_reg;
    for (i = 0; i < `RPK_RINGS; i = i + 1) begin
      if (ring_abort_done[i]) begin
        enable_next[i] = 1'b0;
        abort_next[i]  = 1'b0;
      end
    end
    if (write_go && write_ok && w_ring_page && (w_offset == `RPK_RREG_CTRL)) begin
      enable_next[w_ring] = w_ctrl_enable;
      if (w_ctrl_abort) begin
        abort_next[w_ring] = 1'b1;
      end
    end
    if (write_go && write_ok && (w_page == PAGE_CONTROL) && (w_word == `RPK_REG_CTRL) &&
        wdata[`RPK_CTRL_ENGINE_ABORT]) begin
      engine_abort_next = 1'b1;
      enable_next       = {`RPK_RINGS{1'b0}};
      abort_next        = {`RPK_RINGS{1'b0}};
    end else if (engine_abort_done) begin
      engine_abort_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_reg           <= {`RPK_RINGS{1'b0}};
      abort_reg            <= {`RPK_RINGS{1'b0}};
      engine_abort_reg     <= 1'b0;
      ctrl_par_reg         <= {`RPK_RINGS{1'b0}};
      engine_abort_par_reg <= 1'b0;
    end else begin
      enable_reg           <= enable_next;
      abort_reg            <= abort_next;
      engine_abort_reg     <= engine_abort_next;
      // parity moves only by the change, so an upset bit stays a mismatch
      ctrl_par_reg         <= ctrl_par_reg ^ enable_next ^ enable_reg ^ abort_next ^ abort_reg;
      engine_abort_par_reg <= engine_abort_par_reg ^ engine_abort_next ^ engine_abort_reg;
    end
  end

  // ring state
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < `RPK_RINGS; i = i + 1) begin
        head_reg[i]       <= {SW{1'b0}};
        tail_reg[i]       <= {SW{1'b0}};
        irq_status_reg[i] <= 2'b00;
      end
    end else begin
      if (write_go && write_ok && w_ring_page) begin
        case (w_offset)
          `RPK_RREG_DOORBELL: head_reg[w_ring] <= head_reg[w_ring] + wdata[SW-1:0];
          `RPK_RREG_IRQ_STATUS: irq_status_reg[w_ring] <= irq_status_reg[w_ring] & ~wdata[1:0];
          default: ;
        endcase
      end

      if (cpl_valid) begin
        tail_reg[cpl_ring] <= tail_reg[cpl_ring] + 1'b1;
        // a set in the cycle of a clear wins
        irq_status_reg[cpl_ring] <=
            ((write_go && write_ok && w_ring_page && (w_offset == `RPK_RREG_IRQ_STATUS) &&
              (w_ring == cpl_ring)) ? (irq_status_reg[cpl_ring] & ~wdata[1:0]) :
             irq_status_reg[cpl_ring]) | {cpl_irq_error, cpl_irq_done};
      end
    end
  end

  // parity check every cycle
  always @(*) begin
    for (i = 0; i < `RPK_RINGS; i = i + 1) begin
      parity_bad[i] = (^base_reg[i] != base_par_reg[i]) || (^size_reg[i] != size_par_reg[i]) ||
          (^win_base_reg[i] != win_base_par_reg[i]) ||
          (^win_limit_reg[i] != win_limit_par_reg[i]) || (^weight_reg[i] != weight_par_reg[i]) ||
          (^irq_enable_reg[i] != irq_enable_par_reg[i]) ||
          ((enable_reg[i] ^ abort_reg[i]) != ctrl_par_reg[i]);
    end
  end

  // a mismatch of the engine abort asks the DMA for its flush at once, ahead of the alarm
  assign engine_abort_bad = engine_abort_reg != engine_abort_par_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_parity_reg <= 1'b0;
    end else begin
      fault_parity_reg <= (|parity_bad) || engine_abort_bad;
    end
  end

  // slot zeroize commands, one cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      zeroize_slots_reg <= {`RPK_SLOTS{1'b0}};
      zeroize_all_reg   <= 1'b0;
    end else begin
      zeroize_slots_reg <= {`RPK_SLOTS{1'b0}};
      zeroize_all_reg   <= 1'b0;
      if (write_go && write_ok && (w_page == PAGE_CONTROL) && (w_word == `RPK_REG_SLOT_ZEROIZE)) begin
        zeroize_slots_reg <= wdata[`RPK_SLOTS-1:0];
        zeroize_all_reg   <= wdata[`RPK_ZEROIZE_ALL];
      end
    end
  end

  // error counters
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        errcnt_reg[i] <= 32'd0;
      end
    end else begin
      for (i = 0; i < COUNTERS; i = i + 1) begin
        // a clear in the cycle of a count wins, and write_ok takes every counter word with
        // full strobes
        if (write_go && w_strb_full && (w_page == PAGE_CONTROL) &&
            ({2'b00, w_word[15:2]} == ERRCNT_WORD + i[`RPK_AXIL_AW-1:0])) begin
          errcnt_reg[i] <= 32'd0;
        end else if (cpl_valid && (cpl_counter == i[CNT_W-1:0]) &&
                     (errcnt_reg[i] != 32'hffffffff)) begin
          errcnt_reg[i] <= errcnt_reg[i] + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    errcnt_read = 32'd0;
    for (i = 0; i < COUNTERS; i = i + 1) begin
      if (r_counter[CNT_W-1:0] == i[CNT_W-1:0]) begin
        errcnt_read = errcnt_reg[i];
      end
    end
  end

  // read channel
  assign read_go = ar_have_reg && !rvalid_reg;
  assign r_page = ar_addr_reg[15:8];
  assign r_word = {ar_addr_reg[15:2], 2'b00};
  assign r_offset = r_word[7:0];
  assign r_ring = r_page[`RPK_RING_W-1:0] - 1'b1;
  assign r_pending = head_reg[r_ring] - tail_reg[r_ring];
  assign r_counter = {2'b00, r_word[15:2]} - ERRCNT_WORD;
  assign cpl_counter = cpl_code[CNT_W-1:0];
  assign slot_read = slot_status[r_word[4:2]*32+:32];

  always @(*) begin
    read_data = 32'd0;
    read_ok   = 1'b1;
    if (r_page == PAGE_CONTROL) begin
      case (r_word)
        `RPK_REG_ID:           read_data = `RPK_ID_VALUE;
        `RPK_REG_VERSION:      read_data = `RPK_VERSION_VALUE;
        `RPK_REG_CTRL:         read_data = 32'd0;
        `RPK_REG_SLOT_ZEROIZE: read_data = 32'd0;
        `RPK_REG_ALARM: begin
          read_data[`RPK_ALARM_ON]    = alarm;
          read_data[`RPK_ALARM_CAUSE] = alarm ? alarm_cause : {`RPK_CAUSE_W{1'b0}};
        end
        `RPK_REG_STATUS: begin
          read_data[`RPK_STATUS_ZEROIZED] = all_zeroized;
          read_data[`RPK_STATUS_ALARM]    = alarm;
          read_data[`RPK_STATUS_ABORTING] = engine_abort_reg;
          read_data[`RPK_STATUS_DMA_IDLE] = dma_idle;
          read_data[`RPK_STATUS_CAUSE]    = alarm ? alarm_cause : {`RPK_CAUSE_W{1'b0}};
        end
        default: begin
          if ((r_word >= `RPK_REG_SLOT_STATUS) && (r_word <= SLOT_STATUS_LAST)) begin
            read_data = slot_read;
          end else if ((r_word >= `RPK_REG_ERRCNT) && (r_word <= ERRCNT_LAST)) begin
            read_data = errcnt_read;
          end else begin
            read_ok = 1'b0;
          end
        end
      endcase
    end else if ((r_page != PAGE_CONTROL) && (r_page <= PAGE_LAST)) begin
      case (r_offset)
        `RPK_RREG_BASE_LO:      read_data = {base_reg[r_ring][31:6], 6'd0};
        `RPK_RREG_BASE_HI:      read_data = {{(64 - AW) {1'b0}}, base_reg[r_ring][AW-1:32]};
        `RPK_RREG_SIZE:         read_data = {28'd0, size_reg[r_ring]};
        `RPK_RREG_DOORBELL:     read_data = 32'd0;
        `RPK_RREG_HEAD:         read_data = {{(32 - SW) {1'b0}}, head_reg[r_ring]};
        `RPK_RREG_TAIL:         read_data = {{(32 - SW) {1'b0}}, tail_reg[r_ring]};
        `RPK_RREG_WIN_BASE_LO:  read_data = {win_base_reg[r_ring][31:WIN_LO], {WIN_LO{1'b0}}};
        `RPK_RREG_WIN_BASE_HI:  read_data = {{(64 - AW) {1'b0}}, win_base_reg[r_ring][AW-1:32]};
        `RPK_RREG_WIN_LIMIT_LO: read_data = {win_limit_reg[r_ring][31:WIN_LO], {WIN_LO{1'b0}}};
        `RPK_RREG_WIN_LIMIT_HI: read_data = {{(64 - AW) {1'b0}}, win_limit_reg[r_ring][AW-1:32]};
        `RPK_RREG_WEIGHT:       read_data = {27'd0, weight_reg[r_ring]};
        `RPK_RREG_CTRL: begin
          read_data[`RPK_RCTRL_ENABLE] = enable_reg[r_ring];
          read_data[`RPK_RCTRL_ABORT]  = abort_reg[r_ring];
        end
        `RPK_RREG_STATUS: begin
          read_data[`RPK_RSTAT_ENABLED]  = enable_reg[r_ring];
          read_data[`RPK_RSTAT_BUSY]     = ring_busy[r_ring];
          read_data[`RPK_RSTAT_ABORTING] = abort_reg[r_ring];
          read_data[`RPK_RSTAT_PENDING]  = r_pending;
        end
        `RPK_RREG_IRQ_STATUS:   read_data = {30'd0, irq_status_reg[r_ring]};
        `RPK_RREG_IRQ_ENABLE:   read_data = {30'd0, irq_enable_reg[r_ring]};
        default:                read_ok = 1'b0;
      endcase
    end else begin
      read_ok = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_have_reg <= 1'b0;
      rvalid_reg  <= 1'b0;
      rresp_reg   <= RESP_OKAY;
      rdata_reg   <= 32'd0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_have_reg <= 1'b1;
      end else if (read_go) begin
        ar_have_reg <= 1'b0;
      end
      if (read_go) begin
        rvalid_reg <= 1'b1;
        rresp_reg  <= read_ok ? RESP_OKAY : RESP_SLVERR;
        rdata_reg  <= read_ok ? read_data : 32'd0;
      end else if (s_axil_rready) begin
        rvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_reg <= s_axil_araddr;
    end
  end

  // outputs, held inactive while in reset
  assign s_axil_awready = rst_n && !aw_have_reg && !bvalid_reg;
  assign s_axil_wready = rst_n && !w_have_reg && !bvalid_reg;
  assign s_axil_bvalid = rst_n && bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign s_axil_arready = rst_n && !ar_have_reg && !rvalid_reg;
  assign s_axil_rvalid = rst_n && rvalid_reg;
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;

  assign ring_enable = enable_reg;
  assign ring_abort = abort_reg;
  assign engine_abort = engine_abort_reg;
  assign zeroize_slots = zeroize_slots_reg;
  assign zeroize_all_cmd = zeroize_all_reg;
  assign fault_parity = fault_parity_reg;

  genvar r;
  generate
    for (r = 0; r < `RPK_RINGS; r = r + 1) begin : gen_ring
      assign ring_base[r*AW+:AW] = {base_reg[r], 6'd0};
      assign ring_size[r*4+:4]   = size_reg[r];
      assign ring_weight[r*5+:5] = weight_reg[r];
      assign win_base[r*AW+:AW]  = {win_base_reg[r], {WIN_LO{1'b0}}};
      assign win_limit[r*AW+:AW] = {win_limit_reg[r], {WIN_LO{1'b0}}};
      assign ring_head[r*SW+:SW] = head_reg[r];
      assign ring_tail[r*SW+:SW] = tail_reg[r];
      assign irq[r]              = rst_n && |(irq_status_reg[r] & irq_enable_reg[r]);
    end
  endgenerate

  wire unused_bits = ^{s_axil_awprot, s_axil_arprot, aw_addr_reg[1:0], ar_addr_reg[1:0],
                       cpl_code[`RPK_ERR_W-1:CNT_W], r_counter[15:CNT_W]};

endmodule
