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

  localparam M_VALUES = 1 << `RPK_M_W;

  // product latency of rpk_defs.vh and the cycles to the end of its result
  // stream, read from tables by m so that no product lies on the issue path
  wire [      4:0] groups;
  wire [CYC_W-1:0] mul_table [0:M_VALUES-1];
  wire [CYC_W-1:0] move_table[0:M_VALUES-1];
  wire [CYC_W-1:0] t_mul;
  wire [CYC_W-1:0] t_load;
  wire [CYC_W-1:0] t_move;
  wire             product;
  wire             moving;

  genvar v;
  generate
    for (v = 0; v < M_VALUES; v = v + 1) begin : g_cycles
      localparam [CYC_W-1:0] MUL_CYCLES = `RPK_T_MM_MUL(v);
      localparam [CYC_W-1:0] MOVE_CYCLES = `RPK_T_MM_MUL(v) + 2 * `RPK_CEIL4(v) + 1;
      assign mul_table[v]  = MUL_CYCLES;
      assign move_table[v] = MOVE_CYCLES;
    end
  endgenerate

  assign groups = issue_m[6:2] + {4'd0, issue_m[1:0] != 2'd0};
  assign t_mul = mul_table[issue_m];
  assign t_load = {6'd0, issue_m} + 13'd4;
  assign t_move = move_table[issue_m];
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

  // two moves per multiplier in issue order. Each entry counts down to its
  // done, and its quads come in the last 2c cycles before it. Every field is
  // held with its complement, and the count's complement counts up, so an
  // upset of either rail stays visible until the entry is spent. An entry
  // holds c, the quads of each context, for its stream of 2c cycles
  localparam ENTRIES = 2;
  localparam QUAD_W = 5;

  wire [QUAD_W-1:0] t_quads;
  wire              load;
  wire [ CYC_W-1:0] t_load_done;

  assign t_quads = groups;
  assign load = port_issue && ((issue_op == `RPK_MM_LOAD) || (issue_op == `RPK_MM_LOADW));
  assign t_load_done = (issue_op == `RPK_MM_LOADW) ? `RPK_T_MM_LOADW : t_load;

  reg                   move_done_reg;
  reg                   fault_cmd_reg;
  reg                   fault_split_reg;

  wire [   ENTRIES-1:0] live;
  wire [   ENTRIES-1:0] hold;
  wire [   ENTRIES-1:0] window;
  wire [   ENTRIES-1:0] held_done;
  wire [   ENTRIES-1:0] last;
  wire [   ENTRIES-1:0] stream_clash;
  wire [   ENTRIES-1:0] load_clash;
  wire [   ENTRIES-1:0] split;
  wire [`RPK_SEL_W-1:0] entry_sel       [0:ENTRIES-1];
  wire [`RPK_SEL_W-1:0] entry_pick      [0:ENTRIES-1];

  wire                  refuse_move;
  wire                  enqueue;
  wire                  slot;

  // the first free entry takes a move, so the streams run in issue order
  // through either entry
  assign refuse_move = (&live) || (stream_clash != {ENTRIES{1'b0}});
  assign enqueue = moving && !refuse_move;
  assign slot = live[0];

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      reg                   live_reg;
      reg                   live_n_reg;
      reg                   hold_reg;
      reg                   hold_n_reg;
      reg  [     CYC_W-1:0] left_reg;
      reg  [     CYC_W-1:0] left_n_reg;
      reg  [    QUAD_W-1:0] quads_reg;
      reg  [    QUAD_W-1:0] quads_n_reg;
      reg  [`RPK_SEL_W-1:0] sel_reg;
      reg  [`RPK_SEL_W-1:0] sel_n_reg;
      reg  [`RPK_SEL_W-1:0] pick_reg;
      reg  [`RPK_SEL_W-1:0] pick_n_reg;

      wire [     CYC_W-1:0] beats = {{(CYC_W - QUAD_W - 1) {1'b0}}, quads_reg, 1'b0};
      wire                  take = enqueue && (slot == e);

      always @(posedge clk) begin
        if (!rst_n || zeroize) begin
          live_reg    <= 1'b0;
          live_n_reg  <= 1'b1;
          hold_reg    <= 1'b0;
          hold_n_reg  <= 1'b1;
          left_reg    <= {CYC_W{1'b0}};
          left_n_reg  <= {CYC_W{1'b1}};
          quads_reg   <= {QUAD_W{1'b0}};
          quads_n_reg <= {QUAD_W{1'b1}};
          sel_reg     <= {`RPK_SEL_W{1'b0}};
          sel_n_reg   <= {`RPK_SEL_W{1'b1}};
          pick_reg    <= {`RPK_SEL_W{1'b0}};
          pick_n_reg  <= {`RPK_SEL_W{1'b1}};
        end else if (take) begin
          live_reg    <= 1'b1;
          live_n_reg  <= 1'b0;
          hold_reg    <= (issue_op != `RPK_MM_MUL_OUT);
          hold_n_reg  <= (issue_op == `RPK_MM_MUL_OUT);
          left_reg    <= t_move - 1'b1;
          left_n_reg  <= ~(t_move - 1'b1);
          quads_reg   <= t_quads;
          quads_n_reg <= ~t_quads;
          sel_reg     <= issue_sel;
          sel_n_reg   <= ~issue_sel;
          pick_reg    <= issue_pick;
          pick_n_reg  <= ~issue_pick;
        end else if (live_reg) begin
          left_reg   <= left_reg - 1'b1;
          left_n_reg <= left_n_reg + 1'b1;
          if (last[e]) begin
            live_reg   <= 1'b0;
            live_n_reg <= 1'b1;
          end
        end
      end

      assign live[e] = live_reg;
      assign hold[e] = live_reg && hold_reg;
      assign entry_sel[e] = sel_reg;
      assign entry_pick[e] = pick_reg;
      assign window[e] = live_reg && (left_reg != {CYC_W{1'b0}}) && (left_reg <= beats);
      assign held_done[e] = hold[e] && (left_reg == beats + 1'b1);
      assign last[e] = live_reg && (left_reg == {{(CYC_W - 1) {1'b0}}, 1'b1});
      // a new stream begins after this entry's done
      assign stream_clash[e] = live_reg && (t_mul < left_reg);
      // no load done within two cycles of this entry's done
      assign load_clash[e] = hold[e] && (t_load_done + 13'd2 >= left_reg) && (left_reg + 13'd2 >= t_load_done);
      assign split[e] = (live_reg != ~live_n_reg) || (hold_reg != ~hold_n_reg) ||
                        (left_reg != ~left_n_reg) || (quads_reg != ~quads_n_reg) ||
                        (sel_reg != ~sel_n_reg) || (pick_reg != ~pick_n_reg);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      move_done_reg   <= 1'b0;
      fault_split_reg <= 1'b0;
    end else begin
      move_done_reg   <= (last & hold) != {ENTRIES{1'b0}};
      fault_split_reg <= split != {ENTRIES{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_cmd_reg <= 1'b0;
    end else begin
      fault_cmd_reg <= (moving && refuse_move) || (load && (load_clash != {ENTRIES{1'b0}}));
    end
  end

  // the entry in its window names the stores, and a store takes context B's
  // quads where its pick bit is set, else A's
  integer k;
  reg [`RPK_SEL_W-1:0] window_sel;
  reg [`RPK_SEL_W-1:0] window_pick;

  always @(*) begin
    window_sel  = {`RPK_SEL_W{1'b0}};
    window_pick = {`RPK_SEL_W{1'b0}};
    for (k = 0; k < ENTRIES; k = k + 1) begin
      window_sel  = window_sel | ({`RPK_SEL_W{window[k]}} & entry_sel[k]);
      window_pick = window_pick | ({`RPK_SEL_W{window[k]}} & entry_pick[k]);
    end
  end

  wire [`RPK_SEL_W-1:0] ctx_mask;
  wire                  move_window;
  wire                  move_due;

  assign move_window = window != {ENTRIES{1'b0}};
  assign move_due    = held_done != {ENTRIES{1'b0}};
  assign ctx_mask    = res_ctx ? window_pick : ~window_pick;
  assign move_sel    = window_sel & ctx_mask & STORES;
  assign move_valid  = move_window && res_valid && (move_sel != {`RPK_SEL_W{1'b0}});
  assign fr_valid    = move_window && res_valid && window_sel[`RPK_MV_FR];

  assign const_done  = mm_done && const_due;
  assign port_done   = (mm_done && !const_due && !move_due) || move_done_reg;
  assign fault_cmd   = fault_cmd_reg || fault_split_reg;

endmodule
