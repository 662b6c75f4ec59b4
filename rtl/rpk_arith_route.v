`include "rpk_defs.vh"

module rpk_arith_route (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    zeroize,
    input  wire                    port_issue,
    input  wire                    const_issue,
    input  wire [`RPK_CMDOP_W-1:0] issue_op,
    input  wire [    `RPK_M_W-1:0] issue_m,
    input  wire [  `RPK_SEL_W-1:0] issue_sel,
    input  wire [  `RPK_SEL_W-1:0] issue_pick,
    input  wire                    mm_done,
    input  wire                    res_valid,
    input  wire                    res_ctx,
    output wire                    port_done,
    output wire                    const_done,
    output wire                    move_valid,
    output wire [  `RPK_SEL_W-1:0] move_sel,
    output wire                    fr_valid,
    output wire                    fault_cmd
);

  localparam CYC_W = 13;
  localparam [`RPK_SEL_W-1:0] STORES = ~(1 << `RPK_MV_FR);

  // product latency of rpk_defs.vh, built from shifts and one small product
  wire [      5:0] groups;
  wire [      6:0] period;
  wire [CYC_W-1:0] t_mul;
  wire [CYC_W-1:0] t_load;
  wire [CYC_W-1:0] t_move;
  wire             product;
  wire             moving;

  assign groups = {1'b0, issue_m[6:2]} + {5'd0, issue_m[1:0] != 2'd0};
  assign period = ({groups, 1'b0} > 7'd6) ? {groups, 1'b0} : 7'd6;
  assign t_mul = {6'd0, issue_m} * {6'd0, period} + {6'd0, groups, 1'b0} + 13'd14 - {6'd0, period};
  assign t_load = {6'd0, issue_m} + 13'd4;
  assign t_move = t_mul + {6'd0, groups, 1'b0} + 13'd1;
  assign product = (issue_op == `RPK_MM_MUL) || (issue_op == `RPK_MM_LADDER) ||
                   (issue_op == `RPK_MM_MUL_OUT);
  assign moving = port_issue && product && (issue_sel != {`RPK_SEL_W{1'b0}});

  // the constant unit has at most one command outstanding, and its done is
  // told from the port's by its issue time, since port commands can overlap
  reg             const_live_reg;
  reg [CYC_W-1:0] const_left_reg;

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      const_live_reg <= 1'b0;
      const_left_reg <= {CYC_W{1'b0}};
    end else if (const_issue) begin
      const_live_reg <= 1'b1;
      const_left_reg <= ((issue_op == `RPK_MM_LOAD) ? t_load : t_mul) - 1'b1;
    end else if (const_live_reg) begin
      const_left_reg <= const_left_reg - 1'b1;
      if (const_left_reg == {CYC_W{1'b0}}) begin
        const_live_reg <= 1'b0;
      end
    end
  end

  wire const_due;

  assign const_due = const_live_reg && (const_left_reg == {CYC_W{1'b0}});

  // move of one product's result stream, at most one per multiplier at a time
  reg                   move_live_reg;
  reg                   move_hold_reg;
  reg  [     CYC_W-1:0] move_step_reg;
  reg  [     CYC_W-1:0] move_tmul_reg;
  reg  [     CYC_W-1:0] move_end_reg;
  reg  [`RPK_SEL_W-1:0] move_sel_reg;
  reg  [`RPK_SEL_W-1:0] move_pick_reg;
  reg                   move_done_reg;
  reg                   fault_cmd_reg;

  wire                  move_window;
  wire                  move_due;
  wire                  move_last;

  assign move_window = move_live_reg && (move_step_reg > move_tmul_reg);
  assign move_due = move_live_reg && move_hold_reg && (move_step_reg == move_tmul_reg);
  assign move_last = move_live_reg && (move_step_reg == move_end_reg - 1'b1);

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      move_live_reg <= 1'b0;
      move_hold_reg <= 1'b0;
      move_step_reg <= {CYC_W{1'b0}};
      move_tmul_reg <= {CYC_W{1'b0}};
      move_end_reg  <= {CYC_W{1'b0}};
      move_sel_reg  <= {`RPK_SEL_W{1'b0}};
      move_pick_reg <= {`RPK_SEL_W{1'b0}};
      move_done_reg <= 1'b0;
    end else begin
      move_done_reg <= move_last && move_hold_reg;
      if (moving && !move_live_reg) begin
        move_live_reg <= 1'b1;
        move_hold_reg <= (issue_op != `RPK_MM_MUL_OUT);
        move_step_reg <= {{(CYC_W - 1) {1'b0}}, 1'b1};
        move_tmul_reg <= t_mul;
        move_end_reg  <= t_move;
        move_sel_reg  <= issue_sel;
        move_pick_reg <= issue_pick;
      end else if (move_live_reg) begin
        move_step_reg <= move_step_reg + 1'b1;
        if (move_last) begin
          move_live_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_cmd_reg <= 1'b0;
    end else begin
      fault_cmd_reg <= moving && move_live_reg;
    end
  end

  // a store takes context B's quads where its pick bit is set, else A's
  wire [`RPK_SEL_W-1:0] ctx_mask;

  assign ctx_mask   = res_ctx ? move_pick_reg : ~move_pick_reg;
  assign move_sel   = move_sel_reg & ctx_mask & STORES;
  assign move_valid = move_window && res_valid && (move_sel != {`RPK_SEL_W{1'b0}});
  assign fr_valid   = move_window && res_valid && move_sel_reg[`RPK_MV_FR];

  assign const_done = mm_done && const_due;
  assign port_done  = (mm_done && !const_due && !move_due) || move_done_reg;
  assign fault_cmd  = fault_cmd_reg;

endmodule
