module rpk_job_ctrl_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] grant,
    input logic        val_start,
    input logic        exp_start,
    input logic        ecc_start,
    input logic        exp_done,
    input logic        ecc_done,
    input logic        exec_ecc,
    input logic        rdc_valid,
    input logic        rdc_ready,
    input logic [ 1:0] rdc_ring,
    input logic [47:0] rdc_addr,
    input logic [12:0] rdc_bytes,
    input logic        rdc_bank,
    input logic [10:0] rdc_word,
    input logic        rdc_le,
    input logic [ 2:0] rdc_tag,
    input logic        wrc_valid,
    input logic        wrc_ready,
    input logic [ 1:0] wrc_ring,
    input logic [47:0] wrc_addr,
    input logic [12:0] wrc_bytes,
    input logic        wrc_bank,
    input logic [10:0] wrc_word,
    input logic        wrc_le,
    input logic [ 7:0] wrc_gate,
    input logic [ 7:0] wrc_gate_n,
    input logic        wrc_keep,
    input logic        wrc_keep_n,
    input logic [ 2:0] wrc_tag,
    input logic        rec_valid,
    input logic        rec_ready,
    input logic        turn,
    input logic        engine_abort,
    input logic        alarm,
    input logic        key_end,
    input logic        pair_commit,
    input logic        pair_drop
);

  // the bus granted to the arithmetic's master
  a_val_grant :
  assert property (@(posedge clk) disable iff (!rst_n) val_start |-> (grant == 2'd1));
  a_exp_grant :
  assert property (@(posedge clk) disable iff (!rst_n) exp_start |-> (grant == 2'd2));
  a_ecc_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_start |-> (grant == 2'd3));
  a_no_double_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(val_start && exp_start) && !(val_start && ecc_start) && !(exp_start && ecc_start));

  // one sequencer ends a job, and only the granted one
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(exp_done && ecc_done));
  a_ecc_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n || alarm) ecc_done |-> (grant == 2'd3) || val_start);
  a_own_exp_done :
  assert property (@(posedge clk) disable iff (!rst_n || alarm) exp_done |-> !exec_ecc);
  a_own_ecc_done :
  assert property (@(posedge clk) disable iff (!rst_n || alarm) ecc_done |-> exec_ecc);
  a_exp_done_granted :
  assert property (@(posedge clk) disable iff (!rst_n || alarm) exp_done |-> (grant == 2'd2) || val_start);

  // commands hold until taken, outside an engine abort
  a_rdc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || engine_abort)
                   rdc_valid && !rdc_ready |=> rdc_valid && $stable(
      {rdc_ring, rdc_addr, rdc_bytes, rdc_bank, rdc_word, rdc_le, rdc_tag}
  ));
  a_wrc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || engine_abort)
                   wrc_valid && !wrc_ready |=> wrc_valid && $stable(
      {wrc_ring, wrc_addr, wrc_bytes, wrc_bank, wrc_word, wrc_le, wrc_gate, wrc_gate_n, wrc_keep, wrc_keep_n, wrc_tag}
  ));

  // keep leaves as a pair, formed on both rails from the drain step
  a_keep_pair :
  assert property (@(posedge clk) disable iff (!rst_n) wrc_valid |-> (wrc_keep_n == !wrc_keep));

  // release codes only as a consistent pair
  a_gate_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wrc_valid |-> (wrc_gate_n == ~wrc_gate) &&
                                 ((wrc_gate == 8'h96) || (wrc_gate == 8'h69)));

  // records leave in turn
  a_turn_moves :
  assert property (@(posedge clk) disable iff (!rst_n) (rec_valid && rec_ready) |=> (turn != $past(
      turn
  )));

  // the key store hears one verdict per ending job
  a_pair_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
                   key_end ? (pair_commit != pair_drop) : !(pair_commit || pair_drop));

  // after the alarm nothing starts and no master holds the command bus
  a_alarm_no_start :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |-> !val_start && !exp_start && !ecc_start);
  a_alarm_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) alarm |-> (grant == 2'd0));

endmodule

bind rpk_job_ctrl rpk_job_ctrl_chk u_job_ctrl_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .grant       (grant),
    .val_start   (val_start),
    .exp_start   (exp_start),
    .ecc_start   (ecc_start),
    .exp_done    (exp_done),
    .ecc_done    (ecc_done),
    .exec_ecc    (exec_ecc),
    .rdc_valid   (rdc_valid),
    .rdc_ready   (rdc_ready),
    .rdc_ring    (rdc_ring),
    .rdc_addr    (rdc_addr),
    .rdc_bytes   (rdc_bytes),
    .rdc_bank    (rdc_bank),
    .rdc_word    (rdc_word),
    .rdc_le      (rdc_le),
    .rdc_tag     (rdc_tag),
    .wrc_valid   (wrc_valid),
    .wrc_ready   (wrc_ready),
    .wrc_ring    (wrc_ring),
    .wrc_addr    (wrc_addr),
    .wrc_bytes   (wrc_bytes),
    .wrc_bank    (wrc_bank),
    .wrc_word    (wrc_word),
    .wrc_le      (wrc_le),
    .wrc_gate    (wrc_gate),
    .wrc_gate_n  (wrc_gate_n),
    .wrc_keep    (wrc_keep),
    .wrc_keep_n  (wrc_keep_n),
    .wrc_tag     (wrc_tag),
    .rec_valid   (rec_valid),
    .rec_ready   (rec_ready),
    .turn        (turn_reg),
    .engine_abort(engine_abort),
    .alarm       (alarm),
    .key_end     (key_end),
    .pair_commit (pair_commit),
    .pair_drop   (pair_drop)
);

module rpk_job_table_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] state0,
    input logic [3:0] state0_n,
    input logic [3:0] state1,
    input logic [3:0] state1_n,
    input logic       rec_valid,
    input logic       turn,
    input logic       fault_state
);

  localparam logic [3:0] S_VAL = 4'd4;
  localparam logic [3:0] S_SEQ = 4'd5;
  localparam logic [3:0] S_WAITREC = 4'd8;

  // state registers carry their complement
  a_state_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state0 == ~state0_n) && (state1 == ~state1_n) && !fault_state);

  // one job on the arithmetic at a time
  a_one_exec :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(((state0 == S_VAL) || (state0 == S_SEQ)) &&
                     ((state1 == S_VAL) || (state1 == S_SEQ))));

  // the record offered is the turn slot's
  a_rec_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_valid |-> ((turn ? state1 : state0) == S_WAITREC));

  c_two_jobs :
  cover property (@(posedge clk) (state0 != 4'd0) && (state1 != 4'd0));

endmodule

bind rpk_job_table rpk_job_table_chk u_job_table_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .state0     (state_reg[0]),
    .state0_n   (state_n_reg[0]),
    .state1     (state_reg[1]),
    .state1_n   (state_n_reg[1]),
    .rec_valid  (rec_valid),
    .turn       (turn),
    .fault_state(fault_state)
);

// a held command is one the slot would still present, so the hold never hides a hazard
module rpk_job_hold_chk (
    input logic clk,
    input logic rst_n,
    input logic engine_abort,
    input logic hold,
    input logic open
);

  a_hold_open :
  assert property (@(posedge clk) disable iff (!rst_n || engine_abort) hold |-> open);

endmodule

bind rpk_job_fill rpk_job_hold_chk u_fill_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .engine_abort(engine_abort),
    .hold        (hold_reg),
    .open        (can[slot])
);

bind rpk_job_drain rpk_job_hold_chk u_drain_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .engine_abort(engine_abort),
    .hold        (hold_reg),
    .open        (go || pause)
);

// order pointers and bank marks agree with their complements
module rpk_job_pairs_chk (
    input logic clk,
    input logic rst_n,
    input logic order_fault,
    input logic banks_fault
);

  a_order_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) !order_fault && !banks_fault);

endmodule

bind rpk_job_ctrl rpk_job_pairs_chk u_job_pairs_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .order_fault(order_fault_reg),
    .banks_fault(banks_fault_state)
);

// the fields decoded in the cycle before a load are those of the load
module rpk_job_addr_chk (
    input logic        clk,
    input logic        load,
    input logic [ 7:0] load_opcode,
    input logic [ 3:0] load_class,
    input logic        load_inline,
    input logic [47:0] load_keyptr,
    input logic [47:0] load_src0,
    input logic [47:0] load_src1,
    input logic [47:0] load_dst
);

  a_load_fields_held :
  assert property (@(posedge clk) load |-> $stable(load_opcode) && $stable(load_class) &&
                   $stable(load_inline) && $stable(load_keyptr) && $stable(load_src0) &&
                   $stable(load_src1) && $stable(load_dst));

endmodule

bind rpk_job_addr rpk_job_addr_chk u_job_addr_chk (
    .clk        (clk),
    .load       (load),
    .load_opcode(load_opcode),
    .load_class (load_class),
    .load_inline(load_inline),
    .load_keyptr(load_keyptr),
    .load_src0  (load_src0),
    .load_src1  (load_src1),
    .load_dst   (load_dst)
);
