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
    input  wire [  `RPK_AXI_AW-1:0] load_src2,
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
    output wire                     fill_le,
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
    output wire                     drain_le,
    output wire                     drain_keep,
    output wire                     drain_keep_n,
    output wire [2*`RPK_STEP_W-1:0] drain_count,
    output wire [2*`RPK_STEP_W-1:0] drain_dst_count,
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
  localparam KIND_W = 3;

  localparam [KIND_W-1:0] KIND_PUB = 3'd0;
  localparam [KIND_W-1:0] KIND_CRT = 3'd1;
  localparam [KIND_W-1:0] KIND_DH = 3'd2;
  localparam [KIND_W-1:0] KIND_ECDH = 3'd3;
  localparam [KIND_W-1:0] KIND_X25519 = 3'd4;
  localparam [KIND_W-1:0] KIND_SIGN = 3'd5;
  localparam [KIND_W-1:0] KIND_VERIFY = 3'd6;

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
  localparam [`RPK_OPM_AW-1:0] SIG_S = `RPK_LAY_ECC_RES + `RPK_LAY_ECC_Y;

  reg     [     KIND_W-1:0] kind_reg            [0:SLOTS-1];
  reg                       inline_reg          [0:SLOTS-1];
  reg     [            3:0] class_reg           [0:SLOTS-1];
  reg     [         AW-1:0] cpl_reg             [0:SLOTS-1];
  reg     [         AW-1:0] fetch_lo_reg        [0:SLOTS-1];
  reg     [           AW:0] cpl_end_reg         [0:SLOTS-1];
  reg     [         AW-1:0] src0_reg            [0:SLOTS-1];
  reg     [           AW:0] src0_end_reg        [0:SLOTS-1];
  reg     [         AW-1:0] block_reg           [0:SLOTS-1];
  reg     [           AW:0] block_end_reg       [0:SLOTS-1];
  reg     [         AW-1:0] src2_reg            [0:SLOTS-1];
  reg     [           AW:0] src2_end_reg        [0:SLOTS-1];
  reg     [         AW-1:0] dst_reg             [0:SLOTS-1];
  reg     [           AW:0] dst_end_reg         [0:SLOTS-1];
  reg     [         AW-1:0] pair_reg            [0:SLOTS-1];
  reg     [         AW-1:0] fill_next_reg       [0:SLOTS-1];
  reg     [         AW-1:0] pair_next_reg       [0:SLOTS-1];

  // load decode, a cycle ahead of the load
  reg     [     KIND_W-1:0] dec_kind_reg;
  reg                       dec_inline_reg;
  reg     [         AW-1:0] dec_block_base_reg;
  reg     [         AW-1:0] dec_fill_base_reg;
  reg     [         AW-1:0] dec_next_base_reg;
  reg     [         BW-1:0] dec_src0_bytes_reg;
  reg     [         BW-1:0] dec_block_bytes_reg;
  reg     [         BW-1:0] dec_dst_bytes_reg;
  reg     [         BW-1:0] dec_pair_offset_reg;
  reg     [         BW-1:0] dec_next_offset_reg;
  reg     [         BW-1:0] dec_pair_step_reg;

  wire    [     KIND_W-1:0] load_kind;
  wire                      load_ecc;
  wire    [            3:0] load_l;
  wire    [         BW-1:0] load_vec;
  wire    [         BW-1:0] load_span;
  wire    [         BW-1:0] load_block;
  wire    [         BW-1:0] load_pair_offset;
  wire    [         BW-1:0] load_src0_bytes;
  wire    [         BW-1:0] load_block_bytes;
  wire    [         BW-1:0] load_dst_bytes;
  wire    [         BW-1:0] load_next_offset;
  wire    [         BW-1:0] vec_bytes           [0:SLOTS-1];
  wire    [         BW-1:0] half_bytes          [0:SLOTS-1];
  wire    [         BW-1:0] field_bytes         [0:SLOTS-1];
  wire    [         BW-1:0] span_bytes          [0:SLOTS-1];
  wire    [         AW-1:0] fetch_lo;
  wire    [           AW:0] fetch_hi;
  wire                      fill_ecc;
  wire                      fill_jump;
  wire    [         AW-1:0] fill_target;
  wire    [         BW-1:0] fill_advance;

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

  // field bytes and beat-rounded span of a curve
  function [BW-1:0] curve_bytes;
    input [3:0] curve;
    begin
      case (curve)
        4'd2: curve_bytes = 13'd48;
        4'd3: curve_bytes = 13'd66;
        default: curve_bytes = 13'd32;
      endcase
    end
  endfunction

  function [BW-1:0] curve_span;
    input [3:0] curve;
    begin
      case (curve)
        4'd2: curve_span = 13'd48;
        4'd3: curve_span = 13'd80;
        default: curve_span = 13'd32;
      endcase
    end
  endfunction

  // job kind and field sizes at load
  assign load_kind = (load_opcode == `RPK_OP_RSA_CRT) ? KIND_CRT :
                     (load_opcode == `RPK_OP_DH_MODEXP) ? KIND_DH :
                     (load_opcode == `RPK_OP_ECDH) ? KIND_ECDH :
                     (load_opcode == `RPK_OP_X25519) ? KIND_X25519 :
                     (load_opcode == `RPK_OP_ECDSA_SIGN) ? KIND_SIGN :
                     (load_opcode == `RPK_OP_ECDSA_VERIFY) ? KIND_VERIFY : KIND_PUB;
  assign load_ecc = load_kind >= KIND_ECDH;
  assign load_l = load_class;
  assign load_vec = {3'b000, load_l, 6'd0};
  assign load_span = curve_span(load_l);
  // crt: 5 halves, N, e, pair; dh: P, x, pair
  assign load_block = (load_kind == KIND_DH) ? {1'b0, load_l, 8'd0} :
      {1'b0, load_l, 8'd0} + {3'b000, load_l, 6'd0} + {4'b0000, load_l, 5'd0} + 13'd16;
  assign load_pair_offset = (load_kind == KIND_DH) ? {2'b00, load_l, 7'd0} :
      {1'b0, load_l, 8'd0} - {4'b0000, load_l, 5'd0} + 13'd16;

  // byte ranges read and written, a point or a signature being two spans
  assign load_src0_bytes = (load_kind == KIND_ECDH) ? {load_span[BW-2:0], 1'b0} :
                           load_ecc ? load_span : load_vec;
  assign load_block_bytes = (load_kind == KIND_PUB) ? load_vec + E_BYTES :
                            (load_kind == KIND_VERIFY) ? {load_span[BW-2:0], 1'b0} :
                            load_ecc ? load_span : load_block;
  assign load_dst_bytes = (load_kind == KIND_SIGN) ? {load_span[BW-2:0], 1'b0} :
                          load_ecc ? load_span : load_vec;

  // first address of the running fill list, and of the second drain field
  assign load_next_offset = (load_kind == KIND_ECDH) ? load_span : {BW{1'b0}};

  // The descriptor fields hold for the cycle before a load (the last decode cycle, or the
  // claim of a sweep), so the kind, the byte counts and the base addresses are decoded there
  // and only the sums are left to the load cycle.
  always @(posedge clk) begin
    dec_kind_reg <= load_kind;
    dec_inline_reg <= load_inline || (load_kind == KIND_DH);
    dec_block_base_reg <= ((load_kind == KIND_PUB) || (load_kind == KIND_VERIFY)) ? load_src1 :
                          load_keyptr;
    dec_fill_base_reg <= (load_kind == KIND_ECDH) ? load_src0 :
                         ((load_kind == KIND_PUB) || (load_kind == KIND_VERIFY)) ? load_src1 :
                         load_keyptr;
    dec_next_base_reg <= (load_kind == KIND_SIGN) ? load_dst : load_keyptr;
    dec_src0_bytes_reg <= load_src0_bytes;
    dec_block_bytes_reg <= load_block_bytes;
    dec_dst_bytes_reg <= load_dst_bytes;
    dec_pair_offset_reg <= load_pair_offset;
    dec_next_offset_reg <= load_next_offset;
    dec_pair_step_reg <= (load_kind == KIND_SIGN) ? load_span : load_pair_offset;
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (claim && (claim_slot == s[0])) begin
        cpl_reg[s] <= claim_addr + CPL_OFFSET;
        fetch_lo_reg[s] <= claim_addr;
        cpl_end_reg[s] <= {1'b0, claim_addr + CPL_OFFSET} + CPL_BYTES;
      end
      if (load && (load_slot == s[0])) begin
        kind_reg[s] <= dec_kind_reg;
        inline_reg[s] <= dec_inline_reg;
        class_reg[s] <= load_l;
        src0_reg[s] <= load_src0;
        src0_end_reg[s] <= {1'b0, load_src0} + {{(AW + 1 - BW) {1'b0}}, dec_src0_bytes_reg};
        block_reg[s] <= dec_block_base_reg;
        block_end_reg[s] <= {1'b0, dec_block_base_reg} + {{(AW + 1 - BW) {1'b0}}, dec_block_bytes_reg};
        // an unused pointer keeps an empty range at zero, which overlaps nothing
        if (dec_kind_reg == KIND_VERIFY) begin
          src2_reg[s]     <= load_src2;
          src2_end_reg[s] <= {1'b0, load_src2} + {{(AW + 1 - BW) {1'b0}}, dec_block_bytes_reg};
          dst_reg[s]      <= {AW{1'b0}};
          dst_end_reg[s]  <= {(AW + 1) {1'b0}};
        end else begin
          src2_reg[s]     <= {AW{1'b0}};
          src2_end_reg[s] <= {(AW + 1) {1'b0}};
          dst_reg[s]      <= load_dst;
          dst_end_reg[s]  <= {1'b0, load_dst} + {{(AW + 1 - BW) {1'b0}}, dec_dst_bytes_reg};
        end
        pair_reg[s] <= load_keyptr + {{(AW - BW) {1'b0}}, dec_pair_offset_reg};
      end
    end
  end

  // running addresses, an ecc list stepping one span up or jumping to the next pointer
  assign fill_ecc = kind_reg[fill_slot] >= KIND_ECDH;
  assign fill_jump = ((kind_reg[fill_slot] == KIND_ECDH) && (fill_step == 4'd1)) ||
                     ((kind_reg[fill_slot] == KIND_VERIFY) && (fill_step == 4'd2));
  assign fill_target = (kind_reg[fill_slot] == KIND_VERIFY) ? src2_reg[fill_slot] :
                       block_reg[fill_slot];
  assign fill_advance = fill_ecc ? span_bytes[fill_slot] : fill_bytes;

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (load && (load_slot == s[0])) begin
        fill_next_reg[s] <= dec_fill_base_reg + {{(AW - BW) {1'b0}}, dec_next_offset_reg};
      end else if (fill_take && (fill_slot == s[0]) && (fill_step != {STEP_W{1'b0}})) begin
        fill_next_reg[s] <= fill_jump ? fill_target :
                            fill_next_reg[s] + {{(AW - BW) {1'b0}}, fill_advance};
      end
      if (load && (load_slot == s[0])) begin
        pair_next_reg[s] <= dec_next_base_reg + {{(AW - BW) {1'b0}}, dec_pair_step_reg};
      end else if (drain_take && (drain_slot == s[0]) && (drain_step != {STEP_W{1'b0}})) begin
        pair_next_reg[s] <= pair_next_reg[s] + {{(AW - BW) {1'b0}}, vec_bytes[s]};
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      localparam OTHER = 1 - g;
      wire [KIND_W-1:0] kind = kind_reg[g];
      wire ecc = kind >= KIND_ECDH;
      wire other_older = valid[OTHER] && (head == OTHER);
      wire block_read = inline_reg[g] || (kind == KIND_PUB) || (kind == KIND_VERIFY);
      wire other_pair = ((kind_reg[OTHER] == KIND_CRT) && inline_reg[OTHER]) ||
          (kind_reg[OTHER] == KIND_DH);
      wire [AW:0] other_cpl_end = cpl_end_reg[OTHER];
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
      wire src2_dst = overlap(src2_reg[g], src2_end_reg[g], dst_reg[OTHER], dst_end_reg[OTHER]);
      wire src2_pair = other_pair && overlap(
          src2_reg[g], src2_end_reg[g], pair_reg[OTHER], other_pair_end
      );
      wire src2_cpl = overlap(src2_reg[g], src2_end_reg[g], cpl_reg[OTHER], other_cpl_end);

      assign fill_hazard[g] = other_older &&
          ((outputs_live[OTHER] && (src0_dst || src0_pair || block_dst || block_pair ||
                                    src2_dst || src2_pair)) ||
           src0_cpl || block_cpl || src2_cpl);

      assign vec_bytes[g] = {3'b000, class_reg[g], 6'd0};
      assign half_bytes[g] = {4'b0000, class_reg[g], 5'd0};
      assign field_bytes[g] = curve_bytes(class_reg[g]);
      assign span_bytes[g] = curve_span(class_reg[g]);

      // commands of the fill and the drain
      reg [STEP_W-1:0] reads;
      reg [STEP_W-1:0] writes;
      reg [STEP_W-1:0] dst_writes;

      always @(*) begin
        case (kind)
          KIND_CRT: reads = inline_reg[g] ? 4'd10 : 4'd1;
          KIND_DH: reads = 4'd5;
          KIND_ECDH: reads = inline_reg[g] ? 4'd3 : 4'd2;
          KIND_X25519, KIND_SIGN: reads = inline_reg[g] ? 4'd2 : 4'd1;
          KIND_VERIFY: reads = 4'd5;
          default: reads = 4'd3;
        endcase
        case (kind)
          KIND_CRT: writes = inline_reg[g] ? 4'd3 : 4'd1;
          KIND_DH: writes = 4'd3;
          KIND_SIGN: writes = 4'd2;
          KIND_VERIFY: writes = 4'd0;
          default: writes = 4'd1;
        endcase
        case (kind)
          KIND_SIGN: dst_writes = 4'd2;
          KIND_VERIFY: dst_writes = 4'd0;
          default: dst_writes = 4'd1;
        endcase
      end

      assign fill_count[g*STEP_W+:STEP_W] = reads;
      assign drain_count[g*STEP_W+:STEP_W] = writes;
      assign drain_dst_count[g*STEP_W+:STEP_W] = dst_writes;

      // beats of the inline-key list, for a slot-key job as well
      wire [AGE_W-1:0] l_age = {{(AGE_W - 4) {1'b0}}, class_reg[g]};
      wire [AGE_W-1:0] f_age = {{(AGE_W - 9) {1'b0}}, span_bytes[g][12:4]};
      reg  [AGE_W-1:0] read_beats;
      reg  [AGE_W-1:0] write_beats;

      always @(*) begin
        case (kind)
          KIND_CRT: read_beats = CRT_READ_L * l_age + 1'b1;
          KIND_DH: read_beats = DH_READ_L * l_age;
          KIND_ECDH: read_beats = f_age + f_age + f_age;
          KIND_X25519: read_beats = 12'd4;
          KIND_SIGN: read_beats = f_age + f_age;
          KIND_VERIFY: read_beats = {f_age[AGE_W-3:0], 2'b00} + f_age;
          default: read_beats = PUB_READ_L * l_age + 1'b1;
        endcase
        case (kind)
          KIND_CRT, KIND_DH: write_beats = PRV_WRITE_L * l_age;
          KIND_ECDH: write_beats = f_age;
          KIND_X25519: write_beats = 12'd2;
          KIND_SIGN: write_beats = f_age + f_age;
          KIND_VERIFY: write_beats = {AGE_W{1'b0}};
          default: write_beats = PUB_WRITE_L * l_age;
        endcase
      end

      assign fill_time[g*AGE_W+:AGE_W] = FILL_FIXED + read_beats + read_beats;
      assign drain_time[g*AGE_W+:AGE_W] = DRAIN_FIXED + write_beats + write_beats;
      assign layout_last[g*`RPK_OPM_AW+:`RPK_OPM_AW] =
          (kind == KIND_PUB) ? `RPK_LAY_PUB_LAST : ecc ? `RPK_LAY_ECC_LAST : `RPK_LAY_PRV_LAST;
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
      KIND_CRT: begin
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
      KIND_ECDH: begin
        step_bytes = field_bytes[fill_slot];
        case (fill_step)
          4'd1: step_word = `RPK_LAY_ECC_IN0 + `RPK_LAY_ECC_Y;
          4'd2: step_word = `RPK_LAY_ECC_KEY;
          default: step_word = `RPK_LAY_ECC_IN0;
        endcase
      end
      KIND_VERIFY: begin
        step_bytes = field_bytes[fill_slot];
        case (fill_step)
          4'd1: step_word = `RPK_LAY_ECC_IN1;
          4'd2: step_word = `RPK_LAY_ECC_IN1 + `RPK_LAY_ECC_Y;
          4'd3: step_word = `RPK_LAY_ECC_IN2;
          4'd4: step_word = `RPK_LAY_ECC_IN2 + `RPK_LAY_ECC_Y;
          default: step_word = `RPK_LAY_ECC_IN0;
        endcase
      end
      default: begin
        // x25519 and ecdsa_sign read the input, then the inline scalar
        step_bytes = field_bytes[fill_slot];
        step_word  = (fill_step == 4'd1) ? `RPK_LAY_ECC_KEY : `RPK_LAY_ECC_IN0;
      end
    endcase
  end

  assign fill_addr = (fill_step == {STEP_W{1'b0}}) ? src0_reg[fill_slot] : fill_next_reg[fill_slot];
  assign fill_bytes = step_bytes;
  assign fill_word = step_word;
  assign fill_le = kind_reg[fill_slot] == KIND_X25519;

  // drain list: the result, then the refreshed pair with its strobes kept on a closed gate
  wire [KIND_W-1:0] drain_kind = kind_reg[drain_slot];
  wire drain_ecc = drain_kind >= KIND_ECDH;
  wire [STEP_W-1:0] drain_dst = drain_dst_count[drain_slot*STEP_W+:STEP_W];

  assign drain_addr = (drain_step == {STEP_W{1'b0}}) ? dst_reg[drain_slot] : pair_next_reg[drain_slot];
  assign drain_bytes = drain_ecc ? field_bytes[drain_slot] : vec_bytes[drain_slot];
  assign drain_word = drain_ecc ? ((drain_step == 4'd1) ? SIG_S : `RPK_LAY_ECC_RES) :
                      (drain_kind == KIND_PUB) ? `RPK_LAY_PUB_RES :
                      (drain_step == 4'd1) ? `RPK_LAY_PRV_AM_NEW :
                      (drain_step == 4'd2) ? `RPK_LAY_PRV_BM_NEW : `RPK_LAY_PRV_RES;
  assign drain_le = drain_kind == KIND_X25519;
  assign drain_keep = (drain_step >= drain_dst) && !drain_zero;
  assign drain_keep_n = (drain_step < drain_dst) || drain_zero;

  // descriptor fetch waits on the older job's outputs
  // the slot being fetched is the last claimed, the other one is older
  assign fetch_lo = fetch_lo_reg[!older_slot];
  assign fetch_hi = cpl_end_reg[!older_slot];
  assign probe_block = valid[older_slot] && ((outputs_live[older_slot] && (overlap(
      fetch_lo, fetch_hi, dst_reg[older_slot], dst_end_reg[older_slot]
  ) || ((((kind_reg[older_slot] == KIND_CRT) && inline_reg[older_slot]) ||
         (kind_reg[older_slot] == KIND_DH)) && overlap(
      fetch_lo, fetch_hi, pair_reg[older_slot], block_end_reg[older_slot]
  )))) || overlap(
      fetch_lo, fetch_hi, cpl_reg[older_slot], cpl_end_reg[older_slot]
  ));

  assign rec_addr = cpl_reg[rec_slot];

endmodule
