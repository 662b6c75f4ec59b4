`include "rpk_defs.vh"

module rpk_job_addr (
    input  wire                     clk,
    input  wire                     claim,
    input  wire                     claim_slot,
    input  wire [  `RPK_AXI_AW-1:0] claim_addr,
    input  wire                     load,
    input  wire                     load_slot,
    input  wire [    `RPK_OP_W-1:0] load_opcode,
    input  wire [              3:0] load_class,
    input  wire                     load_inline,
    input  wire [  `RPK_AXI_AW-1:0] load_keyptr,
    input  wire [  `RPK_AXI_AW-1:0] load_src0,
    input  wire [  `RPK_AXI_AW-1:0] load_src1,
    input  wire [  `RPK_AXI_AW-1:0] load_dst,
    // ordering between the two jobs
    input  wire [              1:0] valid,
    input  wire [              1:0] outputs_live,
    input  wire                     head,
    input  wire                     older_slot,
    output wire [              1:0] fill_hazard,
    output wire                     probe_block,
    // fill list
    input  wire                     fill_slot,
    input  wire [  `RPK_STEP_W-1:0] fill_step,
    input  wire                     fill_take,
    output wire [  `RPK_AXI_AW-1:0] fill_addr,
    output wire [ `RPK_BYTES_W-1:0] fill_bytes,
    output wire [  `RPK_OPM_AW-1:0] fill_word,
    output wire [2*`RPK_STEP_W-1:0] fill_count,
    output wire [ 2*`RPK_AGE_W-1:0] fill_time,
    // drain list
    input  wire                     drain_slot,
    input  wire [  `RPK_STEP_W-1:0] drain_step,
    input  wire                     drain_zero,
    input  wire                     drain_take,
    output wire [  `RPK_AXI_AW-1:0] drain_addr,
    output wire [ `RPK_BYTES_W-1:0] drain_bytes,
    output wire [  `RPK_OPM_AW-1:0] drain_word,
    output wire                     drain_keep,
    output wire [2*`RPK_STEP_W-1:0] drain_count,
    output wire [ 2*`RPK_AGE_W-1:0] drain_time,
    output wire [2*`RPK_OPM_AW-1:0] layout_last,
    // completion area
    input  wire                     rec_slot,
    output wire [  `RPK_AXI_AW-1:0] rec_addr
);

  localparam AW = `RPK_AXI_AW;
  localparam BW = `RPK_BYTES_W;
  localparam SLOTS = 2;
  localparam STEP_W = `RPK_STEP_W;
  localparam AGE_W = `RPK_AGE_W;

  localparam [1:0] KIND_PUB = 2'd0;
  localparam [1:0] KIND_CRT = 2'd1;
  localparam [1:0] KIND_CRT_SLOT = 2'd2;
  localparam [1:0] KIND_DH = 2'd3;

  localparam [AW:0] CPL_BYTES = `RPK_AXI_SW;
  localparam [AW-1:0] CPL_OFFSET = `RPK_CPL_OFFSET;
  localparam [BW-1:0] E_BYTES = 8 * `RPK_PUB_E_WORDS;
  localparam [AGE_W-1:0] FILL_FIXED = `RPK_T_FILL_BASE + 2 * `RPK_DESC_BEATS;
  localparam [AGE_W-1:0] DRAIN_FIXED = `RPK_T_DRAIN_BASE - `RPK_WR_AW_DELAY;
  localparam [AGE_W-1:0] PUB_READ_L = `RPK_READ_L_PUB;
  localparam [AGE_W-1:0] CRT_READ_L = `RPK_READ_L_CRT;
  localparam [AGE_W-1:0] DH_READ_L = `RPK_READ_L_DH;
  localparam [AGE_W-1:0] PUB_WRITE_L = `RPK_WRITE_L_PUB;
  localparam [AGE_W-1:0] PRV_WRITE_L = `RPK_WRITE_L_PRV;

  reg     [            1:0] kind_reg         [0:SLOTS-1];
  reg     [            3:0] class_reg        [0:SLOTS-1];
  reg     [         AW-1:0] cpl_reg          [0:SLOTS-1];
  reg     [         AW-1:0] src0_reg         [0:SLOTS-1];
  reg     [           AW:0] src0_end_reg     [0:SLOTS-1];
  reg     [         AW-1:0] block_reg        [0:SLOTS-1];
  reg     [           AW:0] block_end_reg    [0:SLOTS-1];
  reg     [         AW-1:0] dst_reg          [0:SLOTS-1];
  reg     [           AW:0] dst_end_reg      [0:SLOTS-1];
  reg     [         AW-1:0] pair_reg         [0:SLOTS-1];
  reg     [         AW-1:0] fill_next_reg    [0:SLOTS-1];
  reg     [         AW-1:0] pair_next_reg    [0:SLOTS-1];

  wire    [            1:0] load_kind;
  wire    [            3:0] load_l;
  wire    [         BW-1:0] load_vec;
  wire    [         BW-1:0] load_block;
  wire    [         BW-1:0] load_pair_offset;
  wire    [         AW-1:0] load_block_base;
  wire    [         BW-1:0] vec_bytes        [0:SLOTS-1];
  wire    [         BW-1:0] half_bytes       [0:SLOTS-1];
  wire    [         AW-1:0] fetch_lo;
  wire    [           AW:0] fetch_hi;

  reg     [         BW-1:0] step_bytes;
  reg     [`RPK_OPM_AW-1:0] step_word;

  integer                   s;

  function overlap;
    input [AW-1:0] a_lo;
    input [AW:0] a_hi;
    input [AW-1:0] b_lo;
    input [AW:0] b_hi;
    begin
      overlap = ({1'b0, a_lo} < b_hi) && ({1'b0, b_lo} < a_hi);
    end
  endfunction

  // job kind and field sizes at load
  assign load_kind = (load_opcode == `RPK_OP_RSA_CRT) ? (load_inline ? KIND_CRT : KIND_CRT_SLOT) :
                     (load_opcode == `RPK_OP_DH_MODEXP) ? KIND_DH : KIND_PUB;
  assign load_l = load_class;
  assign load_vec = {3'b000, load_l, 6'd0};
  // crt: 5 halves, N, e, pair; dh: P, x, pair
  assign load_block = (load_kind == KIND_DH) ? {1'b0, load_l, 8'd0} :
      {1'b0, load_l, 8'd0} + {3'b000, load_l, 6'd0} + {4'b0000, load_l, 5'd0} + 13'd16;
  assign load_pair_offset = (load_kind == KIND_DH) ? {2'b00, load_l, 7'd0} :
      {1'b0, load_l, 8'd0} - {4'b0000, load_l, 5'd0} + 13'd16;
  assign load_block_base = (load_kind == KIND_PUB) ? load_src1 : load_keyptr;

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (claim && (claim_slot == s[0])) begin
        cpl_reg[s] <= claim_addr + CPL_OFFSET;
      end
      if (load && (load_slot == s[0])) begin
        kind_reg[s] <= load_kind;
        class_reg[s] <= load_l;
        src0_reg[s] <= load_src0;
        src0_end_reg[s] <= {1'b0, load_src0} + {{(AW + 1 - BW) {1'b0}}, load_vec};
        block_reg[s] <= load_block_base;
        block_end_reg[s] <= {1'b0, load_block_base} + {{(AW + 1 - BW) {1'b0}},
            (load_kind == KIND_PUB) ? load_vec + E_BYTES : load_block};
        dst_reg[s] <= load_dst;
        dst_end_reg[s] <= {1'b0, load_dst} + {{(AW + 1 - BW) {1'b0}}, load_vec};
        pair_reg[s] <= load_keyptr + {{(AW - BW) {1'b0}}, load_pair_offset};
      end
    end
  end

  // running addresses, the fields of a block being contiguous
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (load && (load_slot == s[0])) begin
        fill_next_reg[s] <= load_block_base;
      end else if (fill_take && (fill_slot == s[0]) && (fill_step != {STEP_W{1'b0}})) begin
        fill_next_reg[s] <= fill_next_reg[s] + {{(AW - BW) {1'b0}}, fill_bytes};
      end
      if (load && (load_slot == s[0])) begin
        pair_next_reg[s] <= load_keyptr + {{(AW - BW) {1'b0}}, load_pair_offset};
      end else if (drain_take && (drain_slot == s[0]) && (drain_step != {STEP_W{1'b0}})) begin
        pair_next_reg[s] <= pair_next_reg[s] + {{(AW - BW) {1'b0}}, vec_bytes[s]};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      localparam OTHER = 1 - g;
      wire other_older = valid[OTHER] && (head == OTHER);
      wire block_read = kind_reg[g] != KIND_CRT_SLOT;
      wire other_pair = (kind_reg[OTHER] == KIND_CRT) || (kind_reg[OTHER] == KIND_DH);
      wire [AW:0] other_cpl_end = {1'b0, cpl_reg[OTHER]} + CPL_BYTES;
      wire [AW:0] other_pair_end = block_end_reg[OTHER];
      wire src0_dst = overlap(src0_reg[g], src0_end_reg[g], dst_reg[OTHER], dst_end_reg[OTHER]);
      wire src0_pair = other_pair && overlap(
          src0_reg[g], src0_end_reg[g], pair_reg[OTHER], other_pair_end
      );
      wire src0_cpl = overlap(src0_reg[g], src0_end_reg[g], cpl_reg[OTHER], other_cpl_end);
      wire block_dst = block_read && overlap(
          block_reg[g], block_end_reg[g], dst_reg[OTHER], dst_end_reg[OTHER]
      );
      wire block_pair = block_read && other_pair && overlap(
          block_reg[g], block_end_reg[g], pair_reg[OTHER], other_pair_end
      );
      wire block_cpl = block_read && overlap(
          block_reg[g], block_end_reg[g], cpl_reg[OTHER], other_cpl_end
      );

      assign fill_hazard[g] = other_older &&
          ((outputs_live[OTHER] && (src0_dst || src0_pair || block_dst || block_pair)) ||
           src0_cpl || block_cpl);

      assign vec_bytes[g] = {3'b000, class_reg[g], 6'd0};
      assign half_bytes[g] = {4'b0000, class_reg[g], 5'd0};
      assign fill_count[g*STEP_W+:STEP_W] = (kind_reg[g] == KIND_CRT) ? 4'd10 :
                                            (kind_reg[g] == KIND_DH) ? 4'd5 :
                                            (kind_reg[g] == KIND_CRT_SLOT) ? 4'd1 : 4'd3;
      assign drain_count[g*STEP_W+:STEP_W] =
          ((kind_reg[g] == KIND_CRT) || (kind_reg[g] == KIND_DH)) ? 4'd3 : 4'd1;

      wire [AGE_W-1:0] l_age = {{(AGE_W - 4) {1'b0}}, class_reg[g]};
      wire [AGE_W-1:0] read_beats = (kind_reg[g] == KIND_PUB) ? PUB_READ_L * l_age + 1'b1 :
                                    (kind_reg[g] == KIND_DH) ? DH_READ_L * l_age :
                                    CRT_READ_L * l_age + 1'b1;
      wire [AGE_W-1:0] write_beats = (kind_reg[g] == KIND_PUB) ? PUB_WRITE_L * l_age :
                                     PRV_WRITE_L * l_age;

      // a slot key job reads and writes for as long as an inline one
      assign fill_time[g*AGE_W+:AGE_W] = FILL_FIXED + read_beats + read_beats;
      assign drain_time[g*AGE_W+:AGE_W] = DRAIN_FIXED + write_beats + write_beats;
      assign layout_last[g*`RPK_OPM_AW+:`RPK_OPM_AW] =
          (kind_reg[g] == KIND_PUB) ? `RPK_LAY_PUB_LAST : `RPK_LAY_PRV_LAST;
    end
  endgenerate

  // fill list in the order of the operand tables
  always @(*) begin
    step_bytes = vec_bytes[fill_slot];
    step_word  = `RPK_LAY_PUB_MSG;
    case (kind_reg[fill_slot])
      KIND_PUB: begin
        case (fill_step)
          4'd1: step_word = `RPK_LAY_PUB_N;
          4'd2: begin
            step_bytes = E_BYTES;
            step_word  = `RPK_LAY_PUB_E;
          end
          default: step_word = `RPK_LAY_PUB_MSG;
        endcase
      end
      KIND_DH: begin
        case (fill_step)
          4'd1: step_word = `RPK_LAY_PRV_N;
          4'd2: step_word = `RPK_LAY_PRV_E;
          4'd3: step_word = `RPK_LAY_PRV_AM;
          4'd4: step_word = `RPK_LAY_PRV_BM;
          default: step_word = `RPK_LAY_PRV_MSG;
        endcase
      end
      default: begin
        case (fill_step)
          4'd1: begin
            step_bytes = half_bytes[fill_slot];
            step_word  = `RPK_LAY_PRV_P;
          end
          4'd2: begin
            step_bytes = half_bytes[fill_slot];
            step_word  = `RPK_LAY_PRV_Q;
          end
          4'd3: begin
            step_bytes = half_bytes[fill_slot];
            step_word  = `RPK_LAY_PRV_DP;
          end
          4'd4: begin
            step_bytes = half_bytes[fill_slot];
            step_word  = `RPK_LAY_PRV_DQ;
          end
          4'd5: begin
            step_bytes = half_bytes[fill_slot];
            step_word  = `RPK_LAY_PRV_QINV;
          end
          4'd6: step_word = `RPK_LAY_PRV_N;
          4'd7: begin
            step_bytes = E_BYTES;
            step_word  = `RPK_LAY_PRV_E;
          end
          4'd8: step_word = `RPK_LAY_PRV_AM;
          4'd9: step_word = `RPK_LAY_PRV_BM;
          default: step_word = `RPK_LAY_PRV_MSG;
        endcase
      end
    endcase
  end

  assign fill_addr = (fill_step == {STEP_W{1'b0}}) ? src0_reg[fill_slot] : fill_next_reg[fill_slot];
  assign fill_bytes = step_bytes;
  assign fill_word = step_word;

  // drain list: the result, then the refreshed pair with its strobes kept on a closed gate
  assign drain_addr = (drain_step == {STEP_W{1'b0}}) ? dst_reg[drain_slot] : pair_next_reg[drain_slot];
  assign drain_bytes = vec_bytes[drain_slot];
  assign drain_word = (kind_reg[drain_slot] == KIND_PUB) ? `RPK_LAY_PUB_RES :
                      (drain_step == 4'd1) ? `RPK_LAY_PRV_AM_NEW :
                      (drain_step == 4'd2) ? `RPK_LAY_PRV_BM_NEW : `RPK_LAY_PRV_RES;
  assign drain_keep = (drain_step != {STEP_W{1'b0}}) && !drain_zero;

  // descriptor fetch waits on the older job's outputs
  // the slot being fetched is the last claimed, the other one is older
  assign fetch_lo = cpl_reg[!older_slot] - CPL_OFFSET;
  assign fetch_hi = {1'b0, cpl_reg[!older_slot]} + CPL_BYTES;
  assign probe_block = valid[older_slot] && ((outputs_live[older_slot] && (overlap(
      fetch_lo, fetch_hi, dst_reg[older_slot], dst_end_reg[older_slot]
  ) || (((kind_reg[older_slot] == KIND_CRT) || (kind_reg[older_slot] == KIND_DH)) && overlap(
      fetch_lo, fetch_hi, pair_reg[older_slot], block_end_reg[older_slot]
  )))) || overlap(
      fetch_lo, fetch_hi, cpl_reg[older_slot], {1'b0, cpl_reg[older_slot]} + CPL_BYTES
  ));

  assign rec_addr = cpl_reg[rec_slot];

endmodule
