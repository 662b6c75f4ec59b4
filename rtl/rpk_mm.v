`include "rpk_defs.vh"

module rpk_mm (
    input  wire                    clk,
    input  wire                    rst_n,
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
    output wire                    done,
    output wire                    busy,
    output wire                    mem_en,
    output wire                    mem_we,
    output wire [ `RPK_OPM_AW-1:0] mem_addr,
    output wire [ `RPK_WORD_W-1:0] mem_wdata,
    input  wire [ `RPK_WORD_W-1:0] mem_rdata,
    output wire                    res_valid,
    output wire                    res_ctx,
    output wire [             3:0] res_quad,
    output wire [ `RPK_WIDE_W-1:0] res_data,
    input  wire                    xin_valid,
    input  wire [  `RPK_SEL_W-1:0] xin_sel,
    input  wire [             3:0] xin_quad,
    input  wire [ `RPK_WIDE_W-1:0] xin_data,
    output wire                    fault_swap,
    output wire                    fault_cmd,
    output wire                    fault_low,
    input  wire                    zeroize,
    output wire                    zeroize_busy
);

  localparam STORE_W = `RPK_MAX_M * `RPK_WORD_W;
  localparam PIPE = 8;

  // control
  wire [`RPK_CMDOP_W-1:0] op_reg;
  wire [  `RPK_SEL_W-1:0] sel_reg;
  wire                    swap_t_reg;
  wire                    swap_f_reg;
  wire [            63:0] word_mask_reg;
  wire                    xin_accept;
  wire                    ctrl_fault_cmd;
  wire                    start_valid;
  wire                    start_ctx;
  wire                    start_x_b_reg;
  wire                    start_y_b_reg;
  wire                    start_w_b_reg;
  wire [             1:0] start_one;
  wire                    issue_valid;
  wire                    issue_ctx;
  wire [             5:0] issue_row;
  wire [             3:0] issue_group;
  wire [             4:0] issue_groups;
  wire                    issue_first_row;
  wire                    issue_last_row;
  wire                    issue_last_group;
  wire [             1:0] issue_yone;
  wire [            63:0] issue_word_mask;
  wire                    read_valid;
  wire [ `RPK_OPM_AW-1:0] read_addr;
  wire                    clear_valid;
  wire                    load_valid;
  wire [             5:0] load_index;
  wire                    product_live;
  wire                    copy_valid;
  wire                    loadw_valid;
  wire                    writeback;
  wire                    writeback_next;
  wire                    out_valid;
  wire                    out_ctx;
  wire [             5:0] out_index;
  wire [ `RPK_OPM_AW-1:0] out_addr;
  wire                    stream_valid;
  wire                    stream_ctx;
  wire [             3:0] stream_quad;

  rpk_mm_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .zeroize         (zeroize),
      .cmd_valid       (cmd_valid),
      .cmd_op          (cmd_op),
      .cmd_m           (cmd_m),
      .cmd_a           (cmd_a),
      .cmd_b           (cmd_b),
      .cmd_d           (cmd_d),
      .cmd_sel         (cmd_sel),
      .cmd_swap_t      (cmd_swap_t),
      .cmd_swap_f      (cmd_swap_f),
      .cmd_yone        (cmd_yone),
      .xin_valid       (xin_valid),
      .xin_n           (xin_sel[`RPK_SEL_N]),
      .busy            (busy),
      .done            (done),
      .fault_cmd       (ctrl_fault_cmd),
      .xin_accept      (xin_accept),
      .sel_reg         (sel_reg),
      .product_live    (product_live),
      .copy_valid      (copy_valid),
      .start_valid     (start_valid),
      .start_ctx       (start_ctx),
      .start_x_b_reg   (start_x_b_reg),
      .start_y_b_reg   (start_y_b_reg),
      .start_w_b_reg   (start_w_b_reg),
      .start_one       (start_one),
      .issue_valid     (issue_valid),
      .issue_ctx       (issue_ctx),
      .issue_row       (issue_row),
      .issue_group     (issue_group),
      .issue_groups    (issue_groups),
      .issue_first_row (issue_first_row),
      .issue_last_row  (issue_last_row),
      .issue_last_group(issue_last_group),
      .issue_yone      (issue_yone),
      .issue_word_mask (issue_word_mask),
      .op_reg          (op_reg),
      .swap_t_reg      (swap_t_reg),
      .swap_f_reg      (swap_f_reg),
      .word_mask_reg   (word_mask_reg),
      .read_valid      (read_valid),
      .read_addr       (read_addr),
      .clear_valid     (clear_valid),
      .load_valid      (load_valid),
      .load_index      (load_index),
      .loadw_valid     (loadw_valid),
      .writeback       (writeback),
      .writeback_next  (writeback_next),
      .out_valid       (out_valid),
      .out_ctx         (out_ctx),
      .out_index       (out_index),
      .out_addr        (out_addr),
      .stream_valid    (stream_valid),
      .stream_ctx      (stream_ctx),
      .stream_quad     (stream_quad)
  );

  // stores
  wire [           STORE_W-1:0] n_words;
  wire [           STORE_W-1:0] xa_words;
  wire [           STORE_W-1:0] ya_words;
  wire [           STORE_W-1:0] xb_words;
  wire [           STORE_W-1:0] yb_words;
  wire [           STORE_W-1:0] result_a;
  wire [           STORE_W-1:0] result_b;
  wire [           STORE_W-1:0] swap_true = {STORE_W{swap_t_reg}};
  wire [           STORE_W-1:0] swap_false = {STORE_W{swap_f_reg}};
  wire                          ladder = op_reg == `RPK_MM_LADDER;
  wire [           STORE_W-1:0] swap_u = (result_a & swap_true) | (result_b & swap_false);
  wire [           STORE_W-1:0] swap_v = (result_b & swap_true) | (result_a & swap_false);
  wire [`RPK_SEL_W*STORE_W-1:0] writeback_data;

  // stores in RPK_SEL_* order: N, XA, YA, XB, YB
  assign writeback_data = {
    ladder ? swap_u : result_b,
    ladder ? swap_u : result_b,
    ladder ? swap_v : result_a,
    ladder ? swap_u : result_a,
    n_words
  };

  wire [`RPK_SEL_W*STORE_W-1:0] store_words;
  wire [`RPK_SEL_W*STORE_W-1:0] next_words;
  reg [`RPK_SEL_W-1:0] pending_reg;
  reg [`RPK_SEL_W-1:0] pending_n_reg;

  // N has one copy. X and Y of each context have a second copy that takes
  // the loads made while a product runs, or after one while its copy is
  // pending. The pending copy moves into the store in the cycle before the
  // next product's first row, when the last row of an overlapped MUL_OUT
  // has read the store
  wire [`RPK_SEL_W-1:0] to_next = {{(`RPK_SEL_W - 1) {product_live}}, 1'b0} | pending_reg;
  wire [`RPK_SEL_W-1:0] load_clear = {`RPK_SEL_W{clear_valid}} & sel_reg;
  wire [`RPK_SEL_W-1:0] load_word = {`RPK_SEL_W{load_valid}} & sel_reg;
  wire [`RPK_SEL_W-1:0] load_quad = {`RPK_SEL_W{xin_accept}} & xin_sel;
  wire [`RPK_SEL_W-1:0] copy = {`RPK_SEL_W{copy_valid}} & pending_reg;
  wire [`RPK_SEL_W-1:0] loads = load_clear | load_word | load_quad;

  // a stray mark moves the second copy, which can be zero and then passes the
  // ladder check, so the marks are also kept inverted from their own state
  // and a disagreement is raised as fault_cmd
  wire [`RPK_SEL_W-1:0] to_store_n = {{(`RPK_SEL_W - 1) {!product_live}}, 1'b1} & pending_n_reg;
  reg fault_pending_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      pending_reg       <= {`RPK_SEL_W{1'b0}};
      pending_n_reg     <= {`RPK_SEL_W{1'b1}};
      fault_pending_reg <= 1'b0;
    end else begin
      pending_reg       <= (pending_reg & ~copy) | (loads & to_next);
      pending_n_reg     <= ({`RPK_SEL_W{copy_valid}} | pending_n_reg) & (~loads | to_store_n);
      fault_pending_reg <= pending_reg != ~pending_n_reg;
    end
  end

  genvar s;
  generate
    for (s = 0; s < `RPK_SEL_W; s = s + 1) begin : g_store
      wire [STORE_W-1:0] all_data = copy[s] ? next_words[s*STORE_W+:STORE_W] :
                                              writeback_data[s*STORE_W+:STORE_W];

      rpk_mm_store u_store (
          .clk      (clk),
          .clear    (zeroize || (load_clear[s] && !to_next[s])),
          .word_we  (load_word[s] && !to_next[s]),
          .word_addr(load_index),
          .word_data(mem_rdata),
          .quad_we  (load_quad[s] && !to_next[s]),
          .quad_addr(xin_quad),
          .quad_data(xin_data),
          .all_we   ((writeback || copy[s]) && s != `RPK_SEL_N),
          .all_data (all_data),
          .words    (store_words[s*STORE_W+:STORE_W])
      );

      if (s == `RPK_SEL_N) begin : g_single
        assign next_words[s*STORE_W+:STORE_W] = {STORE_W{1'b0}};
      end else begin : g_next
        rpk_mm_store u_next (
            .clk      (clk),
            .clear    (zeroize || (load_clear[s] && to_next[s])),
            .word_we  (load_word[s] && to_next[s]),
            .word_addr(load_index),
            .word_data(mem_rdata),
            .quad_we  (load_quad[s] && to_next[s]),
            .quad_addr(xin_quad),
            .quad_data(xin_data),
            .all_we   (1'b0),
            .all_data ({STORE_W{1'b0}}),
            .words    (next_words[s*STORE_W+:STORE_W])
        );
      end
    end
  endgenerate

  assign n_words  = store_words[`RPK_SEL_N*STORE_W+:STORE_W];
  assign xa_words = store_words[`RPK_SEL_XA*STORE_W+:STORE_W];
  assign ya_words = store_words[`RPK_SEL_YA*STORE_W+:STORE_W];
  assign xb_words = store_words[`RPK_SEL_XB*STORE_W+:STORE_W];
  assign yb_words = store_words[`RPK_SEL_YB*STORE_W+:STORE_W];

  // W has one copy for each quarter of y0 in the quotient's y0 W tiles, each
  // as wide as the quarters that its tiles read, and the keep list of
  // synthesis holds each copy
  reg [63:0] w_reg;
  reg [47:0] w_quarter1_reg;
  reg [31:0] w_quarter2_reg;
  reg [15:0] w_quarter3_reg;

  always @(posedge clk) begin
    if (zeroize) begin
      w_reg          <= 64'd0;
      w_quarter1_reg <= 48'd0;
      w_quarter2_reg <= 32'd0;
      w_quarter3_reg <= 16'd0;
    end else if (loadw_valid) begin
      w_reg          <= mem_rdata;
      w_quarter1_reg <= mem_rdata[47:0];
      w_quarter2_reg <= mem_rdata[31:0];
      w_quarter3_reg <= mem_rdata[15:0];
    end
  end

  // operand registers
  reg [63:0] op_x_reg;
  reg [255:0] op_y_reg;
  reg [255:0] op_y_quarter1_reg;
  reg [255:0] op_y_high_reg;
  reg [255:0] op_y_quarter3_reg;
  reg [255:0] op_n_reg;
  reg [255:0] op_n_quarter1_reg;
  reg [255:0] op_n_high_reg;
  reg [255:0] op_n_quarter3_reg;
  reg [63:0] op_t_reg;
  reg [63:0] t_row_a_reg;
  reg [63:0] t_row_b_reg;
  wire [63:0] quot_a;
  wire [63:0] quot_b;

  // Each lane reads four copies of X and T of its own, one for the tiles of
  // each 16-bit quarter of its Y or N word, so that one register bit drives
  // one tile. op_x_reg and op_t_reg are lane 0's quarter 0 copies, and the
  // _high_reg copies feed quarter 2. Y and N have four copies the same way,
  // one for the tiles of each quarter of X or T, with op_y_reg and op_n_reg
  // for quarter 0 and the _high_reg copies for quarter 2. The keep list of
  // synthesis holds each copy, which would otherwise be joined with the
  // others
  reg [63:0] op_x_quarter1_reg;
  reg [63:0] op_x_high_reg;
  reg [63:0] op_x_quarter3_reg;
  reg [63:0] op_x_lane1_reg;
  reg [63:0] op_x_lane1_quarter1_reg;
  reg [63:0] op_x_lane1_high_reg;
  reg [63:0] op_x_lane1_quarter3_reg;
  reg [63:0] op_x_lane2_reg;
  reg [63:0] op_x_lane2_quarter1_reg;
  reg [63:0] op_x_lane2_high_reg;
  reg [63:0] op_x_lane2_quarter3_reg;
  reg [63:0] op_x_lane3_reg;
  reg [63:0] op_x_lane3_quarter1_reg;
  reg [63:0] op_x_lane3_high_reg;
  reg [63:0] op_x_lane3_quarter3_reg;
  reg [63:0] op_t_quarter1_reg;
  reg [63:0] op_t_high_reg;
  reg [63:0] op_t_quarter3_reg;
  reg [63:0] op_t_lane1_reg;
  reg [63:0] op_t_lane1_quarter1_reg;
  reg [63:0] op_t_lane1_high_reg;
  reg [63:0] op_t_lane1_quarter3_reg;
  reg [63:0] op_t_lane2_reg;
  reg [63:0] op_t_lane2_quarter1_reg;
  reg [63:0] op_t_lane2_high_reg;
  reg [63:0] op_t_lane2_quarter3_reg;
  reg [63:0] op_t_lane3_reg;
  reg [63:0] op_t_lane3_quarter1_reg;
  reg [63:0] op_t_lane3_high_reg;
  reg [63:0] op_t_lane3_quarter3_reg;

  // the quotient has its own copies, loaded for group 0 only, so that the
  // lane operands drive the lane tiles alone. T and X have one copy for each
  // quarter of the full products with n_0 and y_0 and of the low products
  // with n_1 and y_1, each as wide as the quarters that its tiles read
  reg [63:0] quot_t_reg;
  reg [63:0] quot_t_quarter1_reg;
  reg [63:0] quot_t_quarter2_reg;
  reg [63:0] quot_t_quarter3_reg;
  reg [63:0] quot_t_n1_reg;
  reg [47:0] quot_t_n1_quarter1_reg;
  reg [31:0] quot_t_n1_quarter2_reg;
  reg [15:0] quot_t_n1_quarter3_reg;
  reg [63:0] quot_x_reg;
  reg [63:0] quot_x_quarter1_reg;
  reg [63:0] quot_x_quarter2_reg;
  reg [63:0] quot_x_quarter3_reg;
  reg [63:0] quot_x_y1_reg;
  reg [47:0] quot_x_y1_quarter1_reg;
  reg [31:0] quot_x_y1_quarter2_reg;
  reg [15:0] quot_x_y1_quarter3_reg;
  reg [127:0] quot_y_reg;
  reg [127:0] quot_n_reg;
  reg [63:0] quot_x_next_reg;

  wire [STORE_W-1:0] x_words = issue_ctx ? xb_words : xa_words;
  wire [STORE_W-1:0] y_words = issue_ctx ? yb_words : ya_words;
  wire [5:0] next_row = issue_row + 6'd1;
  wire y_one = issue_ctx ? issue_yone[1] : issue_yone[0];
  wire [255:0] group_mask;
  wire [255:0] y_quad = y_one ? {255'd0, issue_group == 4'd0} :
                                y_words[256*issue_group+:256] & group_mask;
  wire [255:0] n_quad = n_words[256*issue_group+:256] & group_mask;
  wire [63:0] x_word = x_words[64*issue_row+:64];
  wire group0 = issue_group == 4'd0;
  wire [63:0] row_t = issue_ctx ? t_row_b_reg : t_row_a_reg;
  wire [63:0] new_t = issue_ctx ? quot_b : quot_a;
  wire [63:0] t_word = group0 ? new_t : row_t;

  genvar q;
  generate
    for (q = 0; q < 4; q = q + 1) begin : g_group_mask
      assign group_mask[64*q+:64] = {64{issue_word_mask[{issue_group, 2'd0}+q]}};
    end
  endgenerate

  always @(posedge clk) begin
    if (zeroize) begin
      op_x_reg                <= 64'd0;
      op_y_reg                <= 256'd0;
      op_y_quarter1_reg       <= 256'd0;
      op_y_high_reg           <= 256'd0;
      op_y_quarter3_reg       <= 256'd0;
      op_n_reg                <= 256'd0;
      op_n_quarter1_reg       <= 256'd0;
      op_n_high_reg           <= 256'd0;
      op_n_quarter3_reg       <= 256'd0;
      op_t_reg                <= 64'd0;
      op_x_quarter1_reg       <= 64'd0;
      op_x_high_reg           <= 64'd0;
      op_x_quarter3_reg       <= 64'd0;
      op_x_lane1_reg          <= 64'd0;
      op_x_lane1_quarter1_reg <= 64'd0;
      op_x_lane1_high_reg     <= 64'd0;
      op_x_lane1_quarter3_reg <= 64'd0;
      op_x_lane2_reg          <= 64'd0;
      op_x_lane2_quarter1_reg <= 64'd0;
      op_x_lane2_high_reg     <= 64'd0;
      op_x_lane2_quarter3_reg <= 64'd0;
      op_x_lane3_reg          <= 64'd0;
      op_x_lane3_quarter1_reg <= 64'd0;
      op_x_lane3_high_reg     <= 64'd0;
      op_x_lane3_quarter3_reg <= 64'd0;
      op_t_quarter1_reg       <= 64'd0;
      op_t_high_reg           <= 64'd0;
      op_t_quarter3_reg       <= 64'd0;
      op_t_lane1_reg          <= 64'd0;
      op_t_lane1_quarter1_reg <= 64'd0;
      op_t_lane1_high_reg     <= 64'd0;
      op_t_lane1_quarter3_reg <= 64'd0;
      op_t_lane2_reg          <= 64'd0;
      op_t_lane2_quarter1_reg <= 64'd0;
      op_t_lane2_high_reg     <= 64'd0;
      op_t_lane2_quarter3_reg <= 64'd0;
      op_t_lane3_reg          <= 64'd0;
      op_t_lane3_quarter1_reg <= 64'd0;
      op_t_lane3_high_reg     <= 64'd0;
      op_t_lane3_quarter3_reg <= 64'd0;
      t_row_a_reg             <= 64'd0;
      t_row_b_reg             <= 64'd0;
      quot_t_reg              <= 64'd0;
      quot_t_quarter1_reg     <= 64'd0;
      quot_t_quarter2_reg     <= 64'd0;
      quot_t_quarter3_reg     <= 64'd0;
      quot_t_n1_reg           <= 64'd0;
      quot_t_n1_quarter1_reg  <= 48'd0;
      quot_t_n1_quarter2_reg  <= 32'd0;
      quot_t_n1_quarter3_reg  <= 16'd0;
      quot_x_reg              <= 64'd0;
      quot_x_quarter1_reg     <= 64'd0;
      quot_x_quarter2_reg     <= 64'd0;
      quot_x_quarter3_reg     <= 64'd0;
      quot_x_y1_reg           <= 64'd0;
      quot_x_y1_quarter1_reg  <= 48'd0;
      quot_x_y1_quarter2_reg  <= 32'd0;
      quot_x_y1_quarter3_reg  <= 16'd0;
      quot_y_reg              <= 128'd0;
      quot_n_reg              <= 128'd0;
      quot_x_next_reg         <= 64'd0;
    end else begin
      if (issue_valid) begin
        op_x_reg <= x_word;
        op_y_reg <= y_quad;
        op_y_quarter1_reg <= y_quad;
        op_y_high_reg <= y_quad;
        op_y_quarter3_reg <= y_quad;
        op_n_reg <= n_quad;
        op_n_quarter1_reg <= n_quad;
        op_n_high_reg <= n_quad;
        op_n_quarter3_reg <= n_quad;
        op_t_reg <= t_word;
        op_x_quarter1_reg <= x_word;
        op_x_high_reg <= x_word;
        op_x_quarter3_reg <= x_word;
        op_x_lane1_reg <= x_word;
        op_x_lane1_quarter1_reg <= x_word;
        op_x_lane1_high_reg <= x_word;
        op_x_lane1_quarter3_reg <= x_word;
        op_x_lane2_reg <= x_word;
        op_x_lane2_quarter1_reg <= x_word;
        op_x_lane2_high_reg <= x_word;
        op_x_lane2_quarter3_reg <= x_word;
        op_x_lane3_reg <= x_word;
        op_x_lane3_quarter1_reg <= x_word;
        op_x_lane3_high_reg <= x_word;
        op_x_lane3_quarter3_reg <= x_word;
        op_t_quarter1_reg <= t_word;
        op_t_high_reg <= t_word;
        op_t_quarter3_reg <= t_word;
        op_t_lane1_reg <= t_word;
        op_t_lane1_quarter1_reg <= t_word;
        op_t_lane1_high_reg <= t_word;
        op_t_lane1_quarter3_reg <= t_word;
        op_t_lane2_reg <= t_word;
        op_t_lane2_quarter1_reg <= t_word;
        op_t_lane2_high_reg <= t_word;
        op_t_lane2_quarter3_reg <= t_word;
        op_t_lane3_reg <= t_word;
        op_t_lane3_quarter1_reg <= t_word;
        op_t_lane3_high_reg <= t_word;
        op_t_lane3_quarter3_reg <= t_word;
      end
      if (issue_valid && group0) begin
        quot_t_reg             <= new_t;
        quot_t_quarter1_reg    <= new_t;
        quot_t_quarter2_reg    <= new_t;
        quot_t_quarter3_reg    <= new_t;
        quot_t_n1_reg          <= new_t;
        quot_t_n1_quarter1_reg <= new_t[47:0];
        quot_t_n1_quarter2_reg <= new_t[31:0];
        quot_t_n1_quarter3_reg <= new_t[15:0];
        quot_x_reg             <= x_word;
        quot_x_quarter1_reg    <= x_word;
        quot_x_quarter2_reg    <= x_word;
        quot_x_quarter3_reg    <= x_word;
        quot_x_y1_reg          <= x_word;
        quot_x_y1_quarter1_reg <= x_word[47:0];
        quot_x_y1_quarter2_reg <= x_word[31:0];
        quot_x_y1_quarter3_reg <= x_word[15:0];
        quot_y_reg             <= y_quad[127:0];
        quot_n_reg             <= n_quad[127:0];
        quot_x_next_reg        <= issue_last_row ? 64'd0 : x_words[64*next_row+:64];
        if (issue_ctx) t_row_b_reg <= quot_b;
        else t_row_a_reg <= quot_a;
      end
    end
  end

  // pipeline control: operands, tiles, carry-save, product, accumulate,
  // store, then three cycles to the resolve of the last row
  reg           pipe_valid     [1:PIPE];
  reg           pipe_ctx       [1:PIPE];
  reg     [3:0] pipe_group     [1:PIPE];
  reg     [4:0] pipe_groups    [1:PIPE];
  reg           pipe_first_row [1:PIPE];
  reg           pipe_last_row  [1:PIPE];
  reg           pipe_last_group[1:PIPE];

  integer       k;
  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      for (k = 1; k <= PIPE; k = k + 1) begin
        pipe_valid[k]      <= 1'b0;
        pipe_ctx[k]        <= 1'b0;
        pipe_group[k]      <= 4'd0;
        pipe_groups[k]     <= 5'd0;
        pipe_first_row[k]  <= 1'b0;
        pipe_last_row[k]   <= 1'b0;
        pipe_last_group[k] <= 1'b0;
      end
    end else begin
      pipe_valid[1]      <= issue_valid;
      pipe_ctx[1]        <= issue_ctx;
      pipe_group[1]      <= issue_group;
      pipe_groups[1]     <= issue_groups;
      pipe_first_row[1]  <= issue_first_row;
      pipe_last_row[1]   <= issue_last_row;
      pipe_last_group[1] <= issue_last_group;
      for (k = 2; k <= PIPE; k = k + 1) begin
        pipe_valid[k]      <= pipe_valid[k-1];
        pipe_ctx[k]        <= pipe_ctx[k-1];
        pipe_group[k]      <= pipe_group[k-1];
        pipe_groups[k]     <= pipe_groups[k-1];
        pipe_first_row[k]  <= pipe_first_row[k-1];
        pipe_last_row[k]   <= pipe_last_row[k-1];
        pipe_last_group[k] <= pipe_last_group[k-1];
      end
    end
  end

  // four x * y_j lanes and four t * n_j lanes
  wire [127:0] xy_product [0:3];
  wire [127:0] tn_product [0:3];
  wire [127:0] lane_x     [0:3];
  wire [127:0] lane_x_high[0:3];
  wire [127:0] lane_t     [0:3];
  wire [127:0] lane_t_high[0:3];

  assign lane_x[0]      = {op_x_quarter1_reg, op_x_reg};
  assign lane_x_high[0] = {op_x_quarter3_reg, op_x_high_reg};
  assign lane_x[1]      = {op_x_lane1_quarter1_reg, op_x_lane1_reg};
  assign lane_x_high[1] = {op_x_lane1_quarter3_reg, op_x_lane1_high_reg};
  assign lane_x[2]      = {op_x_lane2_quarter1_reg, op_x_lane2_reg};
  assign lane_x_high[2] = {op_x_lane2_quarter3_reg, op_x_lane2_high_reg};
  assign lane_x[3]      = {op_x_lane3_quarter1_reg, op_x_lane3_reg};
  assign lane_x_high[3] = {op_x_lane3_quarter3_reg, op_x_lane3_high_reg};
  assign lane_t[0]      = {op_t_quarter1_reg, op_t_reg};
  assign lane_t_high[0] = {op_t_quarter3_reg, op_t_high_reg};
  assign lane_t[1]      = {op_t_lane1_quarter1_reg, op_t_lane1_reg};
  assign lane_t_high[1] = {op_t_lane1_quarter3_reg, op_t_lane1_high_reg};
  assign lane_t[2]      = {op_t_lane2_quarter1_reg, op_t_lane2_reg};
  assign lane_t_high[2] = {op_t_lane2_quarter3_reg, op_t_lane2_high_reg};
  assign lane_t[3]      = {op_t_lane3_quarter1_reg, op_t_lane3_reg};
  assign lane_t_high[3] = {op_t_lane3_quarter3_reg, op_t_lane3_high_reg};

  generate
    for (q = 0; q < 4; q = q + 1) begin : g_lane
      rpk_mm_lane u_xy (
          .clk(clk),
          .zeroize(zeroize),
          .a(lane_x[q]),
          .a_high(lane_x_high[q]),
          .b({
            op_y_quarter3_reg[64*q+:64],
            op_y_high_reg[64*q+:64],
            op_y_quarter1_reg[64*q+:64],
            op_y_reg[64*q+:64]
          }),
          .product(xy_product[q])
      );

      rpk_mm_lane u_tn (
          .clk(clk),
          .zeroize(zeroize),
          .a(lane_t[q]),
          .a_high(lane_t_high[q]),
          .b({
            op_n_quarter3_reg[64*q+:64],
            op_n_high_reg[64*q+:64],
            op_n_quarter1_reg[64*q+:64],
            op_n_reg[64*q+:64]
          }),
          .product(tn_product[q])
      );
    end
  endgenerate

  // quotient
  wire [63:0] sum0_a;
  wire [ 2:0] carry0_a;
  wire [63:0] sum1_a;
  wire [ 2:0] carry1_a;
  wire [63:0] sum0_b;
  wire [ 2:0] carry0_b;
  wire [63:0] sum1_b;
  wire [ 2:0] carry1_b;
  // a product issued in the cycle of a MUL write-back takes its first words
  // from a register loaded with word 0 of A a cycle earlier, when A is final.
  // After a LADDER the swap waits for B's final borrow, so the next product
  // follows a cycle later and reads the stores
  reg         forward_reg;
  reg  [63:0] forward_word_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) forward_reg <= 1'b0;
    else forward_reg <= writeback_next && !ladder;
  end

  always @(posedge clk) begin
    if (zeroize) forward_word_reg <= 64'd0;
    else if (writeback_next && !ladder) forward_word_reg <= result_a[63:0];
  end

  // the start reads the pending copy, which reaches the store only later
  wire [63:0] next_xa0 = next_words[`RPK_SEL_XA*STORE_W+:64];
  wire [63:0] next_ya0 = next_words[`RPK_SEL_YA*STORE_W+:64];
  wire [63:0] next_xb0 = next_words[`RPK_SEL_XB*STORE_W+:64];
  wire [63:0] next_yb0 = next_words[`RPK_SEL_YB*STORE_W+:64];
  wire [63:0] start_x0_a = pending_reg[`RPK_SEL_XA] ? next_xa0 :
                           (forward_reg ? forward_word_reg : xa_words[63:0]);
  wire [63:0] start_y0_a = pending_reg[`RPK_SEL_YA] ? next_ya0 :
                           (forward_reg ? forward_word_reg : ya_words[63:0]);
  wire [63:0] start_x0_b = pending_reg[`RPK_SEL_XB] ? next_xb0 : xb_words[63:0];
  wire [63:0] start_y0_b = pending_reg[`RPK_SEL_YB] ? next_yb0 : yb_words[63:0];
  wire [63:0] start_y0 = start_y_b_reg ? start_y0_b : start_y0_a;
  wire [63:0] start_x0 = start_x_b_reg ? start_x0_b : start_x0_a;
  wire [63:0] start_y0_w = start_w_b_reg ? start_y0_b : start_y0_a;

  rpk_mm_quot u_quot (
      .clk(clk),
      .rst_n(rst_n),
      .zeroize(zeroize),
      .w(w_reg),
      .w_quarters({w_quarter3_reg, w_quarter2_reg, w_quarter1_reg}),
      .start_valid(start_valid),
      .start_ctx(start_ctx),
      .start_y0(start_y0),
      .start_y0_w(start_y0_w),
      .start_x0(start_x0),
      .start_one(start_one),
      .row_valid(pipe_valid[1] && pipe_group[1] == 4'd0 && !pipe_last_row[1]),
      .row_ctx(pipe_ctx[1]),
      .row_first(pipe_first_row[1]),
      .t({quot_t_quarter3_reg, quot_t_quarter2_reg, quot_t_quarter1_reg, quot_t_reg}),
      .t_n1({
        quot_t_n1_quarter3_reg, quot_t_n1_quarter2_reg, quot_t_n1_quarter1_reg, quot_t_n1_reg
      }),
      .x({quot_x_quarter3_reg, quot_x_quarter2_reg, quot_x_quarter1_reg, quot_x_reg}),
      .x_y1({
        quot_x_y1_quarter3_reg, quot_x_y1_quarter2_reg, quot_x_y1_quarter1_reg, quot_x_y1_reg
      }),
      .y0(quot_y_reg[63:0]),
      .y1(quot_y_reg[127:64]),
      .n0(quot_n_reg[63:0]),
      .n1(quot_n_reg[127:64]),
      .x_next(quot_x_next_reg),
      .acc_sum0_a(sum0_a),
      .acc_carry0_a(carry0_a),
      .acc_sum1_a(sum1_a),
      .acc_carry1_a(carry1_a),
      .acc_sum0_b(sum0_b),
      .acc_carry0_b(carry0_b),
      .acc_sum1_b(sum1_b),
      .acc_carry1_b(carry1_b),
      .quot_a(quot_a),
      .quot_b(quot_b)
  );

  // column j adds its stored value, the low halves of x y_j and t n_j and
  // the high halves from column j-1, and the sum moves down one column
  wire [255:0] acc_read_sum;
  wire [11:0] acc_read_carry;
  wire [63:0] acc_read_top_sum;
  wire [2:0] acc_read_top_carry;
  wire [255:0] res_read_sum;
  wire [11:0] res_read_carry;
  wire [63:0] res_read_top_sum;
  wire [2:0] res_read_top_carry;
  reg [319:0] acc_sum_reg;
  reg [17:0] acc_carry_reg;
  reg [2:0] prev_carry_a_reg;
  reg [2:0] prev_carry_b_reg;
  reg [63:0] prev_xy_a_reg;
  reg [63:0] prev_xy_b_reg;
  reg [63:0] prev_tn_a_reg;
  reg [63:0] prev_tn_b_reg;

  wire acc_ctx = pipe_ctx[4];

  // The selects of the accumulate and resolve reads and of the previous
  // group's high halves are decoded a stage early, one-hot by context, and
  // the accumulate's are zero on a context's first row. Decoded in the cycle
  // of the add, the context, group and count reached every bit of the read
  // through a wide decode
  wire read_on = !pipe_first_row[3];
  wire top_in_range = pipe_groups[3] != 5'd0 && pipe_groups[3] < 5'd16;
  wire [3:0] top_column = top_in_range ? pipe_groups[3][3:0] : 4'd0;
  wire [15:0] group_select = 16'd1 << pipe_group[3];
  wire [15:0] top_select = 16'd1 << top_column;
  wire prev_on = pipe_group[3] != 4'd0;
  wire res_top_in_range = pipe_groups[PIPE-1] != 5'd0 && pipe_groups[PIPE-1] < 5'd16;
  wire [3:0] res_top_column = res_top_in_range ? pipe_groups[PIPE-1][3:0] : 4'd0;
  wire [15:0] res_group_select = 16'd1 << pipe_group[PIPE-1];
  wire [15:0] res_top_select = 16'd1 << res_top_column;
  reg [15:0] acc_read_a_reg;
  reg [15:0] acc_read_b_reg;
  reg [15:0] acc_top_a_reg;
  reg [15:0] acc_top_b_reg;
  reg prev_a_reg;
  reg prev_b_reg;
  reg [15:0] res_read_a_reg;
  reg [15:0] res_read_b_reg;
  reg [15:0] res_top_a_reg;
  reg [15:0] res_top_b_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      acc_read_a_reg <= 16'd1;
      acc_read_b_reg <= 16'd0;
      acc_top_a_reg  <= 16'd1;
      acc_top_b_reg  <= 16'd0;
      prev_a_reg     <= 1'b0;
      prev_b_reg     <= 1'b0;
      res_read_a_reg <= 16'd1;
      res_read_b_reg <= 16'd0;
      res_top_a_reg  <= 16'd1;
      res_top_b_reg  <= 16'd0;
    end else begin
      acc_read_a_reg <= (read_on && !pipe_ctx[3]) ? group_select : 16'd0;
      acc_read_b_reg <= (read_on && pipe_ctx[3]) ? group_select : 16'd0;
      acc_top_a_reg  <= (read_on && !pipe_ctx[3]) ? top_select : 16'd0;
      acc_top_b_reg  <= (read_on && pipe_ctx[3]) ? top_select : 16'd0;
      prev_a_reg     <= prev_on && !pipe_ctx[3];
      prev_b_reg     <= prev_on && pipe_ctx[3];
      res_read_a_reg <= pipe_ctx[PIPE-1] ? 16'd0 : res_group_select;
      res_read_b_reg <= pipe_ctx[PIPE-1] ? res_group_select : 16'd0;
      res_top_a_reg  <= pipe_ctx[PIPE-1] ? 16'd0 : res_top_select;
      res_top_b_reg  <= pipe_ctx[PIPE-1] ? res_top_select : 16'd0;
    end
  end

  wire [2:0] prev_carry = ({3{prev_a_reg}} & prev_carry_a_reg) | ({3{prev_b_reg}} & prev_carry_b_reg);
  wire [63:0] prev_xy = ({64{prev_a_reg}} & prev_xy_a_reg) | ({64{prev_b_reg}} & prev_xy_b_reg);
  wire [63:0] prev_tn = ({64{prev_a_reg}} & prev_tn_a_reg) | ({64{prev_b_reg}} & prev_tn_b_reg);
  wire [66:0] column[0:4];

  generate
    for (q = 0; q < 4; q = q + 1) begin : g_column
      wire [63:0] old_sum = acc_read_sum[64*q+:64];
      wire [ 2:0] old_carry = acc_read_carry[3*q+:3];
      wire [63:0] high_xy = (q == 0) ? prev_xy : xy_product[(q+3)%4][127:64];
      wire [63:0] high_tn = (q == 0) ? prev_tn : tn_product[(q+3)%4][127:64];
      assign column[q] = {3'd0, old_sum} + {64'd0, old_carry} +
                         {3'd0, xy_product[q][63:0]} + {3'd0, tn_product[q][63:0]} +
                         {3'd0, high_xy} + {3'd0, high_tn};
    end
  endgenerate

  assign column[4] = {3'd0, acc_read_top_sum} + {64'd0, acc_read_top_carry} +
                     {3'd0, xy_product[3][127:64]} + {3'd0, tn_product[3][127:64]};

  always @(posedge clk) begin
    if (zeroize) begin
      acc_sum_reg      <= 320'd0;
      acc_carry_reg    <= 18'd0;
      prev_carry_a_reg <= 3'd0;
      prev_carry_b_reg <= 3'd0;
      prev_xy_a_reg    <= 64'd0;
      prev_xy_b_reg    <= 64'd0;
      prev_tn_a_reg    <= 64'd0;
      prev_tn_b_reg    <= 64'd0;
    end else if (pipe_valid[4]) begin
      acc_sum_reg <= {
        column[4][63:0], column[3][63:0], column[2][63:0], column[1][63:0], column[0][63:0]
      };
      acc_carry_reg <= {
        column[4][66:64],
        column[3][66:64],
        column[2][66:64],
        column[1][66:64],
        column[0][66:64],
        prev_carry
      };
      if (acc_ctx) begin
        prev_carry_b_reg <= column[3][66:64];
        prev_xy_b_reg    <= xy_product[3][127:64];
        prev_tn_b_reg    <= tn_product[3][127:64];
      end else begin
        prev_carry_a_reg <= column[3][66:64];
        prev_xy_a_reg    <= xy_product[3][127:64];
        prev_tn_a_reg    <= tn_product[3][127:64];
      end
    end
  end

  rpk_mm_accum u_accum (
      .clk          (clk),
      .zeroize      (zeroize),
      .write_valid  (pipe_valid[5]),
      .write_ctx    (pipe_ctx[5]),
      .write_group  (pipe_group[5]),
      .write_last   (pipe_last_group[5]),
      .write_sum    (acc_sum_reg),
      .write_carry  (acc_carry_reg),
      .acc_top_a    (acc_top_a_reg),
      .acc_top_b    (acc_top_b_reg),
      .res_top_a    (res_top_a_reg),
      .res_top_b    (res_top_b_reg),
      .acc_read_a   (acc_read_a_reg),
      .acc_read_b   (acc_read_b_reg),
      .acc_sum      (acc_read_sum),
      .acc_carry    (acc_read_carry),
      .acc_top_sum  (acc_read_top_sum),
      .acc_top_carry(acc_read_top_carry),
      .res_read_a   (res_read_a_reg),
      .res_read_b   (res_read_b_reg),
      .res_sum      (res_read_sum),
      .res_carry    (res_read_carry),
      .res_top_sum  (res_read_top_sum),
      .res_top_carry(res_read_top_carry),
      .sum0_a       (sum0_a),
      .carry0_a     (carry0_a),
      .sum1_a       (sum1_a),
      .carry1_a     (carry1_a),
      .sum0_b       (sum0_b),
      .carry0_b     (carry0_b),
      .sum1_b       (sum1_b),
      .carry1_b     (carry1_b)
  );

  // resolve, subtract N and select
  wire [255:0] stream_data;
  wire [255:0] out_quad;

  rpk_mm_fin u_fin (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .chunk_valid(pipe_valid[PIPE] && pipe_last_row[PIPE]),
      .chunk_ctx  (pipe_ctx[PIPE]),
      .chunk_index(pipe_group[PIPE]),
      .chunk_last (pipe_last_group[PIPE]),
      .chunk_sum  (res_read_sum),
      .chunk_carry(res_read_carry),
      .top_sum    (res_read_top_sum),
      .top_carry  (res_read_top_carry),
      .modulus    (n_words),
      .word_mask  (word_mask_reg),
      .read0_ctx  (stream_ctx),
      .read0_quad (stream_quad),
      .read0_data (stream_data),
      .read1_ctx  (out_ctx),
      .read1_quad (out_index[5:2]),
      .read1_data (out_quad),
      .result_a   (result_a),
      .result_b   (result_b)
  );

  // result stream
  reg         res_valid_reg;
  reg         res_ctx_reg;
  reg [  3:0] res_quad_reg;
  reg [255:0] res_data_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      res_valid_reg <= 1'b0;
      res_ctx_reg   <= 1'b0;
      res_quad_reg  <= 4'd0;
      res_data_reg  <= 256'd0;
    end else begin
      res_valid_reg <= stream_valid;
      res_ctx_reg   <= stream_valid && stream_ctx;
      res_quad_reg  <= stream_valid ? stream_quad : 4'd0;
      res_data_reg  <= stream_valid ? stream_data : 256'd0;
    end
  end

  // operand memory port, with the 64-bit gearbox of MUL_OUT
  reg          mem_en_reg;
  reg          mem_we_reg;
  reg  [ 10:0] mem_addr_reg;
  reg  [ 63:0] mem_wdata_reg;
  reg  [255:0] gear_reg;

  wire         gear_load = out_index[1:0] == 2'd0;
  wire [ 63:0] out_word = gear_load ? out_quad[63:0] : gear_reg[64*out_index[1:0]+:64];

  always @(posedge clk) begin
    if (zeroize) gear_reg <= 256'd0;
    else if (out_valid && gear_load) gear_reg <= out_quad;
  end

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      mem_en_reg    <= 1'b0;
      mem_we_reg    <= 1'b0;
      mem_addr_reg  <= 11'd0;
      mem_wdata_reg <= 64'd0;
    end else begin
      mem_en_reg    <= read_valid || out_valid;
      mem_we_reg    <= out_valid;
      mem_addr_reg  <= out_valid ? out_addr : (read_valid ? read_addr : 11'd0);
      mem_wdata_reg <= out_valid ? out_word : 64'd0;
    end
  end

  // swap rails are compared as they reach the select, so the pulse comes
  // with the write-back, never after done
  reg fault_swap_reg;
  reg zeroize_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_swap_reg <= 1'b0;
      zeroize_reg    <= 1'b0;
    end else begin
      fault_swap_reg <= writeback_next && ladder && (swap_t_reg == swap_f_reg);
      zeroize_reg    <= zeroize;
    end
  end

  // the quotient is formed from its own copy of columns 0 and 1, and the low
  // word of every group 0 row is dropped. That word must be zero, so an upset
  // that reaches only the dropped word is still reported. An even N, which a
  // rejected job can bring, has no W, so its products are not checked
  reg fault_low_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) fault_low_reg <= 1'b0;
    else
      fault_low_reg <= pipe_valid[5] && (pipe_group[5] == 4'd0) && n_words[0] &&
                          (acc_sum_reg[63:0] != 64'd0);
  end

  assign mem_en       = mem_en_reg;
  assign mem_we       = mem_we_reg;
  assign mem_addr     = mem_addr_reg;
  assign mem_wdata    = mem_wdata_reg;
  assign res_valid    = res_valid_reg;
  assign res_ctx      = res_ctx_reg;
  assign res_quad     = res_quad_reg;
  assign res_data     = res_data_reg;
  assign fault_swap   = fault_swap_reg;
  assign fault_cmd    = ctrl_fault_cmd || fault_pending_reg;
  assign fault_low    = fault_low_reg;
  assign zeroize_busy = zeroize || zeroize_reg;

endmodule
