`include "rpk_defs.vh"

module rpk_mm_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_valid,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [    `RPK_M_W-1:0] cmd_m,
    input logic [  `RPK_SEL_W-1:0] cmd_sel,
    input logic                    cmd_swap_t,
    input logic                    cmd_swap_f,
    input logic                    done,
    input logic                    busy,
    input logic                    mem_en,
    input logic                    mem_we,
    input logic                    res_valid,
    input logic                    xin_valid,
    input logic [  `RPK_SEL_W-1:0] xin_sel,
    input logic                    fault_swap,
    input logic                    fault_cmd,
    input logic                    fault_pending,
    input logic                    start_mismatch,
    input logic                    held_mismatch,
    input logic                    fault_held,
    input logic                    zeroize,
    input logic                    zeroize_busy
);

  localparam int SLOTS = 4;

  function automatic int unsigned latency(input logic [`RPK_CMDOP_W-1:0] op, input int unsigned m);
    case (op)
      `RPK_MM_LOAD:    return `RPK_T_MM_LOAD(m);
      `RPK_MM_LOADW:   return `RPK_T_MM_LOADW;
      `RPK_MM_MUL_OUT: return `RPK_T_MM_OUT(m);
      default:         return `RPK_T_MM_MUL(m);
    endcase
  endfunction

  function automatic logic illegal(input logic [`RPK_CMDOP_W-1:0] op, input logic [6:0] m);
    case (op)
      `RPK_MM_LOADW:                                return 1'b0;
      `RPK_MM_LOAD:                                 return m == 0 || m > 64;
      `RPK_MM_MUL, `RPK_MM_LADDER, `RPK_MM_MUL_OUT: return m < 4 || m > 64;
      default:                                      return 1'b1;
    endcase
  endfunction

  function automatic logic product(input logic [`RPK_CMDOP_W-1:0] op);
    return op == `RPK_MM_MUL || op == `RPK_MM_LADDER || op == `RPK_MM_MUL_OUT;
  endfunction

  // issue rule, with products and loads counted apart
  int unsigned now;
  int unsigned product_due;
  int unsigned product_start;
  logic        product_seen;
  int unsigned load_due;
  int unsigned load_start;
  logic        load_seen;
  int unsigned out_due;
  int unsigned out_rows_end;
  int unsigned out_final;
  logic        out_last;
  logic        move_last;
  logic        ladder_last;
  logic [SLOTS-1:0] slot_on;
  int unsigned slot_due[SLOTS];
  logic [SLOTS-1:0] slot_swap;
  int unsigned slot_swap_due[SLOTS];

  int unsigned in_rows;
  int unsigned in_latency;
  int unsigned in_first_slot_of_last_row;
  logic        product_live;
  logic        load_on;
  logic        load_free;
  logic        follow_ok;
  logic        overlap_ok;
  logic        inside_ok;
  logic        accepted;
  logic        copy_window;
  logic        xin_ok;
  logic        due_now;
  logic        swap_now;
  int          free_slot;

  always_comb begin
    in_rows = `RPK_MM_ROWS(int'(cmd_m));
    in_latency = latency(cmd_op, int'(cmd_m));
    in_first_slot_of_last_row = now + `RPK_MM_LAST_ROW(int'(cmd_m));
    product_live = product_seen && now > product_start && now <= product_due;
    load_on = load_seen && now > load_start && now <= load_due;
    load_free = !load_on || now == load_due;
    follow_ok = !product_seen || ((product(cmd_op) && ladder_last) ? now > product_due : now >= product_due);
    overlap_ok = (out_last || (move_last && now < product_due)) && now >= out_rows_end &&
                 in_first_slot_of_last_row > out_final;
    inside_ok = cmd_op == `RPK_MM_LOAD && !cmd_sel[`RPK_SEL_N] && now >= product_start + 4 &&
                (!product_seen || now > out_due) && now + in_latency + 2 <= product_due;
    accepted = cmd_valid && !illegal(cmd_op, cmd_m) && load_free &&
               (product(cmd_op) ? (follow_ok || overlap_ok) : (follow_ok || inside_ok));
    copy_window = (accepted && product(cmd_op)) ||
                  (product_seen && now > product_start && now <= product_start + 4);
    xin_ok = !cmd_valid && !load_on && !copy_window && !(product_live && xin_sel[`RPK_SEL_N]);
    due_now = 1'b0;
    swap_now = 1'b0;
    free_slot = -1;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_on[s] && slot_due[s] == now) due_now = 1'b1;
      if (slot_on[s] && slot_swap[s] && slot_swap_due[s] == now) swap_now = 1'b1;
      if ((!slot_on[s] || slot_due[s] <= now) && free_slot < 0) free_slot = s;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || zeroize) begin
      now           <= 0;
      product_due   <= 0;
      product_start <= 0;
      product_seen  <= 1'b0;
      load_due      <= 0;
      load_start    <= 0;
      load_seen     <= 1'b0;
      out_due       <= 0;
      out_rows_end  <= 0;
      out_final     <= 0;
      out_last      <= 1'b0;
      move_last     <= 1'b0;
      ladder_last   <= 1'b0;
      slot_on       <= '0;
      slot_swap     <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        slot_due[s]      <= 0;
        slot_swap_due[s] <= 0;
      end
    end else begin
      now <= now + 1;
      for (int s = 0; s < SLOTS; s++) if (slot_on[s] && slot_due[s] <= now) slot_on[s] <= 1'b0;
      // a LADDER whose successor issues before its done writes nothing back
      if (accepted && product(cmd_op))
        for (int s = 0; s < SLOTS; s++) if (slot_swap_due[s] > now) slot_swap[s] <= 1'b0;
      if (accepted && free_slot >= 0) begin
        slot_on[free_slot]       <= 1'b1;
        slot_due[free_slot]      <= now + in_latency;
        slot_swap[free_slot]     <= cmd_op == `RPK_MM_LADDER && cmd_swap_t == cmd_swap_f;
        slot_swap_due[free_slot] <= now + `RPK_T_MM_MUL(int'(cmd_m));
      end
      if (accepted && product(cmd_op)) begin
        product_seen  <= 1'b1;
        product_start <= now;
        product_due   <= now + in_latency;
        ladder_last   <= cmd_op == `RPK_MM_LADDER;
        out_last      <= cmd_op == `RPK_MM_MUL_OUT;
        move_last     <= cmd_op != `RPK_MM_MUL_OUT && cmd_sel != '0;
        out_rows_end  <= now + in_rows;
        out_final     <= (cmd_op == `RPK_MM_MUL_OUT) ? now + `RPK_T_MM_OUT(int'(cmd_m)) :
                         now + `RPK_T_MM_MUL(int'(cmd_m)) + 2 * `RPK_CEIL4(int'(cmd_m)) - 1;
        if (cmd_op == `RPK_MM_MUL_OUT) out_due <= now + in_latency;
      end
      if (accepted && !product(cmd_op)) begin
        load_seen  <= 1'b1;
        load_start <= now;
        load_due   <= now + in_latency;
      end
    end
  end

  // never more commands in flight than the rule allows
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) accepted |-> free_slot >= 0);

  // done is one cycle, exactly at the latency of each accepted command
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) done == due_now);
  a_busy_active :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) busy == (product_live || load_on));

  // a command that breaks the issue rule or is illegal, or a quad load that
  // breaks it, is dropped and flagged
  a_cmd_rule :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize)
                   cmd_valid && !accepted |=> fault_cmd);
  a_cmd_fault_cause :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize)
                   fault_cmd |-> $past(cmd_valid && !accepted) || $past(xin_valid && !xin_ok) ||
                                 $past(start_mismatch) || fault_pending || fault_held);
  a_start_fault :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) start_mismatch |=> fault_cmd);
  a_held_fault :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) held_mismatch |=> fault_cmd);
  a_held_cause :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) fault_held |-> $past(held_mismatch));
  a_xin_rule :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) xin_valid && !xin_ok |=> fault_cmd);

  // operand memory only inside a command
  a_mem_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !mem_en);
  a_mem_we :
  assert property (@(posedge clk) disable iff (!rst_n) mem_we |-> mem_en);

  // a swap fault exactly with the write-back of a ladder whose rails were equal
  a_swap_time :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) fault_swap == swap_now);

  // zeroization
  a_zeroize_stop :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize |=> !busy && !res_valid);
  a_zeroize_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !zeroize && $past(
      zeroize
  ) |=> !zeroize_busy);

endmodule

bind rpk_mm rpk_mm_chk u_mm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid     (cmd_valid),
    .cmd_op        (cmd_op),
    .cmd_m         (cmd_m),
    .cmd_sel       (cmd_sel),
    .cmd_swap_t    (cmd_swap_t),
    .cmd_swap_f    (cmd_swap_f),
    .done          (done),
    .busy          (busy),
    .mem_en        (mem_en),
    .mem_we        (mem_we),
    .res_valid     (res_valid),
    .xin_valid     (xin_valid),
    .xin_sel       (xin_sel),
    .fault_swap    (fault_swap),
    .fault_cmd     (fault_cmd),
    .fault_pending (fault_pending_reg),
    .start_mismatch(u_ctrl.start_count_reg != ~u_ctrl.start_count_n_reg),
    .held_mismatch (u_ctrl.held_mismatch),
    .fault_held    (u_ctrl.fault_held_reg),
    .zeroize       (zeroize),
    .zeroize_busy  (zeroize_busy)
);
