`include "rpk_defs.vh"

module rpk_mm_ctrl (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    zeroize,
    input  wire                    cmd_valid,
    input  wire [`RPK_CMDOP_W-1:0] cmd_op,
    input  wire [    `RPK_M_W-1:0] cmd_m,
    input  wire [ `RPK_OPM_AW-1:0] cmd_a,
    input  wire [ `RPK_OPM_AW-1:0] cmd_b,
    input  wire [ `RPK_OPM_AW-1:0] cmd_d,
    input  wire [  `RPK_SEL_W-1:0] cmd_sel,
    input  wire                    cmd_swap_t,
    input  wire                    cmd_swap_f,
    input  wire [             1:0] cmd_yone,
    input  wire                    xin_valid,
    input  wire                    xin_n,
    output wire                    busy,
    output wire                    done,
    output wire                    fault_cmd,
    output wire                    xin_accept,
    // load targets, and the operand copies of the next product
    output reg  [  `RPK_SEL_W-1:0] sel_reg,
    output wire                    product_live,
    output wire                    copy_valid,
    // first quotient, context A in the issue cycle and B in the next
    output wire                    start_valid,
    output wire                    start_ctx,
    // copies of the second start cycle for the selects of the start words
    output reg                     start_x_b_reg,
    output reg                     start_y_b_reg,
    output reg                     start_w_b_reg,
    output wire [             1:0] start_one,
    // column groups
    output wire                    issue_valid,
    output wire                    issue_ctx,
    output wire [             5:0] issue_row,
    output wire [             3:0] issue_group,
    output wire [             4:0] issue_groups,
    output wire                    issue_first_row,
    output wire                    issue_last_row,
    output wire                    issue_last_group,
    output wire [             1:0] issue_yone,
    output wire [            63:0] issue_word_mask,
    // tail of the product that resolves
    output reg  [`RPK_CMDOP_W-1:0] op_reg,
    output reg                     swap_t_reg,
    output reg                     swap_f_reg,
    output reg  [            63:0] word_mask_reg,
    // operand memory reads and writes, one cycle ahead of the port
    output wire                    read_valid,
    output wire [ `RPK_OPM_AW-1:0] read_addr,
    output wire                    clear_valid,
    output wire                    load_valid,
    output wire [             5:0] load_index,
    output wire                    loadw_valid,
    output wire                    writeback,
    output wire                    writeback_next,
    output wire                    out_valid,
    output wire                    out_ctx,
    output wire [             5:0] out_index,
    output wire [ `RPK_OPM_AW-1:0] out_addr,
    // result stream, one cycle ahead of the port
    output wire                    stream_valid,
    output wire                    stream_ctx,
    output wire [             3:0] stream_quad
);

  localparam CYC_W = 12;
  // last cycle before the first issue slot
  localparam [CYC_W-1:0] ROW_START = 12'd4;
  // read data of a load is written RPK_RD_LAT cycles after the registered read
  localparam [CYC_W-1:0] LOAD_WRITE = 12'd2 + `RPK_RD_LAT;
  // the last slot of row m - 1 is ROW_START + (m - 1) P + 2c cycles after the
  // issue, and its final borrow is registered ten cycles later. Done and the
  // write-back fall on that cycle, with no padding
  localparam [CYC_W-1:0] LAST_CHUNK_TAIL = ROW_START + 12'd10;

  // The figures of a product are a product of m and its row period, which
  // would leave no time for the issue rule after the command's input delay.
  // They are read from constant tables over every value of cmd_m instead
  localparam M_COUNT = 1 << `RPK_M_W;
  localparam FIGURE_ROWS = 0;
  localparam FIGURE_SPAN = 1;
  localparam FIGURE_LAST_START = 2;
  localparam FIGURE_T_MUL = 3;
  localparam FIGURE_T_OUT = 4;
  localparam FIGURE_FINAL = 5;

  function [CYC_W-1:0] figure;
    input integer kind;
    input [`RPK_M_W-1:0] m;
    reg [CYC_W-1:0] groups;
    reg [CYC_W-1:0] period;
    reg [CYC_W-1:0] span;
    reg [CYC_W-1:0] t_mul;
    begin
      groups = ({5'd0, m} + 12'd3) >> 2;
      period = (2 * groups > 12'd6) ? 2 * groups : 12'd6;
      span   = {5'd0, m} * period - period;
      t_mul  = span + LAST_CHUNK_TAIL + 2 * groups;
      case (kind)
        FIGURE_ROWS:       figure = {5'd0, m} * period;
        FIGURE_SPAN:       figure = span;
        FIGURE_LAST_START: figure = span + ROW_START + 12'd1;
        FIGURE_T_MUL:      figure = t_mul;
        FIGURE_T_OUT:      figure = t_mul + 2 * {5'd0, m} + 12'd2;
        default:           figure = t_mul + 2 * groups - 12'd1;
      endcase
    end
  endfunction

  function [M_COUNT*CYC_W-1:0] figure_table;
    input integer kind;
    integer m;
    begin
      for (m = 0; m < M_COUNT; m = m + 1)
      figure_table[m*CYC_W+:CYC_W] = figure(kind, m[`RPK_M_W-1:0]);
    end
  endfunction

  localparam [M_COUNT*CYC_W-1:0] ROWS_TABLE = figure_table(FIGURE_ROWS);
  localparam [M_COUNT*CYC_W-1:0] SPAN_TABLE = figure_table(FIGURE_SPAN);
  localparam [M_COUNT*CYC_W-1:0] LAST_START_TABLE = figure_table(FIGURE_LAST_START);
  localparam [M_COUNT*CYC_W-1:0] T_MUL_TABLE = figure_table(FIGURE_T_MUL);
  localparam [M_COUNT*CYC_W-1:0] T_OUT_TABLE = figure_table(FIGURE_T_OUT);
  localparam [M_COUNT*CYC_W-1:0] FINAL_TABLE = figure_table(FIGURE_FINAL);

  // latency of the incoming command
  wire [5:0] in_groups = {1'b0, cmd_m[6:2]} + {5'd0, cmd_m[1:0] != 2'd0};
  wire [5:0] in_period = ({in_groups, 1'b0} > 7'd6) ? {in_groups[4:0], 1'b0} : 6'd6;
  wire [CYC_W-1:0] in_rows = ROWS_TABLE[cmd_m*CYC_W+:CYC_W];
  wire [CYC_W-1:0] in_span = SPAN_TABLE[cmd_m*CYC_W+:CYC_W];
  wire [CYC_W-1:0] in_t_mul = T_MUL_TABLE[cmd_m*CYC_W+:CYC_W];
  wire [CYC_W-1:0] in_t_out = T_OUT_TABLE[cmd_m*CYC_W+:CYC_W];
  wire [CYC_W-1:0] in_load_end = `RPK_T_MM_LOAD({5'd0, cmd_m});
  wire in_out = cmd_op == `RPK_MM_MUL_OUT;
  wire in_product = (cmd_op == `RPK_MM_MUL) || (cmd_op == `RPK_MM_LADDER) || in_out;
  wire in_moving = in_product && !in_out && (cmd_sel != {`RPK_SEL_W{1'b0}});
  wire in_legal = (cmd_op == `RPK_MM_LOADW) ||
                  ((cmd_op == `RPK_MM_LOAD) && cmd_m != 7'd0 && cmd_m <= 7'd64) ||
                  (in_product && cmd_m >= 7'd4 && cmd_m <= 7'd64);
  reg [CYC_W-1:0] in_end;

  always @(*) begin
    case (cmd_op)
      `RPK_MM_LOAD:    in_end = in_load_end;
      `RPK_MM_LOADW:   in_end = `RPK_T_MM_LOADW;
      `RPK_MM_MUL_OUT: in_end = in_t_out;
      default:         in_end = in_t_mul;
    endcase
  end

  // the last cycle in which a product reads its result, counted from its issue
  wire [CYC_W-1:0] in_final = in_out ? in_t_out : FINAL_TABLE[cmd_m*CYC_W+:CYC_W];

  // issue rule. Products and loads are counted apart, so that a LOAD can run
  // inside a product; the counts reach 1 in the cycle of the done
  reg [CYC_W-1:0] product_count_reg;
  reg [CYC_W-1:0] out_count_reg;
  reg [CYC_W-1:0] row_count_reg;
  reg [CYC_W-1:0] final_count_reg;
  reg out_last_reg;
  reg move_last_reg;
  reg ladder_last_reg;
  reg fault_cmd_reg;
  reg fault_held_reg;
  reg [2:0] start_count_reg;
  reg [2:0] start_count_n_reg;
  reg load_on_reg;
  wire load_finish;

  wire load_free = !load_on_reg || load_finish;
  wire start_mismatch = start_count_reg != ~start_count_n_reg;
  wire product_free = product_count_reg <= 12'd1;

  // a product after a LADDER waits a cycle past its done for the swapped stores
  wire may_follow = (in_product && ladder_last_reg) ? product_count_reg == {CYC_W{1'b0}} :
                                                      product_free;
  // a product may overlap a MUL_OUT, or a MUL or LADDER that moves its
  // result, before that product's done, once the rows are free and its last
  // row starts after the previous product's last read of its result. The last
  // start of every length is compared before cmd_m arrives, which only selects
  wire [M_COUNT-1:0] starts_late;

  // the figure of length 0 wraps to the largest count, which no count exceeds
  genvar k;
  generate
    for (k = 0; k < M_COUNT; k = k + 1) begin : g_starts_late
      /* verilator lint_off CMPCONST */
      assign starts_late[k] = LAST_START_TABLE[k*CYC_W+:CYC_W] >= final_count_reg;
      /* verilator lint_on CMPCONST */
    end
  endgenerate

  wire            may_overlap = (out_last_reg || (move_last_reg && !product_free)) &&
                                row_count_reg <= 12'd1 &&
                                starts_late[cmd_m];

  // a LOAD inside a product fills the operand copies of X and Y only, after
  // the copies of the product's own operands, reads the memory port outside
  // any MUL_OUT, and has its done two cycles or more ahead of the product's
  wire copy_ahead = start_count_reg != 3'd0 && start_count_reg < ROW_START[2:0];
  wire may_load_inside = cmd_op == `RPK_MM_LOAD && !cmd_sel[`RPK_SEL_N] && !copy_ahead &&
                         out_count_reg == {CYC_W{1'b0}} &&
                         in_load_end + 12'd3 <= product_count_reg;
  wire accept_product = cmd_valid && in_legal && in_product && load_free &&
                        (may_follow || may_overlap);
  wire accept_load = cmd_valid && in_legal && !in_product && load_free &&
                     (product_free || may_load_inside);
  wire accept = accept_product || accept_load;

  // a quad load waits for the copies of a starting product, and N takes
  // no quad while a product runs
  wire copy_window = accept_product || (start_count_reg != 3'd0 && start_count_reg <= ROW_START[2:0]);
  wire xin_ok = !cmd_valid && !load_on_reg && !copy_window && !(product_live && xin_n);

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      product_count_reg <= {CYC_W{1'b0}};
      out_count_reg     <= {CYC_W{1'b0}};
      row_count_reg     <= {CYC_W{1'b0}};
      final_count_reg   <= {CYC_W{1'b0}};
      out_last_reg      <= 1'b0;
      move_last_reg     <= 1'b0;
      ladder_last_reg   <= 1'b0;
      fault_cmd_reg     <= 1'b0;
    end else begin
      fault_cmd_reg <= (cmd_valid && !accept) || (xin_valid && !xin_ok) || start_mismatch;
      if (accept_product) begin
        product_count_reg <= in_end;
        out_count_reg     <= in_out ? in_end : out_count_reg - {11'd0, out_count_reg != 12'd0};
        row_count_reg     <= in_rows;
        final_count_reg   <= in_final;
        out_last_reg      <= in_out;
        move_last_reg     <= in_moving;
        ladder_last_reg   <= cmd_op == `RPK_MM_LADDER;
      end else begin
        if (product_count_reg != {CYC_W{1'b0}}) product_count_reg <= product_count_reg - 12'd1;
        if (out_count_reg != {CYC_W{1'b0}}) out_count_reg <= out_count_reg - 12'd1;
        if (row_count_reg != {CYC_W{1'b0}}) row_count_reg <= row_count_reg - 12'd1;
        if (final_count_reg != {CYC_W{1'b0}}) final_count_reg <= final_count_reg - 12'd1;
      end
    end
  end

  // loads, one at a time
  reg                   load_word_reg;
  reg [            6:0] load_cycle_reg;
  reg [            6:0] load_end_reg;
  reg [   `RPK_M_W-1:0] load_m_reg;
  reg [`RPK_OPM_AW-1:0] a_reg;

  assign load_finish = load_on_reg && (load_cycle_reg == load_end_reg);

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      load_on_reg    <= 1'b0;
      load_word_reg  <= 1'b0;
      load_cycle_reg <= 7'd0;
      load_end_reg   <= 7'd0;
      load_m_reg     <= 7'd0;
      a_reg          <= {`RPK_OPM_AW{1'b0}};
      sel_reg        <= {`RPK_SEL_W{1'b0}};
    end else if (accept_load) begin
      load_on_reg    <= 1'b1;
      load_word_reg  <= cmd_op == `RPK_MM_LOADW;
      load_cycle_reg <= 7'd1;
      load_end_reg   <= in_end[6:0];
      load_m_reg     <= cmd_m;
      a_reg          <= cmd_a;
      sel_reg        <= cmd_sel;
    end else if (load_finish) begin
      load_on_reg <= 1'b0;
    end else if (load_on_reg) begin
      load_cycle_reg <= load_cycle_reg + 7'd1;
    end
  end

  wire [6:0] load_write = LOAD_WRITE[6:0];
  wire is_load = load_on_reg && !load_word_reg;
  wire is_loadw = load_on_reg && load_word_reg;

  assign clear_valid = is_load && load_cycle_reg == 7'd1;
  assign read_valid = (is_load && load_cycle_reg >= 7'd1 && load_cycle_reg <= load_m_reg) ||
                      (is_loadw && load_cycle_reg == 7'd1);
  assign read_addr = a_reg + {4'd0, load_cycle_reg} - 11'd1;
  assign load_valid = is_load && load_cycle_reg >= load_write &&
                      load_cycle_reg < load_m_reg + load_write;
  assign load_index = load_cycle_reg[5:0] - load_write[5:0];
  assign loadw_valid = is_loadw && load_cycle_reg == load_write;

  // product accepted, waiting for its first row
  reg     [`RPK_CMDOP_W-1:0] next_op_reg;
  reg     [`RPK_CMDOP_W-1:0] next_op_n_reg;
  reg     [             5:0] next_m_reg;
  reg     [ `RPK_OPM_AW-1:0] next_b_reg;
  reg     [ `RPK_OPM_AW-1:0] next_d_reg;
  reg     [             1:0] next_yone_reg;
  reg                        next_swap_t_reg;
  reg                        next_swap_f_reg;
  reg     [             4:0] next_groups_reg;
  reg     [             5:0] next_period_reg;
  reg     [       CYC_W-1:0] next_span_reg;
  reg     [       CYC_W-1:0] next_t_mul_reg;
  reg     [       CYC_W-1:0] next_t_mul_n_reg;
  reg     [       CYC_W-1:0] next_end_reg;
  reg     [            63:0] next_word_mask_reg;
  reg                        start_b_reg;

  integer                    j;
  always @(posedge clk) begin
    if (!rst_n) begin
      next_m_reg         <= 6'd0;
      next_b_reg         <= {`RPK_OPM_AW{1'b0}};
      next_d_reg         <= {`RPK_OPM_AW{1'b0}};
      next_yone_reg      <= 2'd0;
      next_swap_t_reg    <= 1'b0;
      next_swap_f_reg    <= 1'b1;
      next_groups_reg    <= 5'd0;
      next_period_reg    <= 6'd0;
      next_span_reg      <= {CYC_W{1'b0}};
      next_end_reg       <= {CYC_W{1'b0}};
      next_word_mask_reg <= 64'd0;
    end else if (accept_product) begin
      next_m_reg      <= cmd_m[5:0];
      next_b_reg      <= cmd_b;
      next_d_reg      <= cmd_d;
      next_yone_reg   <= cmd_yone;
      next_swap_t_reg <= cmd_swap_t;
      next_swap_f_reg <= cmd_swap_f;
      next_groups_reg <= in_groups[4:0];
      next_period_reg <= in_period;
      next_span_reg   <= in_span;
      next_end_reg    <= in_end;
      for (j = 0; j < 64; j = j + 1) next_word_mask_reg[j] <= j < cmd_m;
    end
  end

  // the operation and the write-back cycle are held with their complements
  // at every stage, because an upset of either can drop the write-back of a
  // ladder step, and a dropped step keeps R1 = R0 b for the ladder check.
  // A disagreement is raised as fault_cmd until the zeroization
  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      next_op_reg      <= `RPK_MM_MUL;
      next_op_n_reg    <= ~`RPK_MM_MUL;
      next_t_mul_reg   <= {CYC_W{1'b0}};
      next_t_mul_n_reg <= {CYC_W{1'b1}};
    end else if (accept_product) begin
      next_op_reg      <= cmd_op;
      next_op_n_reg    <= ~cmd_op;
      next_t_mul_reg   <= in_t_mul;
      next_t_mul_n_reg <= ~in_t_mul;
    end
  end

  // the start count is kept with its complement, because an upset of it
  // starts rows that no product asked for, or shifts a product's rows
  reg [2:0] start_count_next;

  always @(*) begin
    if (accept_product) start_count_next = 3'd1;
    else if (start_count_reg != 3'd0) start_count_next = start_count_reg + 3'd1;
    else start_count_next = 3'd0;
  end

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      start_count_reg   <= 3'd0;
      start_count_n_reg <= 3'b111;
      start_b_reg       <= 1'b0;
      start_x_b_reg     <= 1'b0;
      start_y_b_reg     <= 1'b0;
      start_w_b_reg     <= 1'b0;
    end else begin
      start_b_reg       <= accept_product;
      start_x_b_reg     <= accept_product;
      start_y_b_reg     <= accept_product;
      start_w_b_reg     <= accept_product;
      start_count_reg   <= start_count_next;
      start_count_n_reg <= ~start_count_next;
    end
  end

  wire row_begin = start_count_reg == ROW_START[2:0];

  assign start_valid = accept_product || start_b_reg;
  assign start_ctx   = start_b_reg;
  assign start_one   = next_yone_reg;

  // row schedule, 2c issue slots and then idle up to the row period P
  reg  [`RPK_CMDOP_W-1:0] row_op_reg;
  reg  [`RPK_CMDOP_W-1:0] row_op_n_reg;
  reg  [             5:0] row_m_reg;
  reg  [ `RPK_OPM_AW-1:0] row_b_reg;
  reg  [ `RPK_OPM_AW-1:0] row_d_reg;
  reg  [             1:0] row_yone_reg;
  reg                     row_swap_t_reg;
  reg                     row_swap_f_reg;
  reg  [             4:0] row_groups_reg;
  reg  [             5:0] row_period_reg;
  reg  [       CYC_W-1:0] row_span_reg;
  reg  [       CYC_W-1:0] row_t_mul_reg;
  reg  [       CYC_W-1:0] row_t_mul_n_reg;
  reg  [       CYC_W-1:0] row_end_reg;
  reg  [            63:0] row_word_mask_reg;
  reg                     sched_on_reg;
  reg  [             5:0] phase_reg;
  reg  [             5:0] row_reg;

  wire                    row_end = phase_reg == row_period_reg - 6'd1;
  wire                    last_row = row_reg == row_m_reg - 6'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      row_m_reg         <= 6'd0;
      row_b_reg         <= {`RPK_OPM_AW{1'b0}};
      row_d_reg         <= {`RPK_OPM_AW{1'b0}};
      row_yone_reg      <= 2'd0;
      row_swap_t_reg    <= 1'b0;
      row_swap_f_reg    <= 1'b1;
      row_groups_reg    <= 5'd0;
      row_period_reg    <= 6'd0;
      row_span_reg      <= {CYC_W{1'b0}};
      row_end_reg       <= {CYC_W{1'b0}};
      row_word_mask_reg <= 64'd0;
    end else if (row_begin) begin
      row_m_reg         <= next_m_reg;
      row_b_reg         <= next_b_reg;
      row_d_reg         <= next_d_reg;
      row_yone_reg      <= next_yone_reg;
      row_swap_t_reg    <= next_swap_t_reg;
      row_swap_f_reg    <= next_swap_f_reg;
      row_groups_reg    <= next_groups_reg;
      row_period_reg    <= next_period_reg;
      row_span_reg      <= next_span_reg;
      row_end_reg       <= next_end_reg;
      row_word_mask_reg <= next_word_mask_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      row_op_reg      <= `RPK_MM_MUL;
      row_op_n_reg    <= ~`RPK_MM_MUL;
      row_t_mul_reg   <= {CYC_W{1'b0}};
      row_t_mul_n_reg <= {CYC_W{1'b1}};
    end else if (row_begin) begin
      row_op_reg      <= next_op_reg;
      row_op_n_reg    <= next_op_n_reg;
      row_t_mul_reg   <= next_t_mul_reg;
      row_t_mul_n_reg <= next_t_mul_n_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      sched_on_reg <= 1'b0;
      phase_reg    <= 6'd0;
      row_reg      <= 6'd0;
    end else if (row_begin) begin
      sched_on_reg <= 1'b1;
      phase_reg    <= 6'd0;
      row_reg      <= 6'd0;
    end else if (sched_on_reg) begin
      if (row_end) begin
        phase_reg <= 6'd0;
        row_reg   <= row_reg + 6'd1;
        if (last_row) sched_on_reg <= 1'b0;
      end else begin
        phase_reg <= phase_reg + 6'd1;
      end
    end
  end

  assign issue_valid      = sched_on_reg && (phase_reg < {row_groups_reg, 1'b0});
  assign issue_ctx        = phase_reg[0];
  assign issue_group      = phase_reg[4:1];
  assign issue_groups     = row_groups_reg;
  assign issue_row        = row_reg;
  assign issue_first_row  = row_reg == 6'd0;
  assign issue_last_row   = last_row;
  assign issue_last_group = {1'b0, phase_reg[4:1]} == row_groups_reg - 5'd1;
  assign issue_yone       = row_yone_reg;
  assign issue_word_mask  = row_word_mask_reg;

  // tail, from the first slot of the last row to done; the cycle count is
  // kept from the issue so that every event sits at its latency
  wire tail_begin = sched_on_reg && last_row && phase_reg == 6'd0;

  reg busy_reg;
  reg [CYC_W-1:0] cycle_reg;
  reg [CYC_W-1:0] end_reg;
  reg [CYC_W-1:0] t_mul_reg;
  reg [`RPK_CMDOP_W-1:0] op_n_reg;
  reg [CYC_W-1:0] t_mul_n_reg;
  reg [5:0] m_reg;
  reg [`RPK_OPM_AW-1:0] b_reg;
  reg [`RPK_OPM_AW-1:0] d_reg;
  reg [4:0] groups_reg;

  wire finish = busy_reg && (cycle_reg == end_reg);

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      busy_reg  <= 1'b0;
      cycle_reg <= {CYC_W{1'b0}};
    end else if (tail_begin) begin
      busy_reg  <= 1'b1;
      cycle_reg <= row_span_reg + ROW_START + 12'd2;
    end else if (finish) begin
      busy_reg <= 1'b0;
    end else if (busy_reg) begin
      cycle_reg <= cycle_reg + 12'd1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_reg         <= 6'd0;
      b_reg         <= {`RPK_OPM_AW{1'b0}};
      d_reg         <= {`RPK_OPM_AW{1'b0}};
      groups_reg    <= 5'd0;
      swap_t_reg    <= 1'b0;
      swap_f_reg    <= 1'b1;
      end_reg       <= {CYC_W{1'b0}};
      word_mask_reg <= 64'd0;
    end else if (tail_begin) begin
      m_reg         <= row_m_reg;
      b_reg         <= row_b_reg;
      d_reg         <= row_d_reg;
      groups_reg    <= row_groups_reg;
      swap_t_reg    <= row_swap_t_reg;
      swap_f_reg    <= row_swap_f_reg;
      end_reg       <= row_end_reg;
      word_mask_reg <= row_word_mask_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      op_reg      <= `RPK_MM_MUL;
      op_n_reg    <= ~`RPK_MM_MUL;
      t_mul_reg   <= {CYC_W{1'b0}};
      t_mul_n_reg <= {CYC_W{1'b1}};
    end else if (tail_begin) begin
      op_reg      <= row_op_reg;
      op_n_reg    <= row_op_n_reg;
      t_mul_reg   <= row_t_mul_reg;
      t_mul_n_reg <= row_t_mul_n_reg;
    end
  end

  // a product whose successor issues before its done writes nothing back,
  // because the successor's operand copies have moved into the stores by
  // then. The successor issues in the tail of its predecessor, and the mark
  // is held with its complement like the operation
  reg keep_reg;
  reg keep_n_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      keep_reg   <= 1'b0;
      keep_n_reg <= 1'b1;
    end else if (tail_begin) begin
      keep_reg   <= 1'b1;
      keep_n_reg <= 1'b0;
    end else if (accept_product && busy_reg && !finish) begin
      keep_reg   <= 1'b0;
      keep_n_reg <= 1'b1;
    end
  end

  // held fields against their complements
  wire held_mismatch = (next_op_reg != ~next_op_n_reg) || (row_op_reg != ~row_op_n_reg) ||
                       (op_reg != ~op_n_reg) || (next_t_mul_reg != ~next_t_mul_n_reg) ||
                       (row_t_mul_reg != ~row_t_mul_n_reg) || (t_mul_reg != ~t_mul_n_reg) ||
                       (keep_reg != ~keep_n_reg);

  always @(posedge clk) begin
    if (!rst_n || zeroize) fault_held_reg <= 1'b0;
    else fault_held_reg <= held_mismatch;
  end

  wire writes_back = busy_reg && keep_reg && (op_reg == `RPK_MM_MUL || op_reg == `RPK_MM_LADDER);

  assign writeback      = writes_back && cycle_reg == t_mul_reg;
  assign writeback_next = writes_back && cycle_reg == t_mul_reg - 12'd1;

  // output words of MUL_OUT, A then B
  reg        out_on_reg;
  reg        out_ctx_reg;
  reg  [5:0] out_index_reg;

  wire       out_begin = busy_reg && op_reg == `RPK_MM_MUL_OUT && cycle_reg == t_mul_reg - 12'd1;

  // reset and the start of the words clear the same registers
  always @(posedge clk) begin
    if (!rst_n || zeroize || out_begin) begin
      out_on_reg    <= rst_n && !zeroize;
      out_ctx_reg   <= 1'b0;
      out_index_reg <= 6'd0;
    end else if (out_on_reg) begin
      if (out_index_reg == m_reg - 6'd1) begin
        out_index_reg <= 6'd0;
        out_ctx_reg   <= 1'b1;
        if (out_ctx_reg) out_on_reg <= 1'b0;
      end else begin
        out_index_reg <= out_index_reg + 6'd1;
      end
    end
  end

  assign out_valid = out_on_reg;
  assign out_ctx   = out_ctx_reg;
  assign out_index = out_index_reg;
  assign out_addr  = (out_ctx_reg ? b_reg : d_reg) + {5'd0, out_index_reg};

  // result stream of alternating A and B quads, which runs on after done
  reg       stream_on_reg;
  reg [5:0] stream_beat_reg;
  reg [5:0] stream_end_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      stream_on_reg   <= 1'b0;
      stream_beat_reg <= 6'd0;
      stream_end_reg  <= 6'd0;
    end else if (busy_reg && cycle_reg == t_mul_reg - 12'd1) begin
      stream_on_reg   <= 1'b1;
      stream_beat_reg <= 6'd0;
      stream_end_reg  <= {groups_reg, 1'b0} - 6'd1;
    end else if (stream_on_reg) begin
      stream_beat_reg <= stream_beat_reg + 6'd1;
      if (stream_beat_reg == stream_end_reg) stream_on_reg <= 1'b0;
    end
  end

  assign stream_valid = stream_on_reg;
  assign stream_ctx   = stream_beat_reg[0];
  assign stream_quad  = stream_beat_reg[4:1];

  assign product_live = product_count_reg != {CYC_W{1'b0}};
  assign copy_valid   = row_begin;
  assign busy         = product_live || load_on_reg;
  assign done         = finish || load_finish;
  assign fault_cmd    = fault_cmd_reg || fault_held_reg;
  assign xin_accept   = xin_valid && xin_ok;

endmodule
