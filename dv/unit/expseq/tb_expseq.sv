`include "rpk_defs.vh"

module tb_expseq (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic                    seq_start,
    input  logic [ `RPK_WORD_W-1:0] ent_word0,
    input  logic [ `RPK_WORD_W-1:0] ent_word1,
    input  logic [   `RPK_OP_W-1:0] opcode,
    input  logic [`RPK_CLASS_W-1:0] job_class,
    input  logic                    bd_en,
    input  logic                    bd_we,
    input  logic [ `RPK_OPM_AW-1:0] bd_addr,
    input  logic [ `RPK_WORD_W-1:0] bd_wdata,
    output logic [ `RPK_WORD_W-1:0] bd_rdata,
    output logic                    val_done,
    output logic [  `RPK_ERR_W-1:0] val_err,
    output logic [ `RPK_WORD_W-1:0] val_exp_word,
    output logic                    exp_done,
    output logic [ `RPK_GATE_W-1:0] gate,
    output logic [ `RPK_GATE_W-1:0] gate_n,
    output logic [             7:0] faults,
    output logic [             1:0] ent_popped,
    output logic [            15:0] key_issues,
    output logic                    key_overlap,
    output logic                    mem_busy,
    output logic                    arith_busy,
    output logic                    port_busy
);

  logic [`RPK_GRANT_W-1:0] grant_reg;

  logic val_valid, exp_valid, cmd_valid;
  logic [`RPK_UNIT_W-1:0] val_unit, exp_unit, cmd_unit;
  logic [`RPK_CMDOP_W-1:0] val_op, exp_op, cmd_op;
  logic [`RPK_M_W-1:0] val_m, exp_m, cmd_m;
  logic [`RPK_OPM_AW-1:0] val_a, exp_a, cmd_a;
  logic [`RPK_OPM_AW-1:0] val_b, exp_b, cmd_b;
  logic [`RPK_OPM_AW-1:0] val_n, exp_n, cmd_n;
  logic [`RPK_OPM_AW-1:0] val_d, exp_d, cmd_d;
  logic [`RPK_SEL_W-1:0] val_sel, exp_sel, cmd_sel;
  logic val_swap_t, exp_swap_t, cmd_swap_t;
  logic val_swap_f, exp_swap_f, cmd_swap_f;
  logic [1:0] val_yone, exp_yone, cmd_yone;
  logic val_imm, exp_imm, cmd_imm;

  logic [  `RPK_UNITS-1:0] unit_done;
  logic [  `RPK_UNITS-1:0] arith_done;
  logic [`RPK_LFLAG_W-1:0] rsp_flags;
  logic [`RPK_WORD_W-1:0] rsp_w0, rsp_wtop;
  logic mem_en, mem_we;
  logic [`RPK_OPM_AW-1:0] mem_addr;
  logic [`RPK_WORD_W-1:0] mem_wdata, mem_rdata;
  logic fault_swap, fault_cmd, val_fault_state, exp_fault_state, exp_fault_counter, exp_fault_bits;
  logic arith_zeroize_busy;
  logic opm_ded, opm_conflict;

  // job controller stand-in: the sequencer starts on the validator's done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_reg <= `RPK_GRANT_NONE;
    end else if (seq_start) begin
      grant_reg <= `RPK_GRANT_EXP;
    end else if (start) begin
      grant_reg <= `RPK_GRANT_VAL;
    end else if (val_done) begin
      grant_reg <= `RPK_GRANT_EXP;
    end else if (exp_done) begin
      grant_reg <= `RPK_GRANT_NONE;
    end
  end

  assign arith_busy = (grant_reg != `RPK_GRANT_NONE);

  rpk_validator u_validator (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .opcode     (opcode),
      .job_class  (job_class),
      .key_inline (1'b1),
      .done       (val_done),
      .err        (val_err),
      .exp_word   (val_exp_word),
      .fault_state(val_fault_state),
      .cmd_valid  (val_valid),
      .cmd_unit   (val_unit),
      .cmd_op     (val_op),
      .cmd_m      (val_m),
      .cmd_a      (val_a),
      .cmd_b      (val_b),
      .cmd_n      (val_n),
      .cmd_d      (val_d),
      .cmd_sel    (val_sel),
      .cmd_swap_t (val_swap_t),
      .cmd_swap_f (val_swap_f),
      .cmd_yone   (val_yone),
      .cmd_imm    (val_imm),
      .unit_done  (unit_done),
      .rsp_flags  (rsp_flags),
      .rsp_w0     (rsp_w0),
      .rsp_wtop   (rsp_wtop)
  );

  rpk_expseq u_expseq (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (val_done || seq_start),
      .opcode       (opcode),
      .job_class    (job_class),
      .exp_word     (val_exp_word),
      .done         (exp_done),
      .gate         (gate),
      .gate_n       (gate_n),
      .fault_state  (exp_fault_state),
      .fault_counter(exp_fault_counter),
      .fault_bits   (exp_fault_bits),
      .cmd_valid    (exp_valid),
      .cmd_unit     (exp_unit),
      .cmd_op       (exp_op),
      .cmd_m        (exp_m),
      .cmd_a        (exp_a),
      .cmd_b        (exp_b),
      .cmd_n        (exp_n),
      .cmd_d        (exp_d),
      .cmd_sel      (exp_sel),
      .cmd_swap_t   (exp_swap_t),
      .cmd_swap_f   (exp_swap_f),
      .cmd_yone     (exp_yone),
      .cmd_imm      (exp_imm),
      .unit_done    (unit_done),
      .rsp_flags    (rsp_flags),
      .rsp_w0       (rsp_w0),
      .rsp_wtop     (rsp_wtop)
  );

  rpk_cmd_mux u_cmd_mux (
      .clk           (clk),
      .rst_n         (rst_n),
      .grant         (grant_reg),
      .val_cmd_valid (val_valid),
      .val_cmd_unit  (val_unit),
      .val_cmd_op    (val_op),
      .val_cmd_m     (val_m),
      .val_cmd_a     (val_a),
      .val_cmd_b     (val_b),
      .val_cmd_n     (val_n),
      .val_cmd_d     (val_d),
      .val_cmd_sel   (val_sel),
      .val_cmd_swap_t(val_swap_t),
      .val_cmd_swap_f(val_swap_f),
      .val_cmd_yone  (val_yone),
      .val_cmd_imm   (val_imm),
      .exp_cmd_valid (exp_valid),
      .exp_cmd_unit  (exp_unit),
      .exp_cmd_op    (exp_op),
      .exp_cmd_m     (exp_m),
      .exp_cmd_a     (exp_a),
      .exp_cmd_b     (exp_b),
      .exp_cmd_n     (exp_n),
      .exp_cmd_d     (exp_d),
      .exp_cmd_sel   (exp_sel),
      .exp_cmd_swap_t(exp_swap_t),
      .exp_cmd_swap_f(exp_swap_f),
      .exp_cmd_yone  (exp_yone),
      .exp_cmd_imm   (exp_imm),
      .ecc_cmd_valid (1'b0),
      .ecc_cmd_unit  ({`RPK_UNIT_W{1'b0}}),
      .ecc_cmd_op    ({`RPK_CMDOP_W{1'b0}}),
      .ecc_cmd_m     ({`RPK_M_W{1'b0}}),
      .ecc_cmd_a     ({`RPK_OPM_AW{1'b0}}),
      .ecc_cmd_b     ({`RPK_OPM_AW{1'b0}}),
      .ecc_cmd_n     ({`RPK_OPM_AW{1'b0}}),
      .ecc_cmd_d     ({`RPK_OPM_AW{1'b0}}),
      .ecc_cmd_sel   ({`RPK_SEL_W{1'b0}}),
      .ecc_cmd_swap_t(1'b0),
      .ecc_cmd_swap_f(1'b0),
      .ecc_cmd_yone  (2'b00),
      .ecc_cmd_imm   (1'b0),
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

  // key store stand-in: it reads the pair area through its own client port, one
  // word a cycle, and answers after RPK_T_KEY(16L) like the key store does
  logic key_mem_en;
  logic [`RPK_OPM_AW-1:0] key_mem_addr;
  logic key_run;
  int key_cycle, key_words, key_latency;
  logic [`RPK_OPM_AW-1:0] key_a, key_b;
  logic key_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_run <= 1'b0;
      key_cycle <= 0;
      key_issues <= '0;
    end else if (start || seq_start) begin
      key_issues <= '0;
    end else if (cmd_valid && cmd_unit == `RPK_UNIT_KEY) begin
      key_run <= 1'b1;
      key_cycle <= 1;
      key_words <= `RPK_KEY_PAIR_WORDS(int'(cmd_m) / 8);
      key_latency <= `RPK_T_KEY(`RPK_KEY_PAIR_WORDS(int'(cmd_m) / 8));
      key_a <= cmd_a;
      key_b <= cmd_b;
      key_issues <= key_issues + 1'b1;
    end else if (key_run) begin
      key_cycle <= key_cycle + 1;
      if (key_cycle == key_latency) key_run <= 1'b0;
    end
  end

  assign key_done = key_run && (key_cycle == key_latency);
  assign key_mem_en = key_run && (key_cycle >= 1) && (key_cycle <= key_words);
  assign key_mem_addr = (key_cycle <= key_words / 2) ? key_a + `RPK_OPM_AW'(key_cycle - 1) :
                        key_b + `RPK_OPM_AW'(key_cycle - 1 - key_words / 2);

  always_comb begin
    unit_done = arith_done;
    unit_done[`RPK_UNIT_KEY] = key_done;
  end

  // arithmetic port use while the key store reads
  always_ff @(posedge clk) begin
    if (!rst_n || start || seq_start) key_overlap <= 1'b0;
    else if (key_mem_en && (u_arith.client_en[2:0] != 3'b000)) key_overlap <= 1'b1;
  end

  // entropy words of the job, popped in order
  logic ent_pop;
  logic [1:0] ent_index;
  always_ff @(posedge clk) begin
    if (!rst_n || start || seq_start) ent_index <= 2'd0;
    else if (ent_pop) ent_index <= ent_index + 2'd1;
  end
  assign ent_popped = ent_index;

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
      .key_mem_en   (key_mem_en),
      .key_mem_we   (1'b0),
      .key_mem_addr (key_mem_addr),
      .key_mem_wdata({`RPK_WORD_W{1'b0}}),
      .ent_valid    (1'b1),
      .ent_data     (ent_index == 2'd0 ? ent_word0 : ent_word1),
      .ent_pop      (ent_pop),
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
      .mem_en       (mem_en),
      .mem_we       (mem_we),
      .mem_addr     (mem_addr),
      .mem_wdata    (mem_wdata),
      .mem_rdata    (mem_rdata),
      .fault_swap   (fault_swap),
      .fault_cmd    (fault_cmd),
      .zeroize      (1'b0),
      .zeroize_busy (arith_zeroize_busy)
  );

  logic [`RPK_CODE_W-1:0] bd_rcode;
  logic [1:0] opm_sec;
  logic opm_scrub_busy, opm_scrub_done;

  rpk_opmem u_opmem (
      .clk           (clk),
      .rst_n         (rst_n),
      .active_bank   (1'b0),
      .a_en          (mem_en),
      .a_we          (mem_we),
      .a_addr        (mem_addr),
      .a_wdata       (mem_wdata),
      .a_rdata       (mem_rdata),
      .d_en          (bd_en),
      .d_we          (bd_we),
      .d_bank        (1'b0),
      .d_addr        (bd_addr),
      .d_wdata       (bd_wdata),
      .d_rcode       (bd_rcode),
      .k_en          (1'b0),
      .k_we          (1'b0),
      .k_addr        ('0),
      .k_wdata       ('0),
      .k_rdata       (),
      .scrub_req     (1'b0),
      .scrub_bank    (1'b0),
      .scrub_last    ({`RPK_OPM_AW{1'b1}}),
      .scrub_busy    (opm_scrub_busy),
      .scrub_done    (opm_scrub_done),
      .zeroize       (1'b0),
      .zeroize_busy  (mem_busy),
      .sec_corrected (opm_sec),
      .ded_fault     (opm_ded),
      .fault_conflict(opm_conflict)
  );

  assign bd_rdata = bd_rcode[`RPK_WORD_W-1:0];
  assign port_busy = mem_en;

  assign faults = {
    exp_fault_bits,
    opm_ded,
    opm_conflict,
    fault_swap,
    fault_cmd,
    val_fault_state,
    exp_fault_state,
    exp_fault_counter
  };

endmodule
