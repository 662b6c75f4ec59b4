`include "rpk_defs.vh"

module rpk_ecc (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     start,
    input  wire [    `RPK_OP_W-1:0] opcode,
    input  wire [ `RPK_CLASS_W-1:0] curve,
    output wire                     done,
    output wire [  `RPK_GATE_W-1:0] gate,
    output wire [  `RPK_GATE_W-1:0] gate_n,
    output wire [   `RPK_ERR_W-1:0] err,
    output wire                     cmd_valid,
    output wire [  `RPK_UNIT_W-1:0] cmd_unit,
    output wire [ `RPK_CMDOP_W-1:0] cmd_op,
    output wire [     `RPK_M_W-1:0] cmd_m,
    output wire [  `RPK_OPM_AW-1:0] cmd_a,
    output wire [  `RPK_OPM_AW-1:0] cmd_b,
    output wire [  `RPK_OPM_AW-1:0] cmd_n,
    output wire [  `RPK_OPM_AW-1:0] cmd_d,
    output wire [   `RPK_SEL_W-1:0] cmd_sel,
    output wire                     cmd_swap_t,
    output wire                     cmd_swap_f,
    output wire [              1:0] cmd_yone,
    output wire                     cmd_imm,
    input  wire [   `RPK_UNITS-1:0] unit_done,
    // the file's compares carry the flags that the programs read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `RPK_LFLAG_W-1:0] rsp_flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `RPK_WORD_W-1:0] rsp_w0,
    input  wire [  `RPK_WORD_W-1:0] rsp_wtop,
    input  wire [              1:0] fr_res_valid,
    input  wire [              1:0] fr_res_ctx,
    input  wire [              7:0] fr_res_quad,
    input  wire [2*`RPK_WIDE_W-1:0] fr_res_data,
    output wire                     fr_load_valid,
    output wire                     fr_load_mm,
    output wire [   `RPK_SEL_W-1:0] fr_load_sel,
    output wire [              3:0] fr_load_quad,
    output wire [  `RPK_WIDE_W-1:0] fr_load_data,
    output wire                     ecc_mem_en,
    output wire                     ecc_mem_we,
    output wire [  `RPK_OPM_AW-1:0] ecc_mem_addr,
    output wire [  `RPK_WORD_W-1:0] ecc_mem_wdata,
    input  wire [  `RPK_WORD_W-1:0] mem_rdata,
    output wire                     fault_state,
    output wire                     fault_counter,
    output wire                     fault_swap,
    output wire                     fault_parity,
    output wire                     fault_cmd,
    input  wire                     zeroize,
    output wire                     zeroize_busy
);

  wire                    frf_valid;
  wire [   `RPK_FU_W-1:0] frf_unit;
  wire [  `RPK_FOP_W-1:0] frf_op;
  wire [             1:0] frf_q;
  wire [             3:0] frf_m;
  wire                    frf_modn;
  wire [ `RPK_FRF_RW-1:0] frf_d;
  wire [ `RPK_FRF_RW-1:0] frf_a;
  wire [ `RPK_FRF_RW-1:0] frf_b;
  wire [   `RPK_EK_W-1:0] frf_k;
  wire [ `RPK_OPM_AW-1:0] frf_addr;
  wire                    frf_mm;
  wire [  `RPK_SEL_W-1:0] frf_sel;
  wire                    frf_swap_t;
  wire                    frf_swap_f;
  wire [ `RPK_FUNITS-1:0] frf_done;
  wire [`RPK_FFLAG_W-1:0] frf_flags;
  wire                    cap_valid;
  wire                    cap_mm;
  wire [ `RPK_FRF_RW-1:0] cap_a;
  wire [ `RPK_FRF_RW-1:0] cap_b;
  wire [             1:0] cap_en;
  wire [  `RPK_EPC_W-1:0] ucode_pc;
  wire [     `RPK_EI_W:0] ucode_word;
  wire [`RPK_CLASS_W-1:0] const_curve;
  wire [   `RPK_EK_W-1:0] const_k;
  wire [             1:0] const_index;
  wire [ `RPK_WIDE_W-1:0] const_data;
  wire [ `RPK_ECNT_W-1:0] chain_round;
  wire [  `RPK_ECH_W-1:0] chain_data;
  wire [ `RPK_ECNT_W-1:0] chain_last_p;
  wire [ `RPK_ECNT_W-1:0] chain_last_n;
  wire [ `RPK_ECNT_W-1:0] chain_last_pn;
  wire [ `RPK_ECNT_W-1:0] fold_last;
  // read by the unit bench
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    ladder_step;
  /* verilator lint_on UNUSEDSIGNAL */
  // the file follows zeroize with its busy output, which would hold the fault
  // monitor's zeroize for ever
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    frf_zeroize_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  reg                     zeroize_d_reg;
  reg                     zeroize_dd_reg;

  // the job's curve stays on the port until the next start
  reg  [`RPK_CLASS_W-1:0] curve_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      curve_reg <= `RPK_CURVE_P256;
    end else if (start) begin
      curve_reg <= curve;
    end
  end

  // the file and the sequencer are clear after the first cycle of zeroize, so
  // busy covers its first two cycles; these delays need no reset, because the
  // alarm holds rst_n low while zeroize is high
  always @(posedge clk) begin
    zeroize_d_reg  <= zeroize;
    zeroize_dd_reg <= zeroize_d_reg;
  end

  assign zeroize_busy = zeroize && !zeroize_dd_reg;

  rpk_eccseq u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .opcode       (opcode),
      .curve        (curve),
      .done         (done),
      .gate         (gate),
      .gate_n       (gate_n),
      .err          (err),
      .ladder_step  (ladder_step),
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
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop),
      .frf_valid    (frf_valid),
      .frf_unit     (frf_unit),
      .frf_op       (frf_op),
      .frf_q        (frf_q),
      .frf_m        (frf_m),
      .frf_modn     (frf_modn),
      .frf_d        (frf_d),
      .frf_a        (frf_a),
      .frf_b        (frf_b),
      .frf_k        (frf_k),
      .frf_addr     (frf_addr),
      .frf_mm       (frf_mm),
      .frf_sel      (frf_sel),
      .frf_swap_t   (frf_swap_t),
      .frf_swap_f   (frf_swap_f),
      .frf_done     (frf_done),
      .frf_flags    (frf_flags),
      .cap_valid    (cap_valid),
      .cap_mm       (cap_mm),
      .cap_a        (cap_a),
      .cap_b        (cap_b),
      .cap_en       (cap_en),
      .ucode_pc     (ucode_pc),
      .ucode_word   (ucode_word),
      .chain_round  (chain_round),
      .chain_data   (chain_data),
      .chain_last_p (chain_last_p),
      .chain_last_n (chain_last_n),
      .chain_last_pn(chain_last_pn),
      .fold_last    (fold_last),
      .fault_state  (fault_state),
      .fault_counter(fault_counter),
      .fault_parity (fault_parity),
      .zeroize      (zeroize)
  );

  rpk_ecc_ucode u_ucode (
      .pc  (ucode_pc),
      .word(ucode_word)
  );

  rpk_ecc_frf u_frf (
      .clk          (clk),
      .rst_n        (rst_n),
      .curve        (curve_reg),
      .frf_valid    (frf_valid),
      .frf_unit     (frf_unit),
      .frf_op       (frf_op),
      .frf_q        (frf_q),
      .frf_m        (frf_m),
      .frf_modn     (frf_modn),
      .frf_d        (frf_d),
      .frf_a        (frf_a),
      .frf_b        (frf_b),
      .frf_k        (frf_k),
      .frf_addr     (frf_addr),
      .frf_mm       (frf_mm),
      .frf_sel      (frf_sel),
      .frf_swap_t   (frf_swap_t),
      .frf_swap_f   (frf_swap_f),
      .frf_done     (frf_done),
      .frf_flags    (frf_flags),
      .cap_valid    (cap_valid),
      .cap_mm       (cap_mm),
      .cap_a        (cap_a),
      .cap_b        (cap_b),
      .cap_en       (cap_en),
      .fr_res_valid (fr_res_valid),
      .fr_res_ctx   (fr_res_ctx),
      .fr_res_quad  (fr_res_quad),
      .fr_res_data  (fr_res_data),
      .fr_load_valid(fr_load_valid),
      .fr_load_mm   (fr_load_mm),
      .fr_load_sel  (fr_load_sel),
      .fr_load_quad (fr_load_quad),
      .fr_load_data (fr_load_data),
      .mem_en       (ecc_mem_en),
      .mem_we       (ecc_mem_we),
      .mem_addr     (ecc_mem_addr),
      .mem_wdata    (ecc_mem_wdata),
      .mem_rdata    (mem_rdata),
      .const_curve  (const_curve),
      .const_k      (const_k),
      .const_index  (const_index),
      .const_data   (const_data),
      .fault_swap   (fault_swap),
      .fault_cmd    (fault_cmd),
      .zeroize      (zeroize),
      .zeroize_busy (frf_zeroize_busy)
  );

  rpk_ecc_curves u_curves (
      .clk          (clk),
      .quad_curve   (const_curve),
      .quad_k       (const_k),
      .quad_index   (const_index),
      .quad_data    (const_data),
      .chain_curve  (curve_reg),
      .chain_round  (chain_round),
      .chain_data   (chain_data),
      .chain_last_p (chain_last_p),
      .chain_last_n (chain_last_n),
      .chain_last_pn(chain_last_pn),
      .fold_last    (fold_last)
  );

endmodule
