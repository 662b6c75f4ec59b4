`include "rpk_defs.vh"

module rpk_addsub_lane #(
    parameter ENTROPY = 0
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    cmd_valid,
    input  wire [`RPK_CMDOP_W-1:0] cmd_op,
    input  wire [    `RPK_M_W-1:0] cmd_m,
    input  wire [ `RPK_OPM_AW-1:0] cmd_a,
    input  wire [ `RPK_OPM_AW-1:0] cmd_b,
    input  wire [ `RPK_OPM_AW-1:0] cmd_n,
    input  wire [ `RPK_OPM_AW-1:0] cmd_d,
    input  wire                    cmd_swap_t,
    input  wire                    cmd_swap_f,
    input  wire                    cmd_imm,
    output wire                    done,
    output wire [`RPK_LFLAG_W-1:0] rsp_flags,
    output wire [ `RPK_WORD_W-1:0] rsp_w0,
    output wire [ `RPK_WORD_W-1:0] rsp_wtop,
    output wire                    mem_en,
    output wire                    mem_we,
    output wire [ `RPK_OPM_AW-1:0] mem_addr,
    output wire [ `RPK_WORD_W-1:0] mem_wdata,
    input  wire [ `RPK_WORD_W-1:0] mem_rdata,
    input  wire                    ent_valid,
    input  wire [ `RPK_WORD_W-1:0] ent_data,
    output wire                    ent_pop,
    output wire                    fault_swap,
    output wire                    fault_cmd,
    input  wire                    zeroize
);

  localparam WORD_W = `RPK_WORD_W;
  localparam AW = `RPK_OPM_AW;
  localparam IDX_W = 6;
  localparam STEP_W = 9;
  localparam BUF_DEPTH = `RPK_MAX_M;

  localparam [1:0] KIND_A = 2'd0;
  localparam [1:0] KIND_B = 2'd1;
  localparam [1:0] KIND_N = 2'd2;

  // read and write pass offsets from the issue cycle
  localparam [STEP_W-1:0] WRITE_GAP = 9'd5;
  localparam [STEP_W-1:0] FINISH_GAP = 9'd5;

  // vectors read per word, and whether d is written
  function [1:0] reads_per_word;
    input [`RPK_CMDOP_W-1:0] op;
    begin
      case (op)
        `RPK_LANE_MODADD, `RPK_LANE_MODSUB: reads_per_word = 2'd3;
        `RPK_LANE_ADD, `RPK_LANE_SUB, `RPK_LANE_CMP, `RPK_LANE_SEL, `RPK_LANE_DBL:
        reads_per_word = 2'd2;
        `RPK_LANE_COPY, `RPK_LANE_PROBE: reads_per_word = 2'd1;
        default: reads_per_word = 2'd0;
      endcase
    end
  endfunction

  function writes_d;
    input [`RPK_CMDOP_W-1:0] op;
    begin
      writes_d = (op != `RPK_LANE_CMP) && (op != `RPK_LANE_PROBE);
    end
  endfunction

  // command state
  reg                     busy_reg;
  reg  [`RPK_CMDOP_W-1:0] op_reg;
  reg  [    `RPK_M_W-1:0] m_reg;
  reg  [          AW-1:0] a_reg;
  reg  [          AW-1:0] b_reg;
  reg  [          AW-1:0] n_reg;
  reg  [          AW-1:0] d_reg;
  reg                     swap_t_reg;
  reg                     swap_f_reg;
  reg                     imm_reg;
  reg  [      STEP_W-1:0] step_reg;
  reg  [      STEP_W-1:0] read_end_reg;
  reg  [      STEP_W-1:0] write_end_reg;
  reg  [      STEP_W-1:0] finish_reg;
  reg                     done_reg;
  reg                     fault_cmd_reg;
  reg                     fault_swap_reg;

  // read sequencing
  reg  [             1:0] read_slot_reg;
  reg  [       IDX_W-1:0] read_word_reg;
  reg  [       IDX_W-1:0] write_word_reg;

  // memory port registers
  reg                     port_en_reg;
  reg                     port_we_reg;
  reg  [          AW-1:0] port_addr_reg;
  reg  [      WORD_W-1:0] port_wdata_reg;

  // read tags, aligned with the port and then with the returning data
  reg  [             2:0] tag_valid_reg;
  reg  [             1:0] tag_kind_reg   [          0:2];
  reg  [       IDX_W-1:0] tag_word_reg   [          0:2];
  reg                     data_valid_reg;
  reg  [             1:0] data_kind_reg;
  reg  [       IDX_W-1:0] data_word_reg;
  reg  [      WORD_W-1:0] data_reg;

  // word datapath
  reg  [      WORD_W-1:0] a_word_reg;
  reg  [      WORD_W-1:0] s_word_reg;
  reg                     s_carry_reg;
  reg                     t_carry_reg;
  reg                     diff_nz_reg;
  reg                     rest_nz_reg;
  reg  [      WORD_W-1:0] w0_reg;
  reg  [      WORD_W-1:0] wtop_reg;
  reg  [      WORD_W-1:0] s_buf          [0:BUF_DEPTH-1];
  reg  [      WORD_W-1:0] t_buf          [0:BUF_DEPTH-1];

  // response
  reg  [`RPK_LFLAG_W-1:0] flags_reg;
  reg  [      WORD_W-1:0] rsp_w0_reg;
  reg  [      WORD_W-1:0] rsp_wtop_reg;

  // command decode
  wire                    busy;
  wire                    op_legal;
  wire                    m_legal;
  wire                    accept;
  wire [             1:0] issue_k;
  wire [      STEP_W-1:0] issue_m;
  wire [      STEP_W-1:0] issue_reads;
  wire [      STEP_W-1:0] issue_writes;

  // done holds busy for its own cycle, so the unit accepts from the next one
  assign busy = busy_reg || done_reg;
  assign op_legal = (cmd_op <= `RPK_LANE_CONST) || ((ENTROPY != 0) && (cmd_op == `RPK_LANE_ENT));
  assign m_legal = (cmd_m != {`RPK_M_W{1'b0}}) && (cmd_m <= `RPK_MAX_M);
  assign accept = cmd_valid && !busy && op_legal && m_legal && !zeroize;
  assign issue_k = reads_per_word(cmd_op);
  assign issue_m = {{(STEP_W - `RPK_M_W) {1'b0}}, cmd_m};
  assign issue_reads = (issue_k[0] ? issue_m : {STEP_W{1'b0}}) +
                       (issue_k[1] ? {issue_m[STEP_W-2:0], 1'b0} : {STEP_W{1'b0}});
  assign issue_writes = writes_d(cmd_op) ? issue_m : {STEP_W{1'b0}};

  // op classes
  wire op_sub;
  wire op_mod_add;
  wire op_mod_sub;
  wire op_dbl;
  wire op_sel;
  wire op_copy;
  wire op_probe;
  wire op_const;
  wire op_cmp;
  wire op_ent;

  assign op_sub = (op_reg == `RPK_LANE_SUB) || (op_reg == `RPK_LANE_MODSUB) ||
                  (op_reg == `RPK_LANE_CMP);
  assign op_mod_add = (op_reg == `RPK_LANE_MODADD) || (op_reg == `RPK_LANE_DBL);
  assign op_mod_sub = (op_reg == `RPK_LANE_MODSUB);
  assign op_dbl = (op_reg == `RPK_LANE_DBL);
  assign op_sel = (op_reg == `RPK_LANE_SEL);
  assign op_copy = (op_reg == `RPK_LANE_COPY);
  assign op_probe = (op_reg == `RPK_LANE_PROBE);
  assign op_const = (op_reg == `RPK_LANE_CONST);
  assign op_cmp = (op_reg == `RPK_LANE_CMP);
  assign op_ent = (ENTROPY != 0) && (op_reg == `RPK_LANE_ENT);

  // pass windows
  wire                reading;
  wire                writing;
  wire                finishing;
  wire [  STEP_W-1:0] write_start;
  wire [         1:0] op_k;
  wire [         1:0] read_kind;
  wire                read_slot_last;
  wire [      AW-1:0] read_base;
  wire [      AW-1:0] read_index;
  wire [      AW-1:0] write_index;
  wire [`RPK_M_W-1:0] last_word;

  assign op_k = reads_per_word(op_reg);
  assign write_start = read_end_reg + WRITE_GAP;
  assign reading = busy_reg && (step_reg <= read_end_reg);
  assign writing = busy_reg && (step_reg >= write_start) && (step_reg <= write_end_reg);
  assign finishing = busy_reg && (step_reg == finish_reg);
  assign last_word = m_reg - 1'b1;

  assign read_kind = (read_slot_reg == 2'd0) ? KIND_A :
                     (read_slot_reg == 2'd2) ? KIND_N :
                     op_dbl ? KIND_N : KIND_B;
  assign read_slot_last = (read_slot_reg == op_k - 1'b1);
  assign read_base = (read_kind == KIND_A) ? a_reg : (read_kind == KIND_B) ? b_reg : n_reg;
  assign read_index = {{(AW - IDX_W) {1'b0}}, read_word_reg};
  assign write_index = {{(AW - IDX_W) {1'b0}}, write_word_reg};

  // selection between the two candidates, never a branch
  wire              use_t;
  wire [WORD_W-1:0] use_t_mask;
  wire [WORD_W-1:0] write_word;
  wire [WORD_W-1:0] const_word;
  wire [WORD_W-1:0] ent_word;

  assign use_t = (op_mod_add && (s_carry_reg || t_carry_reg)) || (op_mod_sub && !s_carry_reg);
  assign use_t_mask = {WORD_W{use_t}};
  assign const_word = {{(WORD_W - 1) {1'b0}}, imm_reg && (write_word_reg == {IDX_W{1'b0}})};
  // an entropy word that is not there is written as zero and not popped
  assign ent_pop = writing && op_ent && ent_valid;
  assign ent_word = ent_data & {WORD_W{ent_pop}};
  assign write_word = op_const ? const_word :
                      op_ent ? ent_word :
                      (s_buf[write_word_reg] & ~use_t_mask) | (t_buf[write_word_reg] & use_t_mask);

  // control
  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      busy_reg <= 1'b0;
      op_reg <= {`RPK_CMDOP_W{1'b0}};
      m_reg <= {`RPK_M_W{1'b0}};
      a_reg <= {AW{1'b0}};
      b_reg <= {AW{1'b0}};
      n_reg <= {AW{1'b0}};
      d_reg <= {AW{1'b0}};
      swap_t_reg <= 1'b0;
      swap_f_reg <= 1'b1;
      imm_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
      read_end_reg <= {STEP_W{1'b0}};
      write_end_reg <= {STEP_W{1'b0}};
      finish_reg <= {STEP_W{1'b0}};
      done_reg <= 1'b0;
      read_slot_reg <= 2'd0;
      read_word_reg <= {IDX_W{1'b0}};
      write_word_reg <= {IDX_W{1'b0}};
      port_en_reg <= 1'b0;
      port_we_reg <= 1'b0;
      port_addr_reg <= {AW{1'b0}};
      tag_valid_reg <= 3'b000;
      data_valid_reg <= 1'b0;
    end else begin
      done_reg <= finishing;

      if (accept) begin
        busy_reg <= 1'b1;
        op_reg <= cmd_op;
        m_reg <= cmd_m;
        a_reg <= cmd_a;
        b_reg <= cmd_b;
        n_reg <= cmd_n;
        d_reg <= cmd_d;
        swap_t_reg <= cmd_swap_t;
        swap_f_reg <= cmd_swap_f;
        imm_reg <= cmd_imm;
        step_reg <= {{(STEP_W - 1) {1'b0}}, 1'b1};
        read_end_reg <= issue_reads;
        write_end_reg <= issue_reads + issue_writes + WRITE_GAP - 1'b1;
        finish_reg <= issue_reads + issue_writes + FINISH_GAP;
        read_slot_reg <= 2'd0;
        read_word_reg <= {IDX_W{1'b0}};
        write_word_reg <= {IDX_W{1'b0}};
      end else if (busy_reg) begin
        step_reg <= step_reg + 1'b1;
        if (finishing) begin
          busy_reg <= 1'b0;
        end
        if (reading) begin
          read_slot_reg <= read_slot_last ? 2'd0 : read_slot_reg + 1'b1;
          if (read_slot_last) begin
            read_word_reg <= read_word_reg + 1'b1;
          end
        end
        if (writing) begin
          write_word_reg <= write_word_reg + 1'b1;
        end
      end

      // port and read tags
      port_en_reg <= reading || writing;
      port_we_reg <= writing;
      port_addr_reg <= reading ? read_base + read_index : writing ? d_reg + write_index : {AW{1'b0}};
      tag_valid_reg <= {tag_valid_reg[1:0], reading};
      data_valid_reg <= tag_valid_reg[2];
    end
  end


  always @(posedge clk) begin
    if (!rst_n) begin
      fault_cmd_reg  <= 1'b0;
      fault_swap_reg <= 1'b0;
    end else begin
      fault_cmd_reg <= cmd_valid && (busy || !op_legal || !m_legal);
      fault_swap_reg <= (cmd_valid && (cmd_op == `RPK_LANE_SEL) && (cmd_swap_t == cmd_swap_f)) ||
                        (busy_reg && op_sel && (swap_t_reg == swap_f_reg));
    end
  end

  `include "rpk_block_sum.vh"

  // datapath
  wire              data_a;
  wire              data_b;
  wire              data_n;
  wire [WORD_W-1:0] s_x;
  wire [WORD_W-1:0] s_y;
  wire [  WORD_W:0] s_sum;
  wire [WORD_W-1:0] t_y;
  wire [  WORD_W:0] t_sum;
  wire              s_step;
  wire              s_write;
  wire [WORD_W-1:0] s_write_data;
  wire [WORD_W-1:0] sel_word;

  assign data_a = data_valid_reg && (data_kind_reg == KIND_A);
  assign data_b = data_valid_reg && (data_kind_reg == KIND_B);
  assign data_n = data_valid_reg && (data_kind_reg == KIND_N);

  assign s_x = data_a ? data_reg : a_word_reg;
  assign s_y = data_reg ^ {WORD_W{op_sub}};
  assign s_sum = block_sum(s_x, s_y, s_carry_reg);
  assign t_y = data_reg ^ {WORD_W{!op_mod_sub}};
  assign t_sum = block_sum(s_word_reg, t_y, t_carry_reg);

  assign s_step = (data_a && op_dbl) || (data_b && !op_sel);
  assign s_write = (data_a && (op_dbl || op_copy)) || (data_b && !op_cmp);
  assign sel_word = (a_word_reg & {WORD_W{swap_f_reg}}) | (data_reg & {WORD_W{swap_t_reg}});
  assign s_write_data = op_copy ? data_reg : op_sel ? sel_word : s_sum[WORD_W-1:0];

  integer i;

  always @(posedge clk) begin
    if (zeroize) begin
      for (i = 0; i < 3; i = i + 1) begin
        tag_kind_reg[i] <= 2'd0;
        tag_word_reg[i] <= {IDX_W{1'b0}};
      end
      data_kind_reg <= 2'd0;
      data_word_reg <= {IDX_W{1'b0}};
      data_reg <= {WORD_W{1'b0}};
      port_wdata_reg <= {WORD_W{1'b0}};
      a_word_reg <= {WORD_W{1'b0}};
      s_word_reg <= {WORD_W{1'b0}};
      s_carry_reg <= 1'b0;
      t_carry_reg <= 1'b0;
      diff_nz_reg <= 1'b0;
      rest_nz_reg <= 1'b0;
      w0_reg <= {WORD_W{1'b0}};
      wtop_reg <= {WORD_W{1'b0}};
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        s_buf[i] <= {WORD_W{1'b0}};
        t_buf[i] <= {WORD_W{1'b0}};
      end
    end else begin
      tag_kind_reg[0] <= read_kind;
      tag_word_reg[0] <= read_word_reg;
      for (i = 1; i < 3; i = i + 1) begin
        tag_kind_reg[i] <= tag_kind_reg[i-1];
        tag_word_reg[i] <= tag_word_reg[i-1];
      end
      data_kind_reg <= tag_kind_reg[2];
      data_word_reg <= tag_word_reg[2];
      data_reg <= mem_rdata;
      port_wdata_reg <= writing ? write_word : {WORD_W{1'b0}};

      if (accept) begin
        s_carry_reg <= (cmd_op == `RPK_LANE_SUB) || (cmd_op == `RPK_LANE_MODSUB) ||
                       (cmd_op == `RPK_LANE_CMP);
        t_carry_reg <= (cmd_op != `RPK_LANE_MODSUB);
        diff_nz_reg <= 1'b0;
        rest_nz_reg <= 1'b0;
        w0_reg <= {WORD_W{1'b0}};
        wtop_reg <= {WORD_W{1'b0}};
      end else begin
        if (data_a) begin
          a_word_reg <= data_reg;
        end
        if (s_step) begin
          s_word_reg  <= s_sum[WORD_W-1:0];
          s_carry_reg <= s_sum[WORD_W];
          diff_nz_reg <= diff_nz_reg || (s_sum[WORD_W-1:0] != {WORD_W{1'b0}});
        end
        if (s_write) begin
          s_buf[data_word_reg] <= s_write_data;
        end
        if (data_n) begin
          t_buf[data_word_reg] <= t_sum[WORD_W-1:0];
          t_carry_reg <= t_sum[WORD_W];
        end
        if (data_a && op_probe) begin
          if (data_word_reg == {IDX_W{1'b0}}) begin
            w0_reg <= data_reg;
          end else begin
            rest_nz_reg <= rest_nz_reg || (data_reg != {WORD_W{1'b0}});
          end
          if ({1'b0, data_word_reg} == last_word) begin
            wtop_reg <= data_reg;
          end
        end
      end
    end
  end

  // response, held until the next external done
  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      flags_reg <= {`RPK_LFLAG_W{1'b0}};
      rsp_w0_reg <= {WORD_W{1'b0}};
      rsp_wtop_reg <= {WORD_W{1'b0}};
    end else if (finishing) begin
      flags_reg[`RPK_LFLAG_LT] <= op_cmp && !s_carry_reg;
      flags_reg[`RPK_LFLAG_EQ] <= op_cmp && !diff_nz_reg;
      flags_reg[`RPK_LFLAG_CARRY] <= ((op_reg == `RPK_LANE_ADD) && s_carry_reg) ||
                                     ((op_reg == `RPK_LANE_SUB) && !s_carry_reg);
      flags_reg[`RPK_LFLAG_REST_NZ] <= op_probe && rest_nz_reg;
      rsp_w0_reg <= op_probe ? w0_reg : {WORD_W{1'b0}};
      rsp_wtop_reg <= op_probe ? wtop_reg : {WORD_W{1'b0}};
    end
  end

  assign done = done_reg;
  assign rsp_flags = flags_reg;
  assign rsp_w0 = rsp_w0_reg;
  assign rsp_wtop = rsp_wtop_reg;
  assign mem_en = port_en_reg;
  assign mem_we = port_we_reg;
  assign mem_addr = port_addr_reg;
  assign mem_wdata = port_wdata_reg;
  assign fault_swap = fault_swap_reg;
  assign fault_cmd = fault_cmd_reg;

endmodule
