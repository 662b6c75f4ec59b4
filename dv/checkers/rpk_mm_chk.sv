`include "rpk_defs.vh"

module rpk_mm_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    cmd_valid,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [    `RPK_M_W-1:0] cmd_m,
    input logic                    cmd_swap_t,
    input logic                    cmd_swap_f,
    input logic                    done,
    input logic                    busy,
    input logic                    mem_en,
    input logic                    mem_we,
    input logic                    res_valid,
    input logic                    xin_valid,
    input logic                    fault_swap,
    input logic                    fault_cmd,
    input logic                    zeroize,
    input logic                    zeroize_busy
);

  function automatic int unsigned latency(input logic [`RPK_CMDOP_W-1:0] op, input int unsigned m);
    case (op)
      `RPK_MM_LOAD:    return `RPK_T_MM_LOAD(m);
      `RPK_MM_LOADW:   return `RPK_T_MM_LOADW;
      `RPK_MM_MUL_OUT: return `RPK_T_MM_OUT(m);
      default:         return `RPK_T_MM_MUL(m);
    endcase
  endfunction

  logic        active;
  logic        ladder_mismatch;
  logic        swap_seen;
  int unsigned count;
  int unsigned finish;

  wire         accepted = cmd_valid && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n || zeroize) begin
      active          <= 1'b0;
      ladder_mismatch <= 1'b0;
      swap_seen       <= 1'b0;
      count           <= 0;
      finish          <= 0;
    end else if (accepted && !illegal(cmd_op, cmd_m)) begin
      active          <= 1'b1;
      count           <= 1;
      finish          <= latency(cmd_op, int'(cmd_m));
      ladder_mismatch <= (cmd_op == `RPK_MM_LADDER) && (cmd_swap_t == cmd_swap_f);
      swap_seen       <= 1'b0;
    end else begin
      if (active) count <= count + 1;
      if (done) active <= 1'b0;
      if (fault_swap) swap_seen <= 1'b1;
    end
  end

  function automatic logic illegal(input logic [`RPK_CMDOP_W-1:0] op, input logic [6:0] m);
    case (op)
      `RPK_MM_LOADW:                                return 1'b0;
      `RPK_MM_LOAD:                                 return m == 0 || m > 64;
      `RPK_MM_MUL, `RPK_MM_LADDER, `RPK_MM_MUL_OUT: return m < 4 || m > 64;
      default:                                      return 1'b1;
    endcase
  endfunction

  // done is one cycle, exactly at the latency of the accepted command
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done);
  a_done_time :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) done |-> active && count == finish);
  a_done_due :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize)
                   active && count == finish |-> done);
  a_busy_hold :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) busy && !done |=> busy);
  a_busy_active :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) busy == active);

  // a command or a crossbar load to a busy unit is flagged
  a_cmd_busy :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) cmd_valid && busy |=> fault_cmd);
  a_xin_busy :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) xin_valid && busy |=> fault_cmd);

  // operand memory only inside a command
  a_mem_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !mem_en);
  a_mem_we :
  assert property (@(posedge clk) disable iff (!rst_n) mem_we |-> mem_en);

  // a swap fault only for a ladder whose rails were equal, and at most once
  a_swap_cause :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) fault_swap |-> ladder_mismatch);
  a_swap_once :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) fault_swap |-> !swap_seen);
  a_swap_due :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize)
                   done && ladder_mismatch |-> swap_seen || fault_swap);

  // zeroization
  a_zeroize_stop :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize |=> !busy && !res_valid);
  a_zeroize_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !zeroize && $past(
      zeroize
  ) |=> !zeroize_busy);

endmodule

bind rpk_mm rpk_mm_chk u_mm_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_valid   (cmd_valid),
    .cmd_op      (cmd_op),
    .cmd_m       (cmd_m),
    .cmd_swap_t  (cmd_swap_t),
    .cmd_swap_f  (cmd_swap_f),
    .done        (done),
    .busy        (busy),
    .mem_en      (mem_en),
    .mem_we      (mem_we),
    .res_valid   (res_valid),
    .xin_valid   (xin_valid),
    .fault_swap  (fault_swap),
    .fault_cmd   (fault_cmd),
    .zeroize     (zeroize),
    .zeroize_busy(zeroize_busy)
);
