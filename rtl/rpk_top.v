`include "rpk_defs.vh"

module rpk_top (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [`RPK_AXIL_AW-1:0] s_axil_awaddr,
    input  wire [             2:0] s_axil_awprot,
    input  wire                    s_axil_awvalid,
    output wire                    s_axil_awready,
    input  wire [`RPK_AXIL_DW-1:0] s_axil_wdata,
    input  wire [             3:0] s_axil_wstrb,
    input  wire                    s_axil_wvalid,
    output wire                    s_axil_wready,
    output wire [             1:0] s_axil_bresp,
    output wire                    s_axil_bvalid,
    input  wire                    s_axil_bready,
    input  wire [`RPK_AXIL_AW-1:0] s_axil_araddr,
    input  wire [             2:0] s_axil_arprot,
    input  wire                    s_axil_arvalid,
    output wire                    s_axil_arready,
    output wire [`RPK_AXIL_DW-1:0] s_axil_rdata,
    output wire [             1:0] s_axil_rresp,
    output wire                    s_axil_rvalid,
    input  wire                    s_axil_rready,
    output wire [`RPK_AXI_IDW-1:0] m_axi_awid,
    output wire [ `RPK_AXI_AW-1:0] m_axi_awaddr,
    output wire [             7:0] m_axi_awlen,
    output wire [             2:0] m_axi_awsize,
    output wire [             1:0] m_axi_awburst,
    output wire [             3:0] m_axi_awcache,
    output wire [             2:0] m_axi_awprot,
    output wire                    m_axi_awvalid,
    input  wire                    m_axi_awready,
    output wire [ `RPK_AXI_DW-1:0] m_axi_wdata,
    output wire [ `RPK_AXI_SW-1:0] m_axi_wstrb,
    output wire                    m_axi_wlast,
    output wire                    m_axi_wvalid,
    input  wire                    m_axi_wready,
    input  wire [`RPK_AXI_IDW-1:0] m_axi_bid,
    input  wire [             1:0] m_axi_bresp,
    input  wire                    m_axi_bvalid,
    output wire                    m_axi_bready,
    output wire [`RPK_AXI_IDW-1:0] m_axi_arid,
    output wire [ `RPK_AXI_AW-1:0] m_axi_araddr,
    output wire [             7:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire [             3:0] m_axi_arcache,
    output wire [             2:0] m_axi_arprot,
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    input  wire [`RPK_AXI_IDW-1:0] m_axi_rid,
    input  wire [ `RPK_AXI_DW-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rlast,
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,
    input  wire                    s_entropy_valid,
    output wire                    s_entropy_ready,
    input  wire [  `RPK_ENT_W-1:0] s_entropy_data,
    input  wire                    s_key_valid,
    output wire                    s_key_ready,
    input  wire [ `RPK_SLOT_W-1:0] s_key_slot,
    input  wire [  `RPK_KEY_W-1:0] s_key_data,
    input  wire                    s_key_last,
    output wire [  `RPK_RINGS-1:0] irq,
    output wire                    alarm,
    output wire [`RPK_CAUSE_W-1:0] alarm_cause
);

  localparam AW = `RPK_AXI_AW;
  localparam RD_W = `RPK_RING_W + AW + 13 + 1 + 1 + `RPK_OPM_AW + 1 + `RPK_SLOT_W;
  localparam WR_W = `RPK_RING_W + AW + 13 + 1 + 2 + `RPK_AXI_DW + 2 + `RPK_OPM_AW +
      2 * `RPK_GATE_W + 2 + `RPK_SLOT_W;

  // register file and ring state
  wire [           `RPK_RINGS-1:0] ring_enable;
  wire [           `RPK_RINGS-1:0] ring_abort;
  wire                             engine_abort;
  wire                             engine_abort_bad;
  wire [        `RPK_RINGS*AW-1:0] ring_base;
  wire [         `RPK_RINGS*4-1:0] ring_size;
  wire [         `RPK_RINGS*5-1:0] ring_weight;
  wire [        `RPK_RINGS*AW-1:0] win_base;
  wire [        `RPK_RINGS*AW-1:0] win_limit;
  wire [`RPK_RINGS*`RPK_SEQ_W-1:0] ring_head;
  wire [`RPK_RINGS*`RPK_SEQ_W-1:0] ring_tail;
  wire [           `RPK_RINGS-1:0] ring_busy;
  wire [           `RPK_RINGS-1:0] ring_abort_done;
  wire                             engine_abort_done;
  wire                             abort_clear;
  wire                             cpl_valid;
  wire [          `RPK_RING_W-1:0] cpl_ring;
  wire [           `RPK_ERR_W-1:0] cpl_code;
  wire                             cpl_irq_done;
  wire                             cpl_irq_error;
  wire                             zeroized;

  // scheduler and descriptor unit
  wire [           `RPK_RINGS-1:0] eligible;
  wire                             take;
  wire                             grant_valid;
  wire [          `RPK_RING_W-1:0] grant_ring;
  wire                             slot_free;
  wire                             slot_id;
  wire                             claim;
  wire                             claim_sweep;
  wire [          `RPK_RING_W-1:0] claim_ring;
  wire [           `RPK_SEQ_W-1:0] claim_seq;
  wire [                   AW-1:0] claim_addr;
  wire                             probe_block;
  wire                             load;
  wire [           `RPK_ERR_W-1:0] load_err;
  wire [            `RPK_OP_W-1:0] load_opcode;
  wire [         `RPK_CLASS_W-1:0] load_class;
  wire [                      7:0] load_flags;
  wire [                      7:0] load_slot;
  wire [                     31:0] load_tag;
  wire [                   AW-1:0] load_keyptr;
  wire [                   AW-1:0] load_src0;
  wire [                   AW-1:0] load_src1;
  wire [                   AW-1:0] load_src2;
  wire [                   AW-1:0] load_dst;

  // dma command sources
  wire                             desc_rdc_valid;
  wire                             desc_rdc_ready;
  wire [          `RPK_RING_W-1:0] desc_rdc_ring;
  wire [                   AW-1:0] desc_rdc_addr;
  wire [                     12:0] desc_rdc_bytes;
  wire [          `RPK_SLOT_W-1:0] desc_rdc_tag;
  wire                             fill_rdc_valid;
  wire                             fill_rdc_ready;
  wire [          `RPK_RING_W-1:0] fill_rdc_ring;
  wire [                   AW-1:0] fill_rdc_addr;
  wire [                     12:0] fill_rdc_bytes;
  wire                             fill_rdc_bank;
  wire [          `RPK_OPM_AW-1:0] fill_rdc_word;
  wire                             fill_rdc_le;
  wire [          `RPK_SLOT_W-1:0] fill_rdc_tag;
  wire                             dst_wrc_valid;
  wire                             dst_wrc_ready;
  wire [          `RPK_RING_W-1:0] dst_wrc_ring;
  wire [                   AW-1:0] dst_wrc_addr;
  wire [                     12:0] dst_wrc_bytes;
  wire                             dst_wrc_bank;
  wire                             dst_wrc_bank_n;
  wire [          `RPK_OPM_AW-1:0] dst_wrc_word;
  wire                             dst_wrc_le;
  wire [          `RPK_GATE_W-1:0] dst_wrc_gate;
  wire [          `RPK_GATE_W-1:0] dst_wrc_gate_n;
  wire                             dst_wrc_keep;
  wire                             dst_wrc_keep_n;
  wire [          `RPK_SLOT_W-1:0] dst_wrc_tag;
  wire                             rec_wrc_valid;
  wire                             rec_wrc_ready;
  wire [          `RPK_RING_W-1:0] rec_wrc_ring;
  wire [                   AW-1:0] rec_wrc_addr;
  wire [                     12:0] rec_wrc_bytes;
  wire [          `RPK_AXI_DW-1:0] rec_wrc_record;
  wire [          `RPK_SLOT_W-1:0] rec_wrc_tag;

  // dma command ports
  wire                             rdc_valid;
  wire                             rdc_ready;
  wire [          `RPK_RING_W-1:0] rdc_ring;
  wire [                   AW-1:0] rdc_addr;
  wire [                     12:0] rdc_bytes;
  wire                             rdc_desc;
  wire                             rdc_bank;
  wire [          `RPK_OPM_AW-1:0] rdc_word;
  wire                             rdc_le;
  wire [          `RPK_SLOT_W-1:0] rdc_tag;
  wire                             rdr_valid;
  wire [                      1:0] rdr_err;
  wire [          `RPK_SLOT_W-1:0] rdr_tag;
  wire                             rdd_valid;
  wire [          `RPK_AXI_DW-1:0] rdd_data;
  wire                             rd_ar_fire;
  wire [          `RPK_SLOT_W-1:0] rd_ar_tag;
  wire                             wrc_valid;
  wire                             wrc_ready;
  wire [          `RPK_RING_W-1:0] wrc_ring;
  wire [                   AW-1:0] wrc_addr;
  wire [                     12:0] wrc_bytes;
  wire                             wrc_le;
  wire                             wrc_kind;
  wire                             wrc_kind_n;
  wire [          `RPK_AXI_DW-1:0] wrc_record;
  wire                             wrc_bank;
  wire                             wrc_bank_n;
  wire [          `RPK_OPM_AW-1:0] wrc_word;
  wire [          `RPK_GATE_W-1:0] wrc_gate;
  wire [          `RPK_GATE_W-1:0] wrc_gate_n;
  wire                             wrc_keep;
  wire                             wrc_keep_n;
  wire [          `RPK_SLOT_W-1:0] wrc_tag;
  wire                             wrr_valid;
  wire [                      1:0] wrr_err;
  wire [          `RPK_SLOT_W-1:0] wrr_tag;
  wire                             wrr_flush;
  wire                             wr_aw_fire;
  wire [          `RPK_SLOT_W-1:0] wr_aw_tag;
  wire                             dma_flush;
  wire                             dma_idle;
  wire                             fault_gate;

  // completion request
  wire                             rec_valid;
  wire                             rec_ready;
  wire                             rec_slot;
  wire [          `RPK_RING_W-1:0] rec_ring;
  wire [           `RPK_SEQ_W-1:0] rec_seq;
  wire [                     31:0] rec_tag;
  wire [           `RPK_ERR_W-1:0] rec_code;
  wire [                   AW-1:0] rec_addr;
  wire                             rec_irq;
  wire                             rec_ack;
  wire                             rec_ack_slot;
  wire                             cpl_busy;

  // operand memory
  wire                             active_bank;
  wire                             mem_en;
  wire                             mem_we;
  wire [          `RPK_OPM_AW-1:0] mem_addr;
  wire [          `RPK_WORD_W-1:0] mem_wdata;
  wire [          `RPK_WORD_W-1:0] mem_rdata;
  wire                             d_en;
  wire                             d_we;
  wire                             d_bank;
  wire [          `RPK_OPM_AW-1:0] d_addr;
  wire [          `RPK_WORD_W-1:0] d_wdata;
  wire [          `RPK_CODE_W-1:0] d_rcode;
  wire [          `RPK_WORD_W-1:0] k_rdata;
  wire                             scrub_req;
  wire                             scrub_bank;
  wire [          `RPK_OPM_AW-1:0] scrub_last;
  wire                             scrub_busy;
  wire                             scrub_done;
  wire                             opmem_zeroize_busy;
  wire [                      1:0] sec_corrected;
  wire                             ded_fault;
  wire                             fault_conflict;

  // arithmetic command port
  wire [         `RPK_GRANT_W-1:0] grant;
  wire [            `RPK_OP_W-1:0] job_opcode;
  wire [         `RPK_CLASS_W-1:0] job_class;
  wire                             val_start;
  wire                             val_done;
  wire [           `RPK_ERR_W-1:0] val_err;
  wire [          `RPK_WORD_W-1:0] exp_word;
  wire                             val_fault_state;
  wire                             exp_start;
  wire                             exp_done;
  wire [          `RPK_GATE_W-1:0] exp_gate;
  wire [          `RPK_GATE_W-1:0] exp_gate_n;
  wire                             exp_fault_state;
  wire                             exp_fault_counter;
  wire                             val_cmd_valid;
  wire [          `RPK_UNIT_W-1:0] val_cmd_unit;
  wire [         `RPK_CMDOP_W-1:0] val_cmd_op;
  wire [             `RPK_M_W-1:0] val_cmd_m;
  wire [          `RPK_OPM_AW-1:0] val_cmd_a;
  wire [          `RPK_OPM_AW-1:0] val_cmd_b;
  wire [          `RPK_OPM_AW-1:0] val_cmd_n;
  wire [          `RPK_OPM_AW-1:0] val_cmd_d;
  wire [           `RPK_SEL_W-1:0] val_cmd_sel;
  wire                             val_cmd_swap_t;
  wire                             val_cmd_swap_f;
  wire [                      1:0] val_cmd_yone;
  wire                             val_cmd_imm;
  wire                             exp_cmd_valid;
  wire                             seq_rst_n;
  wire [          `RPK_UNIT_W-1:0] exp_cmd_unit;
  wire [         `RPK_CMDOP_W-1:0] exp_cmd_op;
  wire [             `RPK_M_W-1:0] exp_cmd_m;
  wire [          `RPK_OPM_AW-1:0] exp_cmd_a;
  wire [          `RPK_OPM_AW-1:0] exp_cmd_b;
  wire [          `RPK_OPM_AW-1:0] exp_cmd_n;
  wire [          `RPK_OPM_AW-1:0] exp_cmd_d;
  wire [           `RPK_SEL_W-1:0] exp_cmd_sel;
  wire                             exp_cmd_swap_t;
  wire                             exp_cmd_swap_f;
  wire [                      1:0] exp_cmd_yone;
  wire                             exp_cmd_imm;
  wire                             ecc_start;
  wire                             ecc_done;
  wire [          `RPK_GATE_W-1:0] ecc_gate;
  wire [          `RPK_GATE_W-1:0] ecc_gate_n;
  wire [           `RPK_ERR_W-1:0] ecc_err;
  wire                             ecc_cmd_valid;
  wire [          `RPK_UNIT_W-1:0] ecc_cmd_unit;
  wire [         `RPK_CMDOP_W-1:0] ecc_cmd_op;
  wire [             `RPK_M_W-1:0] ecc_cmd_m;
  wire [          `RPK_OPM_AW-1:0] ecc_cmd_a;
  wire [          `RPK_OPM_AW-1:0] ecc_cmd_b;
  wire [          `RPK_OPM_AW-1:0] ecc_cmd_n;
  wire [          `RPK_OPM_AW-1:0] ecc_cmd_d;
  wire [           `RPK_SEL_W-1:0] ecc_cmd_sel;
  wire                             ecc_cmd_swap_t;
  wire                             ecc_cmd_swap_f;
  wire [                      1:0] ecc_cmd_yone;
  wire                             ecc_cmd_imm;
  wire                             fr_load_valid;
  wire                             fr_load_mm;
  wire [           `RPK_SEL_W-1:0] fr_load_sel;
  wire [                      3:0] fr_load_quad;
  wire [          `RPK_WIDE_W-1:0] fr_load_data;
  wire                             ecc_mem_en;
  wire                             ecc_mem_we;
  wire [          `RPK_OPM_AW-1:0] ecc_mem_addr;
  wire [          `RPK_WORD_W-1:0] ecc_mem_wdata;
  wire                             ecc_fault_state;
  wire                             ecc_fault_counter;
  wire                             ecc_fault_swap;
  wire                             ecc_fault_parity;
  wire                             ecc_fault_cmd;
  wire                             ecc_zeroize_busy;
  wire                             cmd_valid;
  wire [          `RPK_UNIT_W-1:0] cmd_unit;
  wire [         `RPK_CMDOP_W-1:0] cmd_op;
  wire [             `RPK_M_W-1:0] cmd_m;
  wire [          `RPK_OPM_AW-1:0] cmd_a;
  wire [          `RPK_OPM_AW-1:0] cmd_b;
  wire [          `RPK_OPM_AW-1:0] cmd_n;
  wire [          `RPK_OPM_AW-1:0] cmd_d;
  wire [           `RPK_SEL_W-1:0] cmd_sel;
  wire                             cmd_swap_t;
  wire                             cmd_swap_f;
  wire [                      1:0] cmd_yone;
  wire                             cmd_imm;
  wire [           `RPK_UNITS-1:0] unit_done;
  wire [         `RPK_LFLAG_W-1:0] rsp_flags;
  wire [          `RPK_WORD_W-1:0] rsp_w0;
  wire [          `RPK_WORD_W-1:0] rsp_wtop;
  wire                             fault_swap;
  wire                             fault_cmd;
  wire                             fault_low;
  wire                             arith_zeroize_busy;

  // entropy
  wire                             ent_reserve;
  wire                             ent_cancel;
  wire [                      5:0] ent_reserve_words;
  wire                             ent_reserved;
  wire                             ent_words_ready;
  wire [           `RPK_ENT_W-1:0] ent_pop_data;
  wire                             ent_stall;
  wire                             ent_fail;

  // key store
  wire [        `RPK_SLOTS*32-1:0] slot_status;
  wire [           `RPK_SLOTS-1:0] zeroize_slots;
  wire                             zeroize_all_cmd;
  wire                             key_zeroize_busy;
  wire                             key_zeroized;
  wire                             key_done;
  wire                             key_err;
  wire                             key_mem_en;
  wire                             key_mem_we;
  wire [          `RPK_OPM_AW-1:0] key_mem_addr;
  wire [          `RPK_WORD_W-1:0] key_mem_wdata;
  wire                             key_fault_ecc;
  wire                             key_fault_state;
  wire                             fault_parity;
  wire [           `RPK_UNITS-1:0] arith_unit_done;
  wire                             val_poison;
  wire                             exp_fault_bits;
  wire                             ent_pop;
  wire [        2*`RPK_WIDE_W-1:0] fr_res_data;
  wire [                      1:0] fr_res_valid;
  wire [                      1:0] fr_res_ctx;
  wire [                      7:0] fr_res_quad;
  wire [          `RPK_SLOT_W-1:0] key_slot;
  wire                             key_inline;
  wire [                      7:0] key_type;
  wire [         `RPK_CLASS_W-1:0] key_class;
  wire [                     15:0] key_gen;
  wire                             key_end;
  wire                             pair_commit;
  wire                             pair_drop;

  // faults
  wire                             job_fault_state;
  wire                             job_fault_gate;
  wire                             job_fault_counter;
  wire                             job_fault_span;
  wire                             desc_fault_state;
  wire                             cpl_fault_state;
  wire                             dma_fault_state;
  wire                             dma_fault_counter;
  wire                             dma_zeroize_busy;
  wire                             fault_state_any;
  wire                             stores_busy;
  wire                             fm_zeroize;
  wire                             fm_clear;
  wire                             engine_clear;
  reg                              engine_clear_reg;
  reg                              zeroized_reg;

  // The arithmetic complex is cleared with the operand memory after reset, and again when an
  // engine abort drops the jobs in flight; ZEROIZED reports the first clear only. The clear is
  // registered before it fans out to every register of both complexes, so it arrives a cycle
  // after its cause.
  assign engine_clear = engine_clear_reg;
  assign zeroized = zeroized_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine_clear_reg <= 1'b1;
    end else begin
      engine_clear_reg <= opmem_zeroize_busy || abort_clear || fm_clear;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      zeroized_reg <= 1'b0;
    end else if (!opmem_zeroize_busy && !arith_zeroize_busy && !ecc_zeroize_busy) begin
      zeroized_reg <= 1'b1;
    end
  end

  // fault monitor
  assign fault_state_any = job_fault_state || desc_fault_state || val_fault_state ||
      exp_fault_state || dma_fault_state || key_fault_state || ecc_fault_state || cpl_fault_state;
  // The arithmetic and the ecc complex clear their stores in the cycle of their zeroize and
  // report busy for as long as the input is held. They take the monitor's first zeroize cycle,
  // which the operand memory's own zeroization then extends, so their busy joins the hold
  // without a loop.
  assign stores_busy = opmem_zeroize_busy || dma_zeroize_busy || key_zeroize_busy ||
      arith_zeroize_busy || ecc_zeroize_busy;

  rpk_fault_mon u_fault_mon (
      .clk          (clk),
      .rst_n        (rst_n),
      .fault_state  (fault_state_any),
      .fault_counter(exp_fault_counter || exp_fault_bits || ecc_fault_counter ||
                     job_fault_counter || dma_fault_counter || fault_low),
      .fault_swap   (fault_swap || ecc_fault_swap),
      .fault_ecc    (ded_fault || key_fault_ecc),
      .fault_gate   (fault_gate || job_fault_gate),
      .fault_parity (fault_parity || ecc_fault_parity),
      .fault_cmd    (fault_cmd || fault_conflict || ecc_fault_cmd),
      .fault_span   (job_fault_span),
      .alarm        (alarm),
      .alarm_cause  (alarm_cause),
      .zeroize      (fm_zeroize),
      .clear        (fm_clear),
      .zeroize_busy (stores_busy)
  );

  // key store
  rpk_keystore u_keystore (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_key_valid  (s_key_valid),
      .s_key_ready  (s_key_ready),
      .s_key_slot   (s_key_slot),
      .s_key_data   (s_key_data),
      .s_key_last   (s_key_last),
      .slot_status  (slot_status),
      .zeroize_slots(zeroize_slots),
      .zeroize_all  (zeroize_all_cmd || engine_abort || fm_zeroize),
      .zeroize_busy (key_zeroize_busy),
      .zeroized     (key_zeroized),
      .job_slot     (key_slot),
      .job_inline   (key_inline),
      .job_type     (key_type),
      .job_class    (key_class),
      .job_gen      (key_gen),
      .job_end      (key_end),
      .pair_commit  (pair_commit),
      .pair_drop    (pair_drop),
      .cmd_valid    (cmd_valid),
      .cmd_unit     (cmd_unit),
      .cmd_op       (cmd_op),
      .cmd_d        (cmd_d),
      .cmd_imm      (cmd_imm),
      .done         (key_done),
      .key_err      (key_err),
      .key_mem_en   (key_mem_en),
      .key_mem_we   (key_mem_we),
      .key_mem_addr (key_mem_addr),
      .key_mem_wdata(key_mem_wdata),
      .mem_rdata    (mem_rdata),
      .fault_ecc    (key_fault_ecc),
      .fault_state  (key_fault_state)
  );

  // the key store answers as its own unit of the command port
  assign unit_done = arith_unit_done | ({{(`RPK_UNITS - 1) {1'b0}}, key_done} << `RPK_UNIT_KEY);

  rpk_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .zeroized         (zeroized),
      .dma_idle         (dma_idle),
      .ring_busy        (ring_busy),
      .ring_enable      (ring_enable),
      .ring_abort       (ring_abort),
      .engine_abort     (engine_abort),
      .ring_base        (ring_base),
      .ring_size        (ring_size),
      .ring_weight      (ring_weight),
      .win_base         (win_base),
      .win_limit        (win_limit),
      .ring_head        (ring_head),
      .ring_tail        (ring_tail),
      .cpl_valid        (cpl_valid),
      .cpl_ring         (cpl_ring),
      .cpl_code         (cpl_code),
      .cpl_irq_done     (cpl_irq_done),
      .cpl_irq_error    (cpl_irq_error),
      .ring_abort_done  (ring_abort_done),
      .engine_abort_done(engine_abort_done),
      .irq              (irq),
      .slot_status      (slot_status),
      .keystore_zeroized(key_zeroized),
      .alarm            (alarm),
      .alarm_cause      (alarm_cause),
      .zeroize_slots    (zeroize_slots),
      .zeroize_all_cmd  (zeroize_all_cmd),
      .engine_abort_bad (engine_abort_bad),
      .fault_parity     (fault_parity)
  );

  rpk_ring_sched u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .eligible   (eligible),
      .weight     (ring_weight),
      .take       (take),
      .grant_valid(grant_valid),
      .grant_ring (grant_ring)
  );

  rpk_desc u_desc (
      .clk            (clk),
      .rst_n          (rst_n),
      .ring_enable    (ring_enable),
      .ring_abort     (ring_abort),
      .engine_abort   (engine_abort),
      .halt           (alarm),
      .fault_state    (desc_fault_state),
      .ring_base      (ring_base),
      .ring_size      (ring_size),
      .ring_head      (ring_head),
      .ring_tail      (ring_tail),
      .win_base       (win_base),
      .win_limit      (win_limit),
      .ring_busy      (ring_busy),
      .ring_abort_done(ring_abort_done),
      .abort_clear    (abort_clear),
      .eligible       (eligible),
      .take           (take),
      .grant_valid    (grant_valid),
      .grant_ring     (grant_ring),
      .slot_free      (slot_free),
      .slot_id        (slot_id),
      .claim          (claim),
      .claim_sweep    (claim_sweep),
      .claim_ring     (claim_ring),
      .claim_seq      (claim_seq),
      .claim_addr     (claim_addr),
      .probe_block    (probe_block),
      .load           (load),
      .load_err       (load_err),
      .load_opcode    (load_opcode),
      .load_class     (load_class),
      .load_flags     (load_flags),
      .load_slot      (load_slot),
      .load_tag       (load_tag),
      .load_keyptr    (load_keyptr),
      .load_src0      (load_src0),
      .load_src1      (load_src1),
      .load_src2      (load_src2),
      .load_dst       (load_dst),
      .rdc_valid      (desc_rdc_valid),
      .rdc_ready      (desc_rdc_ready),
      .rdc_ring       (desc_rdc_ring),
      .rdc_addr       (desc_rdc_addr),
      .rdc_bytes      (desc_rdc_bytes),
      .rdc_tag        (desc_rdc_tag),
      .rdr_valid      (rdr_valid),
      .rdr_err        (rdr_err),
      .rdr_tag        (rdr_tag),
      .rdd_valid      (rdd_valid),
      .rdd_data       (rdd_data)
  );

  rpk_job_ctrl u_job (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_abort       (ring_abort),
      .engine_abort     (engine_abort),
      .engine_abort_done(engine_abort_done),
      .abort_clear      (abort_clear),
      .ring_busy        (ring_busy),
      .alarm            (alarm),
      .alarm_zeroize    (fm_zeroize),
      .fault_state      (job_fault_state),
      .fault_gate       (job_fault_gate),
      .fault_counter    (job_fault_counter),
      .fault_span       (job_fault_span),
      .slot_free        (slot_free),
      .slot_id          (slot_id),
      .claim            (claim),
      .claim_sweep      (claim_sweep),
      .claim_ring       (claim_ring),
      .claim_seq        (claim_seq),
      .claim_addr       (claim_addr),
      .probe_block      (probe_block),
      .load             (load),
      .load_err         (load_err),
      .load_opcode      (load_opcode),
      .load_class       (load_class),
      .load_flags       (load_flags),
      .load_slot        (load_slot[`RPK_SLOT_W-1:0]),
      .load_tag         (load_tag),
      .load_keyptr      (load_keyptr),
      .load_src0        (load_src0),
      .load_src1        (load_src1),
      .load_src2        (load_src2),
      .load_dst         (load_dst),
      .dma_flush        (dma_flush),
      .dma_idle         (dma_idle),
      .rd_ar_fire       (rd_ar_fire),
      .rd_ar_tag        (rd_ar_tag),
      .rdc_valid        (fill_rdc_valid),
      .rdc_ready        (fill_rdc_ready),
      .rdc_ring         (fill_rdc_ring),
      .rdc_addr         (fill_rdc_addr),
      .rdc_bytes        (fill_rdc_bytes),
      .rdc_bank         (fill_rdc_bank),
      .rdc_word         (fill_rdc_word),
      .rdc_le           (fill_rdc_le),
      .rdc_tag          (fill_rdc_tag),
      .rdr_valid        (rdr_valid),
      .rdr_err          (rdr_err),
      .rdr_tag          (rdr_tag),
      .wrc_valid        (dst_wrc_valid),
      .wrc_ready        (dst_wrc_ready),
      .wrc_ring         (dst_wrc_ring),
      .wrc_addr         (dst_wrc_addr),
      .wrc_bytes        (dst_wrc_bytes),
      .wrc_bank         (dst_wrc_bank),
      .wrc_bank_n       (dst_wrc_bank_n),
      .wrc_word         (dst_wrc_word),
      .wrc_le           (dst_wrc_le),
      .wrc_gate         (dst_wrc_gate),
      .wrc_gate_n       (dst_wrc_gate_n),
      .wrc_keep         (dst_wrc_keep),
      .wrc_keep_n       (dst_wrc_keep_n),
      .wrc_tag          (dst_wrc_tag),
      .wrr_valid        (wrr_valid),
      .wrr_err          (wrr_err),
      .wrr_tag          (wrr_tag),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_slot         (rec_slot),
      .rec_ring         (rec_ring),
      .rec_seq          (rec_seq),
      .rec_tag          (rec_tag),
      .rec_code         (rec_code),
      .rec_addr         (rec_addr),
      .rec_irq          (rec_irq),
      .rec_ack          (rec_ack),
      .rec_ack_slot     (rec_ack_slot),
      .cpl_busy         (cpl_busy),
      .grant            (grant),
      .active_bank      (active_bank),
      .job_opcode       (job_opcode),
      .job_class        (job_class),
      .val_start        (val_start),
      .val_done         (val_done),
      .val_err          (val_err),
      .val_poison       (val_poison),
      .exp_start        (exp_start),
      .exp_done         (exp_done),
      .exp_gate         (exp_gate),
      .exp_gate_n       (exp_gate_n),
      .ecc_start        (ecc_start),
      .ecc_done         (ecc_done),
      .ecc_gate         (ecc_gate),
      .ecc_gate_n       (ecc_gate_n),
      .ecc_err          (ecc_err),
      .slot_status      (slot_status),
      .key_slot         (key_slot),
      .key_inline       (key_inline),
      .key_type         (key_type),
      .key_class        (key_class),
      .key_gen          (key_gen),
      .key_end          (key_end),
      .pair_commit      (pair_commit),
      .pair_drop        (pair_drop),
      .key_err          (key_err),
      .ent_reserve      (ent_reserve),
      .ent_reserve_words(ent_reserve_words),
      .ent_cancel       (ent_cancel),
      .ent_reserved     (ent_reserved),
      .ent_stall        (ent_stall),
      .ent_fail         (ent_fail),
      .zeroize_busy     (opmem_zeroize_busy),
      .scrub_req        (scrub_req),
      .scrub_bank       (scrub_bank),
      .scrub_last       (scrub_last),
      .scrub_done       (scrub_done)
  );

  rpk_cpl u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort_clear  (abort_clear),
      .engine_abort (engine_abort),
      .alarm        (alarm),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_slot     (rec_slot),
      .rec_ring     (rec_ring),
      .rec_seq      (rec_seq),
      .rec_tag      (rec_tag),
      .rec_code     (rec_code),
      .rec_addr     (rec_addr),
      .rec_irq      (rec_irq),
      .rec_ack      (rec_ack),
      .rec_ack_slot (rec_ack_slot),
      .wrc_valid    (rec_wrc_valid),
      .wrc_ready    (rec_wrc_ready),
      .wrc_ring     (rec_wrc_ring),
      .wrc_addr     (rec_wrc_addr),
      .wrc_bytes    (rec_wrc_bytes),
      .wrc_record   (rec_wrc_record),
      .wrc_tag      (rec_wrc_tag),
      .wrr_valid    (wrr_valid),
      .wrr_err      (wrr_err),
      .wrr_tag      (wrr_tag),
      .wrr_flush    (wrr_flush),
      .cpl_valid    (cpl_valid),
      .cpl_ring     (cpl_ring),
      .cpl_code     (cpl_code),
      .cpl_irq_done (cpl_irq_done),
      .cpl_irq_error(cpl_irq_error),
      .busy         (cpl_busy),
      .fault_state  (cpl_fault_state)
  );

  // operand fills ahead of descriptor fetches
  rpk_dma_cmd_mux #(
      .WIDTH(RD_W)
  ) u_rd_mux (
      .clk(clk),
      .rst_n(rst_n),
      .s0_valid(fill_rdc_valid),
      .s0_ready(fill_rdc_ready),
      .s0_data({
        fill_rdc_ring,
        fill_rdc_addr,
        fill_rdc_bytes,
        1'b0,
        fill_rdc_bank,
        fill_rdc_word,
        fill_rdc_le,
        fill_rdc_tag
      }),
      .s1_valid(desc_rdc_valid),
      .s1_ready(desc_rdc_ready),
      .s1_data({
        desc_rdc_ring,
        desc_rdc_addr,
        desc_rdc_bytes,
        1'b1,
        1'b0,
        {`RPK_OPM_AW{1'b0}},
        1'b0,
        desc_rdc_tag
      }),
      .m_valid(rdc_valid),
      .m_ready(rdc_ready),
      .m_data({rdc_ring, rdc_addr, rdc_bytes, rdc_desc, rdc_bank, rdc_word, rdc_le, rdc_tag})
  );

  // completion records ahead of result drains
  rpk_dma_cmd_mux #(
      .WIDTH(WR_W)
  ) u_wr_mux (
      .clk(clk),
      .rst_n(rst_n),
      .s0_valid(rec_wrc_valid),
      .s0_ready(rec_wrc_ready),
      .s0_data({
        rec_wrc_ring,
        rec_wrc_addr,
        rec_wrc_bytes,
        1'b0,
        1'b1,
        1'b0,
        rec_wrc_record,
        1'b0,
        1'b1,
        {`RPK_OPM_AW{1'b0}},
        `RPK_GATE_SHUT,
        ~`RPK_GATE_SHUT,
        1'b0,
        1'b1,
        rec_wrc_tag
      }),
      .s1_valid(dst_wrc_valid),
      .s1_ready(dst_wrc_ready),
      .s1_data({
        dst_wrc_ring,
        dst_wrc_addr,
        dst_wrc_bytes,
        dst_wrc_le,
        1'b0,
        1'b1,
        {`RPK_AXI_DW{1'b0}},
        dst_wrc_bank,
        dst_wrc_bank_n,
        dst_wrc_word,
        dst_wrc_gate,
        dst_wrc_gate_n,
        dst_wrc_keep,
        dst_wrc_keep_n,
        dst_wrc_tag
      }),
      .m_valid(wrc_valid),
      .m_ready(wrc_ready),
      .m_data({
        wrc_ring,
        wrc_addr,
        wrc_bytes,
        wrc_le,
        wrc_kind,
        wrc_kind_n,
        wrc_record,
        wrc_bank,
        wrc_bank_n,
        wrc_word,
        wrc_gate,
        wrc_gate_n,
        wrc_keep,
        wrc_keep_n,
        wrc_tag
      })
  );

  rpk_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .win_base     (win_base),
      .win_limit    (win_limit),
      .rdc_valid    (rdc_valid),
      .rdc_ready    (rdc_ready),
      .rdc_ring     (rdc_ring),
      .rdc_addr     (rdc_addr),
      .rdc_bytes    (rdc_bytes),
      .rdc_desc     (rdc_desc),
      .rdc_bank     (rdc_bank),
      .rdc_word     (rdc_word),
      .rdc_le       (rdc_le),
      .rdc_tag      (rdc_tag),
      .rdr_valid    (rdr_valid),
      .rdr_err      (rdr_err),
      .rdr_tag      (rdr_tag),
      .rdd_valid    (rdd_valid),
      .rdd_data     (rdd_data),
      .rd_ar_fire   (rd_ar_fire),
      .rd_ar_tag    (rd_ar_tag),
      .wrc_valid    (wrc_valid),
      .wrc_ready    (wrc_ready),
      .wrc_ring     (wrc_ring),
      .wrc_addr     (wrc_addr),
      .wrc_bytes    (wrc_bytes),
      .wrc_le       (wrc_le),
      .wrc_kind     (wrc_kind),
      .wrc_kind_n   (wrc_kind_n),
      .wrc_record   (wrc_record),
      .wrc_bank     (wrc_bank),
      .wrc_bank_n   (wrc_bank_n),
      .wrc_word     (wrc_word),
      .wrc_gate     (wrc_gate),
      .wrc_gate_n   (wrc_gate_n),
      .wrc_keep     (wrc_keep),
      .wrc_keep_n   (wrc_keep_n),
      .wrc_tag      (wrc_tag),
      .wrr_valid    (wrr_valid),
      .wrr_err      (wrr_err),
      .wrr_tag      (wrr_tag),
      .wrr_flush    (wrr_flush),
      .wr_aw_fire   (wr_aw_fire),
      .wr_aw_tag    (wr_aw_tag),
      .d_en         (d_en),
      .d_we         (d_we),
      .d_bank       (d_bank),
      .d_addr       (d_addr),
      .d_wdata      (d_wdata),
      .d_rcode      (d_rcode),
      .flush        (dma_flush),
      .flush_bad    (engine_abort_bad),
      .alarm        (alarm),
      .zeroize      (fm_zeroize),
      .zeroize_busy (dma_zeroize_busy),
      .idle         (dma_idle),
      .fault_gate   (fault_gate),
      .fault_state  (dma_fault_state),
      .fault_counter(dma_fault_counter)
  );

  rpk_opmem u_opmem (
      .clk           (clk),
      .rst_n         (rst_n),
      .active_bank   (active_bank),
      .a_en          (mem_en),
      .a_we          (mem_we),
      .a_addr        (mem_addr),
      .a_wdata       (mem_wdata),
      .a_rdata       (mem_rdata),
      .d_en          (d_en),
      .d_we          (d_we),
      .d_bank        (d_bank),
      .d_addr        (d_addr),
      .d_wdata       (d_wdata),
      .d_rcode       (d_rcode),
      .k_en          (1'b0),
      .k_we          (1'b0),
      .k_addr        ({`RPK_OPM_AW{1'b0}}),
      .k_wdata       ({`RPK_WORD_W{1'b0}}),
      .k_rdata       (k_rdata),
      .scrub_req     (scrub_req),
      .scrub_bank    (scrub_bank),
      .scrub_last    (scrub_last),
      .scrub_busy    (scrub_busy),
      .scrub_done    (scrub_done),
      .zeroize       (fm_zeroize),
      .zeroize_busy  (opmem_zeroize_busy),
      .sec_corrected (sec_corrected),
      .ded_fault     (ded_fault),
      .fault_conflict(fault_conflict)
  );

  rpk_entropy u_entropy (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (zeroized && key_zeroized && !alarm),
      .zeroize        (opmem_zeroize_busy || fm_zeroize),
      .s_entropy_valid(s_entropy_valid),
      .s_entropy_ready(s_entropy_ready),
      .s_entropy_data (s_entropy_data),
      .reserve        (ent_reserve),
      .reserve_words  (ent_reserve_words),
      .cancel         (ent_cancel),
      .reserved       (ent_reserved),
      .words_ready    (ent_words_ready),
      .pop            (ent_pop),
      .pop_data       (ent_pop_data),
      .stall          (ent_stall),
      .fail           (ent_fail)
  );

  rpk_arith u_arith (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_unit     (cmd_unit),
      .cmd_op       (cmd_op),
      .cmd_m        (cmd_m),
      .cmd_a        (cmd_a),
      .cmd_b        (cmd_b),
      .cmd_n        (cmd_n),
      .cmd_d        (cmd_d),
      .cmd_sel      (cmd_sel),
      .cmd_swap_t   (cmd_swap_t),
      .cmd_swap_f   (cmd_swap_f),
      .cmd_yone     (cmd_yone),
      .cmd_imm      (cmd_imm),
      .unit_done    (arith_unit_done),
      .rsp_flags    (rsp_flags),
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop),
      .mem_en       (mem_en),
      .mem_we       (mem_we),
      .mem_addr     (mem_addr),
      .mem_wdata    (mem_wdata),
      .mem_rdata    (mem_rdata),
      .key_mem_en   (key_mem_en),
      .key_mem_we   (key_mem_we),
      .key_mem_addr (key_mem_addr),
      .key_mem_wdata(key_mem_wdata),
      .ent_valid    (ent_words_ready),
      .ent_data     (ent_pop_data),
      .ent_pop      (ent_pop),
      .ecc_mem_en   (ecc_mem_en),
      .ecc_mem_we   (ecc_mem_we),
      .ecc_mem_addr (ecc_mem_addr),
      .ecc_mem_wdata(ecc_mem_wdata),
      .fr_res_valid (fr_res_valid),
      .fr_res_ctx   (fr_res_ctx),
      .fr_res_quad  (fr_res_quad),
      .fr_res_data  (fr_res_data),
      .fr_load_valid(fr_load_valid),
      .fr_load_mm   (fr_load_mm),
      .fr_load_sel  (fr_load_sel),
      .fr_load_quad (fr_load_quad),
      .fr_load_data (fr_load_data),
      .fault_swap   (fault_swap),
      .fault_cmd    (fault_cmd),
      .fault_low    (fault_low),
      .zeroize      (engine_clear),
      .zeroize_busy (arith_zeroize_busy)
  );

  rpk_cmd_mux u_cmd_mux (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant         (grant),
      .val_cmd_valid (val_cmd_valid && !alarm),
      .val_cmd_unit  (val_cmd_unit),
      .val_cmd_op    (val_cmd_op),
      .val_cmd_m     (val_cmd_m),
      .val_cmd_a     (val_cmd_a),
      .val_cmd_b     (val_cmd_b),
      .val_cmd_n     (val_cmd_n),
      .val_cmd_d     (val_cmd_d),
      .val_cmd_sel   (val_cmd_sel),
      .val_cmd_swap_t(val_cmd_swap_t),
      .val_cmd_swap_f(val_cmd_swap_f),
      .val_cmd_yone  (val_cmd_yone),
      .val_cmd_imm   (val_cmd_imm),
      .exp_cmd_valid (exp_cmd_valid && !alarm),
      .exp_cmd_unit  (exp_cmd_unit),
      .exp_cmd_op    (exp_cmd_op),
      .exp_cmd_m     (exp_cmd_m),
      .exp_cmd_a     (exp_cmd_a),
      .exp_cmd_b     (exp_cmd_b),
      .exp_cmd_n     (exp_cmd_n),
      .exp_cmd_d     (exp_cmd_d),
      .exp_cmd_sel   (exp_cmd_sel),
      .exp_cmd_swap_t(exp_cmd_swap_t),
      .exp_cmd_swap_f(exp_cmd_swap_f),
      .exp_cmd_yone  (exp_cmd_yone),
      .exp_cmd_imm   (exp_cmd_imm),
      .ecc_cmd_valid (ecc_cmd_valid && !alarm),
      .ecc_cmd_unit  (ecc_cmd_unit),
      .ecc_cmd_op    (ecc_cmd_op),
      .ecc_cmd_m     (ecc_cmd_m),
      .ecc_cmd_a     (ecc_cmd_a),
      .ecc_cmd_b     (ecc_cmd_b),
      .ecc_cmd_n     (ecc_cmd_n),
      .ecc_cmd_d     (ecc_cmd_d),
      .ecc_cmd_sel   (ecc_cmd_sel),
      .ecc_cmd_swap_t(ecc_cmd_swap_t),
      .ecc_cmd_swap_f(ecc_cmd_swap_f),
      .ecc_cmd_yone  (ecc_cmd_yone),
      .ecc_cmd_imm   (ecc_cmd_imm),
      .cmd_valid     (cmd_valid),
      .cmd_unit      (cmd_unit),
      .cmd_op        (cmd_op),
      .cmd_m         (cmd_m),
      .cmd_a         (cmd_a),
      .cmd_b         (cmd_b),
      .cmd_n         (cmd_n),
      .cmd_d         (cmd_d),
      .cmd_sel       (cmd_sel),
      .cmd_swap_t    (cmd_swap_t),
      .cmd_swap_f    (cmd_swap_f),
      .cmd_yone      (cmd_yone),
      .cmd_imm       (cmd_imm)
  );

  // the alarm drops the grant, so the validator and the sequencer stop with it and hold no
  // command for a unit that is being zeroized
  assign seq_rst_n = rst_n && !alarm;

  rpk_validator u_validator (
      .clk        (clk),
      .rst_n      (seq_rst_n),
      .start      (val_start),
      .opcode     (job_opcode),
      .job_class  (job_class),
      .key_inline (key_inline),
      .done       (val_done),
      .err        (val_err),
      .poison     (val_poison),
      .exp_word   (exp_word),
      .fault_state(val_fault_state),
      .cmd_valid  (val_cmd_valid),
      .cmd_unit   (val_cmd_unit),
      .cmd_op     (val_cmd_op),
      .cmd_m      (val_cmd_m),
      .cmd_a      (val_cmd_a),
      .cmd_b      (val_cmd_b),
      .cmd_n      (val_cmd_n),
      .cmd_d      (val_cmd_d),
      .cmd_sel    (val_cmd_sel),
      .cmd_swap_t (val_cmd_swap_t),
      .cmd_swap_f (val_cmd_swap_f),
      .cmd_yone   (val_cmd_yone),
      .cmd_imm    (val_cmd_imm),
      .unit_done  (unit_done),
      .rsp_flags  (rsp_flags),
      .rsp_w0     (rsp_w0),
      .rsp_wtop   (rsp_wtop)
  );

  rpk_expseq u_expseq (
      .clk          (clk),
      .rst_n        (seq_rst_n),
      .start        (exp_start),
      .opcode       (job_opcode),
      .job_class    (job_class),
      .exp_word     (exp_word),
      .done         (exp_done),
      .gate         (exp_gate),
      .gate_n       (exp_gate_n),
      .fault_state  (exp_fault_state),
      .fault_counter(exp_fault_counter),
      .fault_bits   (exp_fault_bits),
      .cmd_valid    (exp_cmd_valid),
      .cmd_unit     (exp_cmd_unit),
      .cmd_op       (exp_cmd_op),
      .cmd_m        (exp_cmd_m),
      .cmd_a        (exp_cmd_a),
      .cmd_b        (exp_cmd_b),
      .cmd_n        (exp_cmd_n),
      .cmd_d        (exp_cmd_d),
      .cmd_sel      (exp_cmd_sel),
      .cmd_swap_t   (exp_cmd_swap_t),
      .cmd_swap_f   (exp_cmd_swap_f),
      .cmd_yone     (exp_cmd_yone),
      .cmd_imm      (exp_cmd_imm),
      .unit_done    (unit_done),
      .rsp_flags    (rsp_flags),
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop)
  );

  rpk_ecc u_ecc (
      .clk          (clk),
      .rst_n        (seq_rst_n),
      .start        (ecc_start),
      .opcode       (job_opcode),
      .curve        (job_class),
      .done         (ecc_done),
      .gate         (ecc_gate),
      .gate_n       (ecc_gate_n),
      .err          (ecc_err),
      .cmd_valid    (ecc_cmd_valid),
      .cmd_unit     (ecc_cmd_unit),
      .cmd_op       (ecc_cmd_op),
      .cmd_m        (ecc_cmd_m),
      .cmd_a        (ecc_cmd_a),
      .cmd_b        (ecc_cmd_b),
      .cmd_n        (ecc_cmd_n),
      .cmd_d        (ecc_cmd_d),
      .cmd_sel      (ecc_cmd_sel),
      .cmd_swap_t   (ecc_cmd_swap_t),
      .cmd_swap_f   (ecc_cmd_swap_f),
      .cmd_yone     (ecc_cmd_yone),
      .cmd_imm      (ecc_cmd_imm),
      .unit_done    (unit_done),
      .rsp_flags    (rsp_flags),
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop),
      .fr_res_valid (fr_res_valid),
      .fr_res_ctx   (fr_res_ctx),
      .fr_res_quad  (fr_res_quad),
      .fr_res_data  (fr_res_data),
      .fr_load_valid(fr_load_valid),
      .fr_load_mm   (fr_load_mm),
      .fr_load_sel  (fr_load_sel),
      .fr_load_quad (fr_load_quad),
      .fr_load_data (fr_load_data),
      .ecc_mem_en   (ecc_mem_en),
      .ecc_mem_we   (ecc_mem_we),
      .ecc_mem_addr (ecc_mem_addr),
      .ecc_mem_wdata(ecc_mem_wdata),
      .mem_rdata    (mem_rdata),
      .fault_state  (ecc_fault_state),
      .fault_counter(ecc_fault_counter),
      .fault_swap   (ecc_fault_swap),
      .fault_parity (ecc_fault_parity),
      .fault_cmd    (ecc_fault_cmd),
      .zeroize      (engine_clear),
      .zeroize_busy (ecc_zeroize_busy)
  );

  wire unused_top = ^{load_slot[7:3], wr_aw_fire, wr_aw_tag, k_rdata, scrub_busy, sec_corrected};

endmodule
