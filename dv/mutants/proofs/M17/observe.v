`include "rpk_defs.vh"

module observe (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [   `RPK_OP_W-1:0] opcode,
    input  wire [`RPK_CLASS_W-1:0] job_class,
    output wire                    done,
    output wire [  `RPK_ERR_W-1:0] done_err,
    output wire [ `RPK_WORD_W-1:0] exp_word,
    output wire                    fault_state,
    output wire                    cmd_valid,
    output wire [ `RPK_UNIT_W-1:0] cmd_unit,
    output wire [`RPK_CMDOP_W-1:0] cmd_op,
    output wire [    `RPK_M_W-1:0] cmd_m,
    output wire [ `RPK_OPM_AW-1:0] cmd_a,
    output wire [ `RPK_OPM_AW-1:0] cmd_b,
    output wire [ `RPK_OPM_AW-1:0] cmd_n,
    output wire [ `RPK_OPM_AW-1:0] cmd_d,
    output wire [  `RPK_SEL_W-1:0] cmd_sel,
    output wire                    cmd_swap_t,
    output wire                    cmd_swap_f,
    output wire [             1:0] cmd_yone,
    output wire                    cmd_imm,
    input  wire [  `RPK_UNITS-1:0] unit_done,
    input  wire [`RPK_LFLAG_W-1:0] rsp_flags,
    input  wire [ `RPK_WORD_W-1:0] rsp_w0,
    input  wire [ `RPK_WORD_W-1:0] rsp_wtop
);

  wire [`RPK_ERR_W-1:0] err;

  // the job controller takes the error code only in the cycle of done
  assign done_err = done ? err : {`RPK_ERR_W{1'b0}};

  rpk_validator u_validator (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .opcode     (opcode),
      .job_class  (job_class),
      .done       (done),
      .err        (err),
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

endmodule
