`include "rpk_defs.vh"

module tb_ecc (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     alarm,
    input  logic                     start,
    input  logic [    `RPK_OP_W-1:0] opcode,
    input  logic [ `RPK_CLASS_W-1:0] curve,
    input  logic                     zeroize,
    // backdoor of the memory model
    input  logic                     active_bank,
    input  logic                     bd_bank,
    input  logic                     bd_we,
    input  logic                     bd_clear,
    input  logic [  `RPK_OPM_AW-1:0] bd_addr,
    input  logic [  `RPK_WORD_W-1:0] bd_wdata,
    output logic [  `RPK_WORD_W-1:0] bd_rdata,
    // entropy source, driven and recorded by the driver
    input  logic                     ent_valid,
    input  logic [  `RPK_WORD_W-1:0] ent_data,
    output logic                     ent_pop,
    // key unit model: slot scalar or inline key
    input  logic                     key_inline,
    input  logic [9*`RPK_WORD_W-1:0] key_slot_d,
    output logic [              7:0] key_pub_count,
    output logic [              7:0] key_sec_count,
    output logic [              7:0] key_other_count,
    output logic                     key_sec_imm,
    output logic [  `RPK_OPM_AW-1:0] key_sec_d,
    output logic                     key_busy_error,
    output logic                     key_order_error,
    output logic                     key_mem_active,
    // memory model observations, since the last start
    output logic [             15:0] high_writes,
    output logic                     port_busy,
    // outputs of the complex
    output logic                     done,
    output logic [  `RPK_GATE_W-1:0] gate,
    output logic [  `RPK_GATE_W-1:0] gate_n,
    output logic [   `RPK_ERR_W-1:0] err,
    output logic [              6:0] faults,
    output logic                     ecc_zeroize_busy,
    output logic                     arith_zeroize_busy,
    output logic                     step_mark,
    output logic [   `RPK_EPC_W-1:0] seq_pc,
    output logic                     frf_zero,
    output logic                     seq_zero,
    output logic [              1:0] zero_flags_named,
    // trace of the command, load and memory ports, for the timing comparison
    output logic                     cmd_valid,
    output logic [  `RPK_UNIT_W-1:0] cmd_unit,
    output logic [ `RPK_CMDOP_W-1:0] cmd_op,
    output logic [     `RPK_M_W-1:0] cmd_m,
    output logic [  `RPK_OPM_AW-1:0] cmd_a,
    output logic [  `RPK_OPM_AW-1:0] cmd_b,
    output logic [  `RPK_OPM_AW-1:0] cmd_n,
    output logic [  `RPK_OPM_AW-1:0] cmd_d,
    output logic [   `RPK_SEL_W-1:0] cmd_sel,
    output logic [              1:0] cmd_yone,
    output logic                     cmd_imm,
    output logic                     fr_load_valid,
    output logic                     fr_load_mm,
    output logic [   `RPK_SEL_W-1:0] fr_load_sel,
    output logic [              3:0] fr_load_quad,
    output logic [              1:0] fr_res_valid,
    output logic [2*`RPK_WIDE_W-1:0] fr_res_data,
    output logic [              1:0] fr_res_ctx,
    output logic [              7:0] fr_res_quad,
    output logic                     mem_en,
    output logic                     mem_we,
    output logic [  `RPK_OPM_AW-1:0] mem_addr,
    output logic [  `RPK_WORD_W-1:0] mem_wdata
);

  logic cmd_swap_t, cmd_swap_f;
  logic [`RPK_UNITS-1:0] unit_done, arith_done;
  logic [`RPK_LFLAG_W-1:0] rsp_flags;
  logic [`RPK_WORD_W-1:0] rsp_w0, rsp_wtop;
  logic [`RPK_WIDE_W-1:0] fr_load_data;
  logic ecc_mem_en, ecc_mem_we;
  logic [`RPK_OPM_AW-1:0] ecc_mem_addr;
  logic [`RPK_WORD_W-1:0] ecc_mem_wdata;
  logic [`RPK_WORD_W-1:0] mem_rdata;
  logic ecc_fault_state, ecc_fault_counter, ecc_fault_swap, ecc_fault_parity, ecc_fault_cmd;
  logic arith_fault_swap, arith_fault_cmd;
  logic key_mem_en, key_mem_we;
  logic [`RPK_OPM_AW-1:0] key_mem_addr;
  logic [`RPK_WORD_W-1:0] key_mem_wdata;
  logic key_done;
  logic seq_rst_n;

  // the top resets the complex on reset and on the alarm
  assign seq_rst_n = rst_n && !alarm;

  rpk_ecc u_ecc (
      .clk          (clk),
      .rst_n        (seq_rst_n),
      .start        (start),
      .opcode       (opcode),
      .curve        (curve),
      .done         (done),
      .gate         (gate),
      .gate_n       (gate_n),
      .err          (err),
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
      .zeroize      (zeroize),
      .zeroize_busy (ecc_zeroize_busy)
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
      .unit_done    (arith_done),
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
      .ent_valid    (ent_valid),
      .ent_data     (ent_data),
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
      .fault_swap   (arith_fault_swap),
      .fault_cmd    (arith_fault_cmd),
      .zeroize      (zeroize),
      .zeroize_busy (arith_zeroize_busy)
  );

  always_comb begin
    unit_done = arith_done;
    unit_done[`RPK_UNIT_KEY] = key_done;
  end

  assign faults = {
    arith_fault_cmd,
    arith_fault_swap,
    ecc_fault_cmd,
    ecc_fault_parity,
    ecc_fault_swap,
    ecc_fault_counter,
    ecc_fault_state
  };

  // key unit model
  // done RPK_T_KEY(w) cycles after the issue; a slot KEY_SEC writes word i of
  // the scalar, or of the value 1, in cycle i + 3 after the issue as the key
  // store does
  localparam int KEY_WORDS_MAX = 9;

  logic key_run;
  int key_cycle, key_latency, key_words;
  logic key_write;
  logic key_imm;
  logic [`RPK_OPM_AW-1:0] key_base;
  logic [KEY_WORDS_MAX*`RPK_WORD_W-1:0] key_data;
  int key_index;
  int key_word;
  logic key_cmd;

  assign key_cmd = cmd_valid && (cmd_unit == `RPK_UNIT_KEY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_run <= 1'b0;
      key_cycle <= 0;
      key_latency <= 0;
      key_words <= 0;
      key_write <= 1'b0;
      key_imm <= 1'b0;
      key_base <= '0;
      key_pub_count <= '0;
      key_sec_count <= '0;
      key_other_count <= '0;
      key_sec_imm <= 1'b0;
      key_sec_d <= '0;
      key_busy_error <= 1'b0;
      key_order_error <= 1'b0;
    end else begin
      if (start) begin
        key_pub_count <= '0;
        key_sec_count <= '0;
        key_other_count <= '0;
        key_sec_imm <= 1'b0;
        key_sec_d <= '0;
        key_busy_error <= 1'b0;
        key_order_error <= 1'b0;
      end

      if (key_run) begin
        key_cycle <= key_cycle + 1;
        if (key_cycle == key_latency) key_run <= 1'b0;
      end

      if (key_cmd) begin
        if (key_run) key_busy_error <= 1'b1;
        key_run   <= 1'b1;
        key_cycle <= 1;
        key_base  <= cmd_d;
        key_imm   <= cmd_imm;
        key_data  <= key_slot_d;
        case (cmd_op)
          `RPK_KEY_PUB: begin
            key_pub_count <= key_pub_count + 8'd1;
            key_words <= 1;
            key_latency <= `RPK_T_KEY(1);
            key_write <= 1'b0;
            if (key_pub_count != 8'd0 || key_sec_count != 8'd0) key_order_error <= 1'b1;
          end
          `RPK_KEY_SEC: begin
            key_sec_count <= key_sec_count + 8'd1;
            key_sec_imm <= cmd_imm;
            key_sec_d <= cmd_d;
            key_words <= int'(`RPK_ECC_M(curve));
            key_latency <= `RPK_T_KEY(int'(`RPK_ECC_M(curve)));
            key_write <= !key_inline;
            if (key_pub_count != 8'd1 || key_sec_count != 8'd0) key_order_error <= 1'b1;
          end
          default: begin
            key_other_count <= key_other_count + 8'd1;
            key_words <= 0;
            key_latency <= `RPK_T_KEY(0);
            key_write <= 1'b0;
          end
        endcase
      end
    end
  end

  assign key_done = key_run && (key_cycle == key_latency);
  assign key_index = key_cycle - 3;
  assign key_mem_en = key_run && key_write && (key_cycle >= 3) && (key_index < key_words);
  assign key_mem_we = key_mem_en;
  assign key_mem_active = key_mem_en;
  assign key_mem_addr = key_base + `RPK_OPM_AW'(key_index);
  assign key_word = (key_index >= 0 && key_index < KEY_WORDS_MAX) ? key_index : 0;
  always_comb begin
    key_mem_wdata = '0;
    if (key_imm) key_mem_wdata = key_data[key_word*`RPK_WORD_W+:`RPK_WORD_W];
    else if (key_index == 0) key_mem_wdata = `RPK_WORD_W'd1;
  end

  // operand memory model: 64-bit words without check bits, read data two
  // cycles after the address, held until the next read
  // two banks: the arithmetic port uses the active one, the backdoor names its own
  logic [`RPK_WORD_W-1:0] mem[2*`RPK_OPM_DEPTH];
  logic [`RPK_WORD_W-1:0] read_stage_reg, read_data_reg;

  always_ff @(posedge clk) begin
    if (bd_clear) begin
      for (int i = 0; i < `RPK_OPM_DEPTH; i++) mem[{bd_bank, `RPK_OPM_AW'(i)}] <= '0;
    end else if (bd_we) begin
      mem[{bd_bank, bd_addr}] <= bd_wdata;
    end else if (mem_en && mem_we) begin
      mem[{active_bank, mem_addr}] <= mem_wdata;
    end
    if (mem_en && !mem_we) read_stage_reg <= mem[{active_bank, mem_addr}];
    read_data_reg <= read_stage_reg;
  end

  assign mem_rdata = read_data_reg;
  assign bd_rdata  = mem[{bd_bank, bd_addr}];
  assign port_busy = mem_en;

  always_ff @(posedge clk) begin
    if (!rst_n || start) high_writes <= '0;
    else if (mem_en && mem_we && mem_addr > `RPK_LAY_ECC_LAST && high_writes != 16'hffff)
      high_writes <= high_writes + 16'd1;
  end

  // program counter of the sequencer, for the phase figures
`ifdef ECC_PC_MARK
  assign seq_pc = `ECC_PC_MARK;
`else
  assign seq_pc = '0;
`endif

  // ladder step mark, once the sequencer names one
`ifdef ECC_STEP_MARK
  assign step_mark = `ECC_STEP_MARK;
`else
  assign step_mark = 1'b0;
`endif

  // every data register of the file, and of the sequencer, is zero
`ifdef ECC_FRF_ZERO
  assign frf_zero = `ECC_FRF_ZERO;
  assign zero_flags_named[0] = 1'b1;
`else
  assign frf_zero = 1'b0;
  assign zero_flags_named[0] = 1'b0;
`endif
`ifdef ECC_SEQ_ZERO
  assign seq_zero = `ECC_SEQ_ZERO;
  assign zero_flags_named[1] = 1'b1;
`else
  assign seq_zero = 1'b0;
  assign zero_flags_named[1] = 1'b0;
`endif

endmodule
