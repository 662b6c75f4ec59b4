`include "rpk_defs.vh"

module rpk_desc (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire [            `RPK_RINGS-1:0] ring_enable,
    input  wire [            `RPK_RINGS-1:0] ring_abort,
    input  wire                              engine_abort,
    input  wire                              halt,
    output wire                              fault_state,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] ring_base,
    input  wire [          `RPK_RINGS*4-1:0] ring_size,
    input  wire [ `RPK_RINGS*`RPK_SEQ_W-1:0] ring_head,
    input  wire [ `RPK_RINGS*`RPK_SEQ_W-1:0] ring_tail,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_base,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_limit,
    input  wire [            `RPK_RINGS-1:0] ring_busy,
    output wire [            `RPK_RINGS-1:0] ring_abort_done,
    input  wire                              abort_clear,
    output wire [            `RPK_RINGS-1:0] eligible,
    output wire                              take,
    input  wire                              grant_valid,
    input  wire [           `RPK_RING_W-1:0] grant_ring,
    input  wire                              slot_free,
    input  wire                              slot_id,
    output wire                              claim,
    output wire                              claim_sweep,
    output wire [           `RPK_RING_W-1:0] claim_ring,
    output wire [            `RPK_SEQ_W-1:0] claim_seq,
    output wire [           `RPK_AXI_AW-1:0] claim_addr,
    input  wire                              probe_block,
    output wire                              load,
    output wire [            `RPK_ERR_W-1:0] load_err,
    output wire [             `RPK_OP_W-1:0] load_opcode,
    output wire [          `RPK_CLASS_W-1:0] load_class,
    output wire [                       7:0] load_flags,
    output wire [                       7:0] load_slot,
    output wire [                      31:0] load_tag,
    output wire [           `RPK_AXI_AW-1:0] load_keyptr,
    output wire [           `RPK_AXI_AW-1:0] load_src0,
    output wire [           `RPK_AXI_AW-1:0] load_src1,
    output wire [           `RPK_AXI_AW-1:0] load_src2,
    output wire [           `RPK_AXI_AW-1:0] load_dst,
    output wire                              rdc_valid,
    input  wire                              rdc_ready,
    output wire [           `RPK_RING_W-1:0] rdc_ring,
    output wire [           `RPK_AXI_AW-1:0] rdc_addr,
    output wire [                      12:0] rdc_bytes,
    output wire [                       2:0] rdc_tag,
    input  wire                              rdr_valid,
    input  wire [                       1:0] rdr_err,
    input  wire [                       2:0] rdr_tag,
    input  wire                              rdd_valid,
    input  wire [           `RPK_AXI_DW-1:0] rdd_data
);

  localparam AW = `RPK_AXI_AW;
  localparam SW = `RPK_SEQ_W;
  localparam RW = `RPK_RING_W;
  localparam BW = 13;
  localparam PTRS = 5;
  localparam P_KEY = 0;
  localparam P_SRC0 = 1;
  localparam P_SRC1 = 2;
  localparam P_SRC2 = 3;
  localparam P_DST = 4;

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_CLAIM = 4'd1;
  localparam [3:0] S_HAZARD = 4'd2;
  localparam [3:0] S_CMD = 4'd3;
  localparam [3:0] S_BEATS = 4'd4;
  localparam [3:0] S_DEC1 = 4'd5;
  localparam [3:0] S_DEC2 = 4'd6;
  localparam [3:0] S_LOAD = 4'd7;

  localparam [BW-1:0] DESC_BYTES = `RPK_DESC_BYTES;

  reg     [             3:0] state_reg;
  reg     [             3:0] state_n_reg;
  reg     [             3:0] state_next;
  reg     [          SW-1:0] fetch_reg       [0:`RPK_RINGS-1];
  reg     [          RW-1:0] ring_reg;
  reg     [          SW-1:0] seq_reg;
  reg     [          AW-1:0] addr_reg;
  reg                        sweep_reg;
  reg     [             1:0] beat_reg;
  reg                        bus_err_reg;
  reg     [           127:0] beat0_reg;
  reg     [           127:0] beat1_reg;
  reg     [           127:0] beat2_reg;
  reg     [             2:0] tag_reg;
  reg     [  `RPK_ERR_W-1:0] err_reg;

  // decode stage 1
  reg                        op_bad_reg;
  reg                        class_bad_reg;
  reg                        flags_bad_reg;
  reg                        unsupported_reg;
  reg     [        PTRS-1:0] used_reg;
  reg     [        PTRS-1:0] form_bad_reg;
  reg     [            AW:0] end_reg         [      0:PTRS-1];

  wire    [   `RPK_OP_W-1:0] opcode;
  wire    [`RPK_CLASS_W-1:0] job_class;
  wire    [             7:0] flags;
  wire    [             7:0] slot;
  wire    [            63:0] pointer         [      0:PTRS-1];
  wire                       key_inline;

  wire    [  `RPK_RINGS-1:0] sweep_ready;
  wire                       sweep_any;
  wire    [          RW-1:0] sweep_ring;
  wire    [          RW-1:0] pick_ring;
  wire    [          SW-1:0] pick_seq;
  wire    [          AW-1:0] pick_addr;
  wire    [             3:0] pick_size;
  wire    [          SW-1:0] pick_index;
  wire                       start_sweep;
  wire                       start_fetch;
  wire    [          AW-1:0] ring_win_base;
  wire    [          AW-1:0] ring_win_limit;
  wire    [        PTRS-1:0] outside;
  wire                       pointer_bad;

  reg                        op_known;
  reg                        op_built;
  reg                        class_ok;
  reg                        uses_slot;
  reg                        key_missing;
  reg     [        PTRS-1:0] uses;
  reg     [          BW-1:0] field_bytes     [      0:PTRS-1];
  reg     [          BW-1:0] curve_field;
  reg     [          BW-1:0] rsa_bytes;

  integer                    k;

  // ring eligibility
  genvar r;
  generate
    for (r = 0; r < `RPK_RINGS; r = r + 1) begin : gen_ring
      wire unfetched = ring_head[r*SW+:SW] != fetch_reg[r];
      assign eligible[r] = ring_enable[r] && !ring_abort[r] && !engine_abort && !halt && unfetched;
      assign sweep_ready[r] = ring_abort[r] && !engine_abort && !halt && unfetched;
      assign ring_abort_done[r] = ring_abort[r] && !engine_abort && !unfetched && !ring_busy[r] &&
          !((state_reg != S_IDLE) && (ring_reg == r));
    end
  endgenerate

  assign sweep_any = |sweep_ready;
  assign sweep_ring = sweep_ready[0] ? 2'd0 : sweep_ready[1] ? 2'd1 : sweep_ready[2] ? 2'd2 : 2'd3;
  assign start_sweep = (state_reg == S_IDLE) && slot_free && sweep_any;
  assign start_fetch = (state_reg == S_IDLE) && slot_free && !sweep_any && grant_valid;
  assign take = start_fetch;
  assign pick_ring = sweep_any ? sweep_ring : grant_ring;
  assign pick_seq = fetch_reg[pick_ring];
  assign pick_size = ring_size[pick_ring*4+:4];
  assign pick_index = pick_seq & ~({SW{1'b1}} << pick_size);
  assign pick_addr = ring_base[pick_ring*AW+:AW] + {{(AW - SW - 6) {1'b0}}, pick_index, 6'd0};

  // job fetch and sweep
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (start_sweep || start_fetch) begin
          state_next = S_CLAIM;
        end
      end
      S_CLAIM: state_next = sweep_reg ? S_LOAD : S_HAZARD;
      S_HAZARD: begin
        if (!probe_block && !engine_abort) begin
          state_next = S_CMD;
        end
      end
      S_CMD: begin
        if (rdc_ready) begin
          state_next = S_BEATS;
        end
      end
      S_BEATS: begin
        if (rdr_valid && !rdr_tag[2]) begin
          state_next = S_DEC1;
        end
      end
      S_DEC1:  state_next = S_DEC2;
      S_DEC2:  state_next = S_LOAD;
      S_LOAD:  state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      state_reg   <= S_IDLE;
      state_n_reg <= ~S_IDLE;
    end else begin
      state_reg   <= state_next;
      state_n_reg <= ~state_next;
    end
  end

  assign fault_state = state_reg != ~state_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < `RPK_RINGS; k = k + 1) begin
        fetch_reg[k] <= {SW{1'b0}};
      end
    end else if (abort_clear) begin
      for (k = 0; k < `RPK_RINGS; k = k + 1) begin
        fetch_reg[k] <= ring_tail[k*SW+:SW];
      end
    end else if ((state_reg == S_IDLE) && (start_sweep || start_fetch)) begin
      fetch_reg[pick_ring] <= pick_seq + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_reg  <= {RW{1'b0}};
      seq_reg   <= {SW{1'b0}};
      sweep_reg <= 1'b0;
      tag_reg   <= 3'd0;
    end else if (state_reg == S_IDLE) begin
      ring_reg  <= pick_ring;
      seq_reg   <= pick_seq;
      sweep_reg <= sweep_any;
      tag_reg   <= {1'b0, slot_id, 1'b0};
    end
  end

  // the address is used only in the claim and fetch states that follow its write
  always @(posedge clk) begin
    if (state_reg == S_IDLE) begin
      addr_reg <= pick_addr;
    end
  end

  // descriptor beats
  // Every job starts from zero beats, and a failed fetch drops the beats it got, so a sweep or
  // a DESC_BUS job decodes zeros rather than an older descriptor.
  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg    <= 2'd0;
      bus_err_reg <= 1'b0;
      beat0_reg   <= 128'd0;
      beat1_reg   <= 128'd0;
      beat2_reg   <= 128'd0;
    end else if (state_reg == S_CLAIM) begin
      beat0_reg <= 128'd0;
      beat1_reg <= 128'd0;
      beat2_reg <= 128'd0;
    end else if (state_reg == S_CMD) begin
      beat_reg    <= 2'd0;
      bus_err_reg <= 1'b0;
    end else if (state_reg == S_BEATS) begin
      if (rdr_valid && !rdr_tag[2] && (rdr_err != `RPK_DERR_OK)) begin
        bus_err_reg <= 1'b1;
        beat0_reg   <= 128'd0;
        beat1_reg   <= 128'd0;
        beat2_reg   <= 128'd0;
      end else if (rdd_valid) begin
        case (beat_reg)
          2'd0: beat0_reg <= rdd_data;
          2'd1: beat1_reg <= rdd_data;
          2'd2: beat2_reg <= rdd_data;
          default: ;
        endcase
      end
      if (rdd_valid) begin
        beat_reg <= beat_reg + 2'd1;
      end
    end
  end

  assign opcode = beat0_reg[`RPK_D0_OPCODE];
  assign job_class = beat0_reg[`RPK_D0_CLASS];
  assign flags = beat0_reg[`RPK_D0_FLAGS];
  assign slot = beat0_reg[`RPK_D0_SLOT];
  assign key_inline = flags[`RPK_FLAG_KEY_INLINE];
  assign pointer[P_KEY] = beat0_reg[`RPK_D0_KEYPTR];
  assign pointer[P_SRC0] = beat1_reg[`RPK_D1_SRC0];
  assign pointer[P_SRC1] = beat1_reg[`RPK_D1_SRC1];
  assign pointer[P_SRC2] = beat2_reg[`RPK_D2_SRC2];
  assign pointer[P_DST] = beat2_reg[`RPK_D2_DST];

  // field sizes per opcode
  always @(*) begin
    op_known = 1'b1;
    op_built = 1'b0;
    uses_slot = 1'b0;
    key_missing = 1'b0;
    uses = {PTRS{1'b0}};
    rsa_bytes = {3'b000, job_class[3:0], 6'd0};
    case (job_class)
      `RPK_CURVE_P256:   curve_field = 13'd32;
      `RPK_CURVE_P384:   curve_field = 13'd48;
      `RPK_CURVE_P521:   curve_field = 13'd80;
      `RPK_CURVE_X25519: curve_field = 13'd32;
      default:           curve_field = 13'd0;
    endcase
    for (k = 0; k < PTRS; k = k + 1) begin
      field_bytes[k] = {BW{1'b0}};
    end
    class_ok = (job_class >= `RPK_CLASS_MIN) && (job_class <= `RPK_CLASS_MAX);
    case (opcode)
      `RPK_OP_RSA_PUBLIC: begin
        op_built = 1'b1;
        uses[P_SRC0] = 1'b1;
        uses[P_SRC1] = 1'b1;
        uses[P_DST] = 1'b1;
        field_bytes[P_SRC0] = rsa_bytes;
        field_bytes[P_SRC1] = rsa_bytes + 13'd16;
        field_bytes[P_DST] = rsa_bytes;
      end
      `RPK_OP_RSA_CRT: begin
        op_built = 1'b1;
        uses_slot = !key_inline;
        uses[P_SRC0] = 1'b1;
        uses[P_KEY] = key_inline;
        uses[P_DST] = 1'b1;
        field_bytes[P_SRC0] = rsa_bytes;
        field_bytes[P_KEY] = {1'b0, job_class[3:0], 8'd0} + {3'b000, job_class[3:0], 6'd0} +
            {4'b0000, job_class[3:0], 5'd0} + 13'd16;
        field_bytes[P_DST] = rsa_bytes;
      end
      `RPK_OP_DH_MODEXP: begin
        op_built = 1'b1;
        key_missing = !key_inline;
        uses[P_SRC0] = 1'b1;
        uses[P_KEY] = 1'b1;
        uses[P_DST] = 1'b1;
        field_bytes[P_SRC0] = rsa_bytes;
        field_bytes[P_KEY] = {job_class[4:0], 8'd0};
        field_bytes[P_DST] = rsa_bytes;
      end
      `RPK_OP_ECDSA_SIGN: begin
        op_built = 1'b1;
        class_ok = (job_class >= `RPK_CURVE_P256) && (job_class <= `RPK_CURVE_P521);
        uses_slot = !key_inline;
        uses[P_SRC0] = 1'b1;
        uses[P_KEY] = key_inline;
        uses[P_DST] = 1'b1;
        field_bytes[P_SRC0] = curve_field;
        field_bytes[P_KEY] = curve_field;
        field_bytes[P_DST] = {curve_field[BW-2:0], 1'b0};
      end
      `RPK_OP_ECDSA_VERIFY: begin
        op_built = 1'b1;
        class_ok = (job_class >= `RPK_CURVE_P256) && (job_class <= `RPK_CURVE_P521);
        uses[P_SRC0] = 1'b1;
        uses[P_SRC1] = 1'b1;
        uses[P_SRC2] = 1'b1;
        field_bytes[P_SRC0] = curve_field;
        field_bytes[P_SRC1] = {curve_field[BW-2:0], 1'b0};
        field_bytes[P_SRC2] = {curve_field[BW-2:0], 1'b0};
      end
      `RPK_OP_ECDH: begin
        op_built = 1'b1;
        class_ok = (job_class >= `RPK_CURVE_P256) && (job_class <= `RPK_CURVE_P521);
        uses_slot = !key_inline;
        uses[P_SRC0] = 1'b1;
        uses[P_KEY] = key_inline;
        uses[P_DST] = 1'b1;
        field_bytes[P_SRC0] = {curve_field[BW-2:0], 1'b0};
        field_bytes[P_KEY] = curve_field;
        field_bytes[P_DST] = curve_field;
      end
      `RPK_OP_X25519: begin
        op_built = 1'b1;
        class_ok = job_class == `RPK_CURVE_X25519;
        uses_slot = !key_inline;
        uses[P_SRC0] = 1'b1;
        uses[P_KEY] = key_inline;
        uses[P_DST] = 1'b1;
        field_bytes[P_SRC0] = curve_field;
        field_bytes[P_KEY] = curve_field;
        field_bytes[P_DST] = curve_field;
      end
      default: op_known = 1'b0;
    endcase
  end

  // decode stage 1: codes, alignment and field ends
  always @(posedge clk) begin
    if (!rst_n) begin
      op_bad_reg      <= 1'b0;
      class_bad_reg   <= 1'b0;
      flags_bad_reg   <= 1'b0;
      unsupported_reg <= 1'b0;
      used_reg        <= {PTRS{1'b0}};
      form_bad_reg    <= {PTRS{1'b0}};
      for (k = 0; k < PTRS; k = k + 1) begin
        end_reg[k] <= {(AW + 1) {1'b0}};
      end
    end else begin
      if (state_reg == S_DEC1) begin
        op_bad_reg <= !op_known;
        class_bad_reg <= !class_ok;
        flags_bad_reg <= ((flags & ~`RPK_FLAGS_DEFINED) != 8'd0) ||
          (uses_slot && (slot >= `RPK_SLOTS)) || key_missing;
        unsupported_reg <= !op_built;
        used_reg <= uses;
        for (k = 0; k < PTRS; k = k + 1) begin
          form_bad_reg[k] <= (pointer[k][3:0] != 4'd0) || (pointer[k][63:AW] != {(64 - AW) {1'b0}});
          end_reg[k] <= {1'b0, pointer[k][AW-1:0]} + {{(AW + 1 - BW) {1'b0}}, field_bytes[k]};
        end
      end
    end
  end

  // decode stage 2: window
  assign ring_win_base  = win_base[ring_reg*AW+:AW];
  assign ring_win_limit = win_limit[ring_reg*AW+:AW];

  generate
    for (r = 0; r < PTRS; r = r + 1) begin : gen_ptr
      assign outside[r] = used_reg[r] && (form_bad_reg[r] ||
                                          (pointer[r][AW-1:0] < ring_win_base) ||
                                          (end_reg[r] > {1'b0, ring_win_limit}));
    end
  endgenerate

  assign pointer_bad = |outside;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= `RPK_ERR_OK;
    end else if (state_reg == S_DEC2) begin
      if (bus_err_reg) begin
        err_reg <= `RPK_ERR_DESC_BUS;
      end else if (op_bad_reg) begin
        err_reg <= `RPK_ERR_BAD_OPCODE;
      end else if (class_bad_reg) begin
        err_reg <= `RPK_ERR_BAD_CLASS;
      end else if (flags_bad_reg) begin
        err_reg <= `RPK_ERR_BAD_FLAGS;
      end else if (pointer_bad) begin
        err_reg <= `RPK_ERR_BAD_POINTER;
      end else if (unsupported_reg) begin
        err_reg <= `RPK_ERR_UNSUPPORTED;
      end else begin
        err_reg <= `RPK_ERR_OK;
      end
    end else if (state_reg == S_CLAIM) begin
      err_reg <= `RPK_ERR_ABORTED;
    end
  end

  assign claim = state_reg == S_CLAIM;
  assign claim_sweep = sweep_reg;
  assign claim_ring = ring_reg;
  assign claim_seq = seq_reg;
  assign claim_addr = addr_reg;

  assign load = state_reg == S_LOAD;
  assign load_err = err_reg;
  // A sweep presents zeros from its claim on, so the fields that the job's address decode
  // reads hold for the cycle before the load.
  assign load_opcode = sweep_reg ? 8'd0 : opcode;
  assign load_class = sweep_reg ? {`RPK_CLASS_W{1'b0}} : job_class;
  assign load_flags = (sweep_reg || bus_err_reg) ? 8'd0 : flags;
  assign load_slot = slot;
  assign load_tag = (sweep_reg || bus_err_reg) ? 32'd0 : beat0_reg[`RPK_D0_TAG];
  assign load_keyptr = sweep_reg ? {AW{1'b0}} : pointer[P_KEY][AW-1:0];
  assign load_src0 = sweep_reg ? {AW{1'b0}} : pointer[P_SRC0][AW-1:0];
  assign load_src1 = sweep_reg ? {AW{1'b0}} : pointer[P_SRC1][AW-1:0];
  assign load_src2 = sweep_reg ? {AW{1'b0}} : pointer[P_SRC2][AW-1:0];
  assign load_dst = sweep_reg ? {AW{1'b0}} : pointer[P_DST][AW-1:0];

  assign rdc_valid = (state_reg == S_CMD) && !engine_abort;
  assign rdc_ring = ring_reg;
  assign rdc_addr = addr_reg;
  assign rdc_bytes = DESC_BYTES;
  assign rdc_tag = tag_reg;

  wire unused_tag = ^rdr_tag[1:0];

endmodule
