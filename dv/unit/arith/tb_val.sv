`include "rpk_defs.vh"

module tb_val (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic [   `RPK_OP_W-1:0] opcode,
    input  logic [`RPK_CLASS_W-1:0] job_class,
    input  logic                    key_inline,
    input  logic                    key_done,
    output logic                    done,
    output logic [  `RPK_ERR_W-1:0] err,
    output logic                    poison,
    output logic                    cmd_valid,
    output logic [ `RPK_UNIT_W-1:0] cmd_unit,
    output logic [`RPK_CMDOP_W-1:0] cmd_op,
    output logic                    cmd_imm,
    output logic                    mem_en,
    output logic                    mem_we,
    output logic [ `RPK_OPM_AW-1:0] mem_addr,
    output logic [ `RPK_WORD_W-1:0] mem_wdata,
    input  logic [ `RPK_WORD_W-1:0] mem_rdata,
    output logic                    faults
);

  logic [  `RPK_UNITS-1:0] arith_done;
  logic [  `RPK_UNITS-1:0] unit_done;
  logic [`RPK_LFLAG_W-1:0] rsp_flags;
  logic [`RPK_WORD_W-1:0] rsp_w0, rsp_wtop, exp_word;
  logic [`RPK_M_W-1:0] cmd_m;
  logic [`RPK_OPM_AW-1:0] cmd_a, cmd_b, cmd_n, cmd_d;
  logic [`RPK_SEL_W-1:0] cmd_sel;
  logic cmd_swap_t, cmd_swap_f;
  logic [1:0] cmd_yone;
  logic fault_state, fault_swap, fault_cmd, zeroize_busy;

  // the key store answers outside the complex
  assign unit_done = arith_done | ({`RPK_UNITS{key_done}} & (`RPK_UNITS'd1 << `RPK_UNIT_KEY));
  assign faults = fault_state || fault_swap || fault_cmd;

  rpk_validator u_validator (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .opcode     (opcode),
      .job_class  (job_class),
      .key_inline (key_inline),
      .done       (done),
      .err        (err),
      .poison     (poison),
      .exp_word   (exp_word),
      .fault_state(fault_state),
      .cmd_valid  (cmd_valid),
      .cmd_unit   (cmd_unit),
      .cmd_op     (cmd_op),
      .cmd_m      (cmd_m),
      .cmd_a      (cmd_a),
      .cmd_b      (cmd_b),
      .cmd_n      (cmd_n),
      .cmd_d      (cmd_d),
      .cmd_sel    (cmd_sel),
      .cmd_swap_t (cmd_swap_t),
      .cmd_swap_f (cmd_swap_f),
      .cmd_yone   (cmd_yone),
      .cmd_imm    (cmd_imm),
      .unit_done  (unit_done),
      .rsp_flags  (rsp_flags),
      .rsp_w0     (rsp_w0),
      .rsp_wtop   (rsp_wtop)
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
      .key_mem_en   (1'b0),
      .key_mem_we   (1'b0),
      .key_mem_addr ({`RPK_OPM_AW{1'b0}}),
      .key_mem_wdata({`RPK_WORD_W{1'b0}}),
      .ent_valid    (1'b0),
      .ent_data     ({`RPK_WORD_W{1'b0}}),
      .ent_pop      (),
      .ecc_mem_en   (1'b0),
      .ecc_mem_we   (1'b0),
      .ecc_mem_addr ({`RPK_OPM_AW{1'b0}}),
      .ecc_mem_wdata({`RPK_WORD_W{1'b0}}),
      .fr_res_valid (),
      .fr_res_ctx   (),
      .fr_res_quad  (),
      .fr_res_data  (),
      .fr_load_valid(1'b0),
      .fr_load_mm   (1'b0),
      .fr_load_sel  ({`RPK_SEL_W{1'b0}}),
      .fr_load_quad (4'd0),
      .fr_load_data ({`RPK_WIDE_W{1'b0}}),
      .fault_swap   (fault_swap),
      .fault_cmd    (fault_cmd),
      .zeroize      (1'b0),
      .zeroize_busy (zeroize_busy)
  );

endmodule
