`include "rpk_defs.vh"

module rpk_const (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    cmd_valid,
    input  wire [`RPK_CMDOP_W-1:0] cmd_op,
    input  wire [    `RPK_M_W-1:0] cmd_m,
    input  wire [ `RPK_OPM_AW-1:0] cmd_a,
    input  wire [ `RPK_OPM_AW-1:0] cmd_b,
    input  wire [ `RPK_OPM_AW-1:0] cmd_n,
    input  wire [ `RPK_OPM_AW-1:0] cmd_d,
    input  wire                    cmd_mm,
    output wire                    done,
    output wire                    mem_en,
    output wire                    mem_we,
    output wire [ `RPK_OPM_AW-1:0] mem_addr,
    output wire [ `RPK_WORD_W-1:0] mem_wdata,
    input  wire [ `RPK_WORD_W-1:0] mem_rdata,
    output wire                    mmc_valid,
    output wire                    mmc_mm,
    output wire [`RPK_CMDOP_W-1:0] mmc_op,
    output wire [    `RPK_M_W-1:0] mmc_m,
    output wire [ `RPK_OPM_AW-1:0] mmc_a,
    output wire [  `RPK_SEL_W-1:0] mmc_sel,
    output wire [             1:0] mmc_yone,
    input  wire                    mmc_done,
    output wire                    fault_cmd,
    input  wire                    zeroize
);

  localparam WORD_W = `RPK_WORD_W;
  localparam AW = `RPK_OPM_AW;
  localparam IDX_W = 6;
  localparam STEP_W = 10;
  localparam BUF_DEPTH = `RPK_MAX_M;
  localparam SHIFT_W = 6;

  localparam [1:0] KIND_WORD = 2'd0;
  localparam [1:0] KIND_A = 2'd1;
  localparam [1:0] KIND_B = 2'd2;
  localparam [1:0] KIND_N = 2'd3;

  localparam [3:0] PHASE_IDLE = 4'd0;
  localparam [3:0] PHASE_STEP = 4'd1;
  localparam [3:0] PHASE_PREP = 4'd2;
  localparam [3:0] PHASE_DBL = 4'd3;
  localparam [3:0] PHASE_WRITE = 4'd4;
  localparam [3:0] PHASE_FINISH = 4'd5;
  localparam [3:0] PHASE_LOAD = 4'd6;
  localparam [3:0] PHASE_MUL = 4'd7;
  localparam [3:0] PHASE_ZLOAD = 4'd8;
  localparam [3:0] PHASE_LAST = 4'd9;
  localparam [3:0] PHASE_ZPASS = 4'd10;

  localparam [3:0] NEWTON_PRODUCTS = 4'd8;
  localparam [2:0] SQUARINGS = `RPK_R2_SQUARINGS;
  localparam [6:0] RMODN_PASSES = 7'd64;
  localparam [`RPK_M_W-1:0] R2_MIN_M = 7'd4;
  localparam [`RPK_SEL_W-1:0] LOAD_SEL = (5'd1 << `RPK_SEL_XA) | (5'd1 << `RPK_SEL_YA) |
                                         (5'd1 << `RPK_SEL_XB) | (5'd1 << `RPK_SEL_YB);
  localparam [`RPK_SEL_W-1:0] ZLOAD_SEL = (5'd1 << `RPK_SEL_YA) | (5'd1 << `RPK_SEL_YB);
  localparam [STEP_W-1:0] W_FINISH = `RPK_T_CONST_W - 1;

  // command state
  reg  [             3:0] phase_reg;
  reg  [`RPK_CMDOP_W-1:0] op_reg;
  reg  [    `RPK_M_W-1:0] m_reg;
  reg  [          AW-1:0] a_reg;
  reg  [          AW-1:0] b_reg;
  reg  [          AW-1:0] n_reg;
  reg  [          AW-1:0] d_reg;
  reg                     mm_reg;
  reg  [      STEP_W-1:0] step_reg;
  reg  [      STEP_W-1:0] read_end_reg;
  reg  [      STEP_W-1:0] write_start_reg;
  reg  [      STEP_W-1:0] write_end_reg;
  reg  [      STEP_W-1:0] finish_reg;
  reg  [             2:0] mul_count_reg;
  reg                     done_reg;
  reg                     fault_cmd_reg;

  // passes over the word buffers
  reg  [       IDX_W-1:0] word_reg;
  reg  [             6:0] pass_reg;
  reg  [             6:0] pass_end_reg;
  reg                     zwrite_reg;
  reg  [       IDX_W-1:0] zword_reg;

  // multiplier commands
  reg                     mmc_valid_reg;
  reg  [`RPK_CMDOP_W-1:0] mmc_op_reg;
  reg  [  `RPK_SEL_W-1:0] mmc_sel_reg;

  // read sequencing
  reg  [             1:0] read_kind_reg;
  reg  [       IDX_W-1:0] read_word_reg;
  reg  [         IDX_W:0] write_word_reg;
  reg  [       IDX_W-1:0] mac_word_reg;

  // memory port registers
  reg                     port_en_reg;
  reg                     port_we_reg;
  reg  [          AW-1:0] port_addr_reg;
  reg  [      WORD_W-1:0] port_wdata_reg;

  // read tags
  reg  [             2:0] tag_valid_reg;
  reg  [             1:0] tag_kind_reg     [          0:2];
  reg  [       IDX_W-1:0] tag_word_reg     [          0:2];
  reg                     data_valid_reg;
  reg  [             1:0] data_kind_reg;
  reg  [       IDX_W-1:0] data_word_reg;
  reg  [      WORD_W-1:0] data_reg;

  // word datapath
  reg  [      WORD_W-1:0] x_buf            [0:BUF_DEPTH-1];
  reg  [      WORD_W-1:0] t_buf            [0:BUF_DEPTH-1];
  reg  [      WORD_W-1:0] n_buf            [0:BUF_DEPTH-1];
  reg                     carry_reg;
  reg                     shift_in_reg;
  reg                     use_t_reg;
  reg  [      WORD_W-1:0] prev_reg;
  reg  [     SHIFT_W-1:0] shift_reg;
  reg  [      WORD_W-1:0] a_word_reg;
  reg  [      WORD_W-1:0] y_word_reg;
  reg  [      WORD_W-1:0] n0_reg;
  reg  [      WORD_W-1:0] x_reg;
  reg  [             3:0] newton_count_reg;

  wire                    busy;
  wire                    op_legal;
  wire                    m_legal;
  wire                    accept;
  wire [      STEP_W-1:0] issue_m;
  wire [      STEP_W-1:0] issue_m2;
  wire [      STEP_W-1:0] issue_m3;
  wire                    issue_dbl;
  wire                    issue_mac;

  assign busy = (phase_reg != PHASE_IDLE) || done_reg;
  assign op_legal = (cmd_op <= `RPK_CONST_R2PREP);
  assign m_legal = (cmd_op == `RPK_CONST_W) ||
                   ((cmd_m != {`RPK_M_W{1'b0}}) && (cmd_m <= `RPK_MAX_M) &&
                    ((cmd_op != `RPK_CONST_R2) || (cmd_m >= R2_MIN_M)));
  assign accept = cmd_valid && !busy && op_legal && m_legal && !zeroize;
  assign issue_m = {{(STEP_W - `RPK_M_W) {1'b0}}, cmd_m};
  assign issue_m2 = {issue_m[STEP_W-2:0], 1'b0};
  assign issue_m3 = issue_m + issue_m2;
  assign issue_dbl = (cmd_op == `RPK_CONST_RMODN) || (cmd_op == `RPK_CONST_R2) ||
                     (cmd_op == `RPK_CONST_R2PREP);
  assign issue_mac = (cmd_op == `RPK_CONST_WMAC);

  wire op_w;
  wire op_r2;
  wire op_prep;
  wire op_norm;
  wire op_mac;

  assign op_w = (op_reg == `RPK_CONST_W);
  assign op_r2 = (op_reg == `RPK_CONST_R2);
  assign op_prep = (op_reg == `RPK_CONST_R2PREP);
  assign op_norm = op_r2 || op_prep;
  assign op_mac = (op_reg == `RPK_CONST_WMAC);

  wire             stepping;
  wire             reading;
  wire             writing;
  wire             finishing;
  wire [IDX_W-1:0] last_word;
  wire             word_last;
  wire             pass_last;
  wire [   AW-1:0] read_addr;
  wire [   AW-1:0] read_index;
  wire [   AW-1:0] write_index;

  assign stepping = (phase_reg == PHASE_STEP);
  assign reading = stepping && (step_reg <= read_end_reg);
  assign writing = stepping && (step_reg >= write_start_reg) && (step_reg <= write_end_reg);
  assign finishing = stepping && (step_reg == finish_reg);
  assign last_word = m_reg[IDX_W-1:0] - 1'b1;
  assign word_last = (word_reg == last_word);
  assign pass_last = (pass_reg == pass_end_reg);
  assign read_index = {{(AW - IDX_W) {1'b0}}, read_word_reg};
  assign write_index = {{(AW - IDX_W - 1) {1'b0}}, write_word_reg};
  assign read_addr = (read_kind_reg == KIND_WORD) ? (op_w ? a_reg : n_reg) :
                     (read_kind_reg == KIND_B) ? b_reg + read_index : a_reg + read_index;

  // word datapath signals
  wire              data_word;
  wire              data_a;
  wire              data_b;
  wire              data_n;
  wire              data_first;
  wire              data_last;
  wire [WORD_W-1:0] seed;
  wire              mac_valid;
  wire              mac_out_valid;
  wire [WORD_W-1:0] mac_out_word;
  wire [WORD_W-1:0] mac_out_carry;
  wire              newton_valid;
  wire              newton_last;
  reg  [WORD_W-1:0] mul_x;
  reg  [WORD_W-1:0] mul_y;
  wire [WORD_W-1:0] two_minus;
  wire [WORD_W-1:0] result_word;

  assign data_word = data_valid_reg && (data_kind_reg == KIND_WORD);
  assign data_a = data_valid_reg && (data_kind_reg == KIND_A);
  assign data_b = data_valid_reg && (data_kind_reg == KIND_B);
  assign data_n = data_valid_reg && (data_kind_reg == KIND_N);
  assign data_first = (data_word_reg == {IDX_W{1'b0}});
  assign data_last = (data_word_reg == last_word);

  // Newton seed (3 n0) xor 2 is exact to five bits, and four steps take any seed with
  // those five bits past 64, so only they are formed
  assign seed = {{(WORD_W - 5) {1'b0}}, (data_reg[4:0] + {data_reg[3:0], 1'b0}) ^ 5'b00010};
  assign newton_valid = op_w && mac_out_valid;
  assign newton_last = (newton_count_reg == NEWTON_PRODUCTS - 1'b1);
  assign two_minus = {{(WORD_W - 2) {1'b0}}, 2'b10} - mac_out_word;
  assign mac_valid = (op_w && (data_word || (newton_valid && !newton_last))) || (op_mac && data_b);
  assign result_word = {WORD_W{1'b0}} - mac_out_word;

  always @(*) begin
    if (op_mac) begin
      mul_x = a_word_reg;
      mul_y = y_word_reg;
    end else if (data_word) begin
      mul_x = data_reg;
      mul_y = seed;
    end else if (!newton_count_reg[0]) begin
      mul_x = x_reg;
      mul_y = two_minus;
    end else begin
      mul_x = n0_reg;
      mul_y = mac_out_word;
    end
  end

  rpk_wordmac u_wordmac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mac_valid),
      .in_first (!op_mac || data_first),
      .in_x     (mul_x),
      .in_y     (mul_y),
      .in_add   (op_mac ? data_reg : {WORD_W{1'b0}}),
      .out_valid(mac_out_valid),
      .out_word (mac_out_word),
      .out_carry(mac_out_carry),
      .zeroize  (zeroize)
  );

  `include "rpk_block_sum.vh"

  // leading zeros of the top word of N
  reg [SHIFT_W-1:0] top_zeros;
  integer z;

  always @(*) begin
    top_zeros = {SHIFT_W{1'b0}};
    for (z = 0; z < WORD_W; z = z + 1) begin
      if (data_reg[z]) begin
        top_zeros = ~z[SHIFT_W-1:0];
      end
    end
  end

  // prep pass: N' = N shifted up to a full top word, and the start value
  // x = R - N' for R^2 or 2^(64(m-1)) for R mod N
  wire                phase_prep;
  wire                phase_dbl;
  wire                phase_write;
  wire                phase_zpass;
  wire [  WORD_W-1:0] n_word;
  // the low half is shifted out
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*WORD_W-1:0] n_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  WORD_W-1:0] n_shifted;
  wire [    WORD_W:0] neg_sum;
  wire                carry_in;
  wire [  WORD_W-1:0] start_word;

  assign phase_prep = (phase_reg == PHASE_PREP);
  assign phase_dbl = (phase_reg == PHASE_DBL);
  assign phase_write = (phase_reg == PHASE_WRITE);
  assign phase_zpass = (phase_reg == PHASE_ZPASS);
  assign n_word = n_buf[word_reg];
  assign n_pair = {n_word, (word_reg == {IDX_W{1'b0}}) ? {WORD_W{1'b0}} : prev_reg} << shift_reg;
  assign n_shifted = n_pair[2*WORD_W-1:WORD_W];
  assign carry_in = (word_reg == {IDX_W{1'b0}}) | carry_reg;
  assign neg_sum = block_sum(~n_shifted, {WORD_W{1'b0}}, carry_in);
  assign start_word = op_norm ? neg_sum[WORD_W-1:0] : {{(WORD_W - 1) {1'b0}}, word_last};

  // doubling pass: both 2x and 2x - N' are kept, and the next pass reads
  // whichever the last borrow chose
  wire [WORD_W-1:0] use_t_mask;
  wire [WORD_W-1:0] x_word;
  wire [WORD_W-1:0] dbl_word;
  wire [  WORD_W:0] sub_sum;
  wire              shift_out;

  assign use_t_mask = {WORD_W{use_t_reg}};
  assign x_word = (x_buf[word_reg] & ~use_t_mask) | (t_buf[word_reg] & use_t_mask);
  assign shift_out = x_word[WORD_W-1];
  assign dbl_word = {x_word[WORD_W-2:0], shift_in_reg && (word_reg != {IDX_W{1'b0}})};
  assign sub_sum = block_sum(dbl_word, ~n_word, carry_in);

  // write data
  wire [WORD_W-1:0] write_x;
  wire              write_top;
  wire [WORD_W-1:0] write_word;
  wire              newton_write;
  wire [    AW-1:0] pass_index;
  wire [    AW-1:0] zword_index;
  wire [WORD_W-1:0] z_word;
  wire [    AW-1:0] m_index;
  wire [WORD_W-1:0] z_pass_word;

  assign write_x = x_buf[write_word_reg[IDX_W-1:0]];
  assign write_top = (write_word_reg[IDX_W-1:0] == m_reg[IDX_W-1:0]) && (write_word_reg != 0);
  assign write_word = write_top ? mac_out_carry : write_x;
  assign newton_write = newton_valid && newton_last;
  assign pass_index = {{(AW - IDX_W) {1'b0}}, word_reg};
  assign zword_index = {{(AW - IDX_W) {1'b0}}, zword_reg};
  assign z_word = {{(WORD_W - 1) {1'b0}}, zword_reg == last_word};
  assign m_index = {{(AW - `RPK_M_W) {1'b0}}, m_reg};
  assign z_pass_word = {{(WORD_W - 1) {1'b0}}, word_last};

  // sequencing
  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      phase_reg <= PHASE_IDLE;
      op_reg <= `RPK_CONST_W;
      m_reg <= {`RPK_M_W{1'b0}};
      a_reg <= {AW{1'b0}};
      b_reg <= {AW{1'b0}};
      n_reg <= {AW{1'b0}};
      d_reg <= {AW{1'b0}};
      mm_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
      read_end_reg <= {STEP_W{1'b0}};
      write_start_reg <= {STEP_W{1'b0}};
      write_end_reg <= {STEP_W{1'b0}};
      finish_reg <= {STEP_W{1'b0}};
      mul_count_reg <= 3'd0;
      done_reg <= 1'b0;
      word_reg <= {IDX_W{1'b0}};
      pass_reg <= 7'd0;
      pass_end_reg <= 7'd0;
      zwrite_reg <= 1'b0;
      zword_reg <= {IDX_W{1'b0}};
      mmc_valid_reg <= 1'b0;
      mmc_op_reg <= `RPK_MM_LOAD;
      mmc_sel_reg <= {`RPK_SEL_W{1'b0}};
      read_kind_reg <= KIND_WORD;
      read_word_reg <= {IDX_W{1'b0}};
      write_word_reg <= {(IDX_W + 1) {1'b0}};
      mac_word_reg <= {IDX_W{1'b0}};
      newton_count_reg <= 4'd0;
      port_en_reg <= 1'b0;
      port_we_reg <= 1'b0;
      port_addr_reg <= {AW{1'b0}};
      tag_valid_reg <= 3'b000;
      data_valid_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      mmc_valid_reg <= 1'b0;

      if (accept) begin
        phase_reg <= PHASE_STEP;
        op_reg <= cmd_op;
        m_reg <= cmd_m;
        a_reg <= cmd_a;
        b_reg <= cmd_b;
        n_reg <= cmd_n;
        d_reg <= cmd_d;
        mm_reg <= cmd_mm;
        step_reg <= {{(STEP_W - 1) {1'b0}}, 1'b1};
        read_kind_reg <= issue_dbl ? KIND_N : KIND_WORD;
        read_word_reg <= {IDX_W{1'b0}};
        write_word_reg <= {(IDX_W + 1) {1'b0}};
        mac_word_reg <= {IDX_W{1'b0}};
        newton_count_reg <= 4'd0;
        mul_count_reg <= 3'd0;
        word_reg <= {IDX_W{1'b0}};
        pass_reg <= 7'd0;
        pass_end_reg <= (cmd_op == `RPK_CONST_RMODN) ? RMODN_PASSES - 1'b1 : cmd_m;
        if (issue_dbl) begin
          read_end_reg <= issue_m;
          write_start_reg <= 10'd1;
          write_end_reg <= 10'd0;
          finish_reg <= issue_m + 10'd4;
        end else if (issue_mac) begin
          read_end_reg <= issue_m2 + 10'd1;
          write_start_reg <= issue_m2 + 10'd11;
          write_end_reg <= issue_m3 + 10'd11;
          finish_reg <= issue_m3 + 10'd12;
        end else begin
          read_end_reg <= 10'd1;
          write_start_reg <= 10'd1;
          write_end_reg <= 10'd0;
          finish_reg <= W_FINISH;
        end
      end else begin
        if (stepping) begin
          step_reg <= step_reg + 1'b1;
        end
        if (finishing) begin
          if (op_norm || (op_reg == `RPK_CONST_RMODN)) begin
            phase_reg <= PHASE_PREP;
          end else begin
            done_reg  <= 1'b1;
            phase_reg <= PHASE_IDLE;
          end
        end
        if (reading) begin
          case (read_kind_reg)
            KIND_WORD: read_kind_reg <= KIND_A;
            KIND_A: read_kind_reg <= KIND_B;
            KIND_B: begin
              read_kind_reg <= KIND_A;
              read_word_reg <= read_word_reg + 1'b1;
            end
            default: read_word_reg <= read_word_reg + 1'b1;
          endcase
        end
        if (writing) begin
          write_word_reg <= write_word_reg + 1'b1;
        end
        if (op_mac && mac_out_valid) begin
          mac_word_reg <= mac_word_reg + 1'b1;
        end
        if (newton_valid) begin
          newton_count_reg <= newton_count_reg + 1'b1;
        end

        // passes over the buffers, m cycles each
        if (phase_prep || phase_dbl || phase_write || phase_zpass) begin
          word_reg <= word_last ? {IDX_W{1'b0}} : word_reg + 1'b1;
        end
        if (word_last) begin
          case (phase_reg)
            PHASE_PREP:  phase_reg <= PHASE_DBL;
            PHASE_DBL: begin
              pass_reg <= pass_reg + 1'b1;
              if (pass_last) begin
                phase_reg <= PHASE_WRITE;
              end
            end
            PHASE_WRITE: phase_reg <= op_prep ? PHASE_ZPASS : PHASE_FINISH;
            PHASE_ZPASS: phase_reg <= PHASE_FINISH;
            default: begin
            end
          endcase
        end

        // R^2 multiplier steps, each issued in the cycle after the previous done
        case (phase_reg)
          PHASE_FINISH: begin
            if (op_r2) begin
              phase_reg <= PHASE_LOAD;
              mmc_valid_reg <= 1'b1;
              mmc_op_reg <= `RPK_MM_LOAD;
              mmc_sel_reg <= LOAD_SEL;
            end else begin
              phase_reg <= PHASE_IDLE;
              done_reg  <= 1'b1;
            end
          end
          PHASE_LOAD: begin
            if (mmc_done) begin
              phase_reg <= PHASE_MUL;
              mmc_valid_reg <= 1'b1;
              mmc_op_reg <= `RPK_MM_MUL;
              mmc_sel_reg <= {`RPK_SEL_W{1'b0}};
              mul_count_reg <= 3'd1;
              zwrite_reg <= 1'b1;
              zword_reg <= {IDX_W{1'b0}};
            end
          end
          PHASE_MUL: begin
            if (mmc_done) begin
              mmc_valid_reg <= 1'b1;
              if (mul_count_reg == SQUARINGS) begin
                phase_reg   <= PHASE_ZLOAD;
                mmc_op_reg  <= `RPK_MM_LOAD;
                mmc_sel_reg <= ZLOAD_SEL;
              end else begin
                mul_count_reg <= mul_count_reg + 1'b1;
              end
            end
          end
          PHASE_ZLOAD: begin
            if (mmc_done) begin
              phase_reg <= PHASE_LAST;
              mmc_valid_reg <= 1'b1;
              mmc_op_reg <= `RPK_MM_MUL;
              mmc_sel_reg <= {`RPK_SEL_W{1'b0}};
            end
          end
          PHASE_LAST: begin
            if (mmc_done) begin
              phase_reg <= PHASE_IDLE;
              done_reg  <= 1'b1;
            end
          end
          default: begin
          end
        endcase

        // 2^(64(m-1)) into the scratch vector while the first squaring runs
        if (zwrite_reg) begin
          zword_reg <= zword_reg + 1'b1;
          if (zword_reg == last_word) begin
            zwrite_reg <= 1'b0;
          end
        end
      end

      port_en_reg <= reading || writing || newton_write || phase_write || phase_zpass || zwrite_reg;
      port_we_reg <= writing || newton_write || phase_write || phase_zpass || zwrite_reg;
      port_addr_reg <= reading ? read_addr : writing ? d_reg + write_index :
                       newton_write ? d_reg : phase_write ? d_reg + pass_index :
                       phase_zpass ? d_reg + m_index + pass_index :
                       zwrite_reg ? d_reg + zword_index : {AW{1'b0}};
      tag_valid_reg <= {tag_valid_reg[1:0], reading};
      data_valid_reg <= tag_valid_reg[2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_cmd_reg <= 1'b0;
    end else begin
      fault_cmd_reg <= cmd_valid && (busy || !op_legal || !m_legal);
    end
  end

  integer i;

  always @(posedge clk) begin
    if (zeroize) begin
      for (i = 0; i < 3; i = i + 1) begin
        tag_kind_reg[i] <= KIND_WORD;
        tag_word_reg[i] <= {IDX_W{1'b0}};
      end
      data_kind_reg <= KIND_WORD;
      data_word_reg <= {IDX_W{1'b0}};
      data_reg <= {WORD_W{1'b0}};
      port_wdata_reg <= {WORD_W{1'b0}};
      carry_reg <= 1'b0;
      shift_in_reg <= 1'b0;
      use_t_reg <= 1'b0;
      prev_reg <= {WORD_W{1'b0}};
      shift_reg <= {SHIFT_W{1'b0}};
      a_word_reg <= {WORD_W{1'b0}};
      y_word_reg <= {WORD_W{1'b0}};
      n0_reg <= {WORD_W{1'b0}};
      x_reg <= {WORD_W{1'b0}};
      for (i = 0; i < BUF_DEPTH; i = i + 1) begin
        x_buf[i] <= {WORD_W{1'b0}};
        t_buf[i] <= {WORD_W{1'b0}};
        n_buf[i] <= {WORD_W{1'b0}};
      end
    end else begin
      tag_kind_reg[0] <= read_kind_reg;
      tag_word_reg[0] <= read_word_reg;
      for (i = 1; i < 3; i = i + 1) begin
        tag_kind_reg[i] <= tag_kind_reg[i-1];
        tag_word_reg[i] <= tag_word_reg[i-1];
      end
      data_kind_reg <= tag_kind_reg[2];
      data_word_reg <= tag_word_reg[2];
      data_reg <= mem_rdata;
      port_wdata_reg <= writing ? write_word : newton_write ? result_word :
                        phase_write ? x_word : phase_zpass ? z_pass_word :
                        zwrite_reg ? z_word : {WORD_W{1'b0}};

      // modulus words, and the shift that fills its top word
      if (data_n) begin
        n_buf[data_word_reg] <= data_reg;
        if (data_last) begin
          shift_reg <= op_norm ? top_zeros : {SHIFT_W{1'b0}};
        end
      end

      if (phase_prep) begin
        n_buf[word_reg] <= n_shifted;
        prev_reg <= n_word;
        x_buf[word_reg] <= start_word;
        carry_reg <= neg_sum[WORD_W];
        use_t_reg <= 1'b0;
      end

      if (phase_dbl) begin
        x_buf[word_reg] <= dbl_word;
        t_buf[word_reg] <= sub_sum[WORD_W-1:0];
        shift_in_reg <= shift_out;
        carry_reg <= sub_sum[WORD_W];
        if (word_last) begin
          use_t_reg <= shift_out || sub_sum[WORD_W];
        end
      end

      if (data_a) begin
        a_word_reg <= data_reg;
      end
      if (data_word) begin
        y_word_reg <= data_reg;
        n0_reg <= data_reg;
        x_reg <= seed;
      end
      if (newton_valid && newton_count_reg[0]) begin
        x_reg <= mac_out_word;
      end
      if (op_mac && mac_out_valid) begin
        x_buf[mac_word_reg] <= mac_out_word;
      end
    end
  end

  assign done = done_reg;
  assign mem_en = port_en_reg;
  assign mem_we = port_we_reg;
  assign mem_addr = port_addr_reg;
  assign mem_wdata = port_wdata_reg;
  assign mmc_valid = mmc_valid_reg;
  assign mmc_mm = mm_reg;
  assign mmc_op = mmc_op_reg;
  assign mmc_m = m_reg;
  assign mmc_a = d_reg;
  assign mmc_sel = mmc_sel_reg;
  assign mmc_yone = 2'b00;
  assign fault_cmd = fault_cmd_reg;

endmodule
