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
    output wire                    busy,
    output wire                    done,
    output wire                    fault_cmd,
    output wire                    xin_accept,
    // command held for its duration
    output reg  [`RPK_CMDOP_W-1:0] op_reg,
    output reg  [  `RPK_SEL_W-1:0] sel_reg,
    output reg  [             1:0] yone_reg,
    output reg                     swap_t_reg,
    output reg                     swap_f_reg,
    output reg  [             4:0] groups_reg,
    output reg  [            63:0] word_mask_reg,
    // first quotient, context A in the issue cycle and B in the next
    output wire                    start_valid,
    output wire                    start_ctx,
    // column groups
    output wire                    issue_valid,
    output wire                    issue_ctx,
    output wire [             5:0] issue_row,
    output wire [             3:0] issue_group,
    output wire                    issue_first_row,
    output wire                    issue_last_row,
    output wire                    issue_last_group,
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

  // latency of the incoming command
  wire [5:0] in_groups = {1'b0, cmd_m[6:2]} + {5'd0, cmd_m[1:0] != 2'd0};
  wire [6:0] in_period = ({in_groups, 1'b0} > 7'd6) ? {in_groups, 1'b0} : 7'd6;
  wire [CYC_W-1:0] in_rows = {5'd0, cmd_m} * {5'd0, in_period};
  wire [CYC_W-1:0] in_t_mul = in_rows + LAST_CHUNK_TAIL + {5'd0, in_groups, 1'b0} - {5'd0, in_period};
  wire in_product = (cmd_op == `RPK_MM_MUL) || (cmd_op == `RPK_MM_LADDER) ||
                    (cmd_op == `RPK_MM_MUL_OUT);
  wire in_legal = (cmd_op == `RPK_MM_LOADW) ||
                  ((cmd_op == `RPK_MM_LOAD) && cmd_m != 7'd0 && cmd_m <= 7'd64) ||
                  (in_product && cmd_m >= 7'd4 && cmd_m <= 7'd64);
  reg [CYC_W-1:0] in_end;

  always @(*) begin
    case (cmd_op)
      `RPK_MM_LOAD:    in_end = `RPK_T_MM_LOAD({5'd0, cmd_m});
      `RPK_MM_LOADW:   in_end = `RPK_T_MM_LOADW;
      `RPK_MM_MUL_OUT: in_end = in_t_mul + {4'd0, cmd_m, 1'b0} + 12'd2;
      default:         in_end = in_t_mul;
    endcase
  end

  reg busy_reg;
  reg fault_cmd_reg;
  reg [CYC_W-1:0] cycle_reg;
  reg [CYC_W-1:0] end_reg;
  reg [CYC_W-1:0] t_mul_reg;
  reg [5:0] period_reg;
  reg [`RPK_M_W-1:0] m_reg;
  reg [`RPK_OPM_AW-1:0] a_reg;
  reg [`RPK_OPM_AW-1:0] b_reg;
  reg [`RPK_OPM_AW-1:0] d_reg;

  wire accept = cmd_valid && !busy_reg && in_legal;
  wire product = (op_reg == `RPK_MM_MUL) || (op_reg == `RPK_MM_LADDER) || (op_reg == `RPK_MM_MUL_OUT);
  wire is_load = op_reg == `RPK_MM_LOAD;
  wire is_loadw = op_reg == `RPK_MM_LOADW;
  wire finish = busy_reg && (cycle_reg == end_reg);

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      busy_reg      <= 1'b0;
      fault_cmd_reg <= 1'b0;
      cycle_reg     <= {CYC_W{1'b0}};
    end else begin
      fault_cmd_reg <= (cmd_valid && (busy_reg || !in_legal)) ||
                       (xin_valid && (busy_reg || cmd_valid));
      if (accept) begin
        busy_reg  <= 1'b1;
        cycle_reg <= 12'd1;
      end else if (finish) begin
        busy_reg <= 1'b0;
      end else if (busy_reg) begin
        cycle_reg <= cycle_reg + 12'd1;
      end
    end
  end

  integer j;
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg        <= `RPK_MM_LOADW;
      m_reg         <= 7'd0;
      a_reg         <= {`RPK_OPM_AW{1'b0}};
      b_reg         <= {`RPK_OPM_AW{1'b0}};
      d_reg         <= {`RPK_OPM_AW{1'b0}};
      sel_reg       <= {`RPK_SEL_W{1'b0}};
      yone_reg      <= 2'd0;
      swap_t_reg    <= 1'b0;
      swap_f_reg    <= 1'b1;
      groups_reg    <= 5'd0;
      period_reg    <= 6'd0;
      end_reg       <= {CYC_W{1'b0}};
      t_mul_reg     <= {CYC_W{1'b0}};
      word_mask_reg <= 64'd0;
    end else if (accept) begin
      op_reg     <= cmd_op;
      m_reg      <= cmd_m;
      a_reg      <= cmd_a;
      b_reg      <= cmd_b;
      d_reg      <= cmd_d;
      sel_reg    <= cmd_sel;
      yone_reg   <= cmd_yone;
      swap_t_reg <= cmd_swap_t;
      swap_f_reg <= cmd_swap_f;
      groups_reg <= in_groups[4:0];
      period_reg <= in_period[5:0];
      end_reg    <= in_end;
      t_mul_reg  <= in_t_mul;
      for (j = 0; j < 64; j = j + 1) word_mask_reg[j] <= j < cmd_m;
    end
  end

  // row schedule, 2c issue slots and then idle up to the row period P
  reg        sched_on_reg;
  reg  [5:0] phase_reg;
  reg  [5:0] row_reg;

  wire       row_end = phase_reg == period_reg - 6'd1;
  wire       last_row = row_reg == m_reg[5:0] - 6'd1;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      sched_on_reg <= 1'b0;
      phase_reg    <= 6'd0;
      row_reg      <= 6'd0;
    end else if (busy_reg && product && cycle_reg == ROW_START) begin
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

  assign issue_valid      = sched_on_reg && (phase_reg < {groups_reg, 1'b0});
  assign issue_ctx        = phase_reg[0];
  assign issue_group      = phase_reg[4:1];
  assign issue_row        = row_reg;
  assign issue_first_row  = row_reg == 6'd0;
  assign issue_last_row   = last_row;
  assign issue_last_group = {1'b0, phase_reg[4:1]} == groups_reg - 5'd1;

  assign start_valid      = accept ? in_product : (busy_reg && product && cycle_reg == 12'd1);
  assign start_ctx        = busy_reg;

  // loads
  wire [CYC_W-1:0] m_wide = {5'd0, m_reg};

  assign clear_valid = busy_reg && is_load && cycle_reg == 12'd1;
  assign read_valid = busy_reg && ((is_load && cycle_reg >= 12'd1 && cycle_reg <= m_wide) ||
                                   (is_loadw && cycle_reg == 12'd1));
  assign read_addr = a_reg + cycle_reg[`RPK_OPM_AW-1:0] - 11'd1;
  assign load_valid = busy_reg && is_load && cycle_reg >= LOAD_WRITE &&
                      cycle_reg < m_wide + LOAD_WRITE;
  assign load_index = cycle_reg[5:0] - LOAD_WRITE[5:0];
  assign loadw_valid = busy_reg && is_loadw && cycle_reg == LOAD_WRITE;

  wire writes_back = busy_reg && (op_reg == `RPK_MM_MUL || op_reg == `RPK_MM_LADDER);

  assign writeback      = writes_back && cycle_reg == t_mul_reg;
  assign writeback_next = writes_back && cycle_reg == t_mul_reg - 12'd1;

  // output words of MUL_OUT, A then B
  reg       out_on_reg;
  reg       out_ctx_reg;
  reg [5:0] out_index_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      out_on_reg    <= 1'b0;
      out_ctx_reg   <= 1'b0;
      out_index_reg <= 6'd0;
    end else if (busy_reg && op_reg == `RPK_MM_MUL_OUT && cycle_reg == t_mul_reg - 12'd1) begin
      out_on_reg    <= 1'b1;
      out_ctx_reg   <= 1'b0;
      out_index_reg <= 6'd0;
    end else if (out_on_reg) begin
      if (out_index_reg == m_reg[5:0] - 6'd1) begin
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
    end else if (busy_reg && product && cycle_reg == t_mul_reg - 12'd1) begin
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

  assign busy         = busy_reg;
  assign done         = finish;
  assign fault_cmd    = fault_cmd_reg;
  assign xin_accept   = xin_valid && !busy_reg && !cmd_valid;

endmodule
