`include "rpk_defs.vh"

module rpk_job_record (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     claim,
    input  wire                     claim_slot,
    input  wire [  `RPK_RING_W-1:0] claim_ring,
    input  wire [   `RPK_SEQ_W-1:0] claim_seq,
    input  wire                     load,
    input  wire                     load_slot,
    input  wire [    `RPK_OP_W-1:0] load_opcode,
    input  wire [ `RPK_CLASS_W-1:0] load_class,
    input  wire [              7:0] load_flags,
    input  wire [  `RPK_SLOT_W-1:0] load_key_slot,
    input  wire [   `RPK_TAG_W-1:0] load_tag,
    input  wire [`RPK_SLOTS*32-1:0] slot_status,
    input  wire [              1:0] valid,
    input  wire                     rd_ar_fire,
    input  wire [  `RPK_SLOT_W-1:0] rd_ar_tag,
    input  wire [              1:0] restart,
    output wire [2*`RPK_RING_W-1:0] ring,
    output wire [ 2*`RPK_AGE_W-1:0] age,
    output wire [   `RPK_RINGS-1:0] ring_busy,
    // views of one slot each
    input  wire                     start_slot,
    output wire                     start_entropy,
    output wire [              5:0] start_words,
    input  wire                     exec_now,
    output wire [    `RPK_OP_W-1:0] job_opcode,
    output wire [ `RPK_CLASS_W-1:0] job_class,
    output wire                     job_ecc,
    input  wire                     exec_slot,
    output wire                     exec_ecc,
    output wire [  `RPK_SLOT_W-1:0] key_slot,
    output wire                     key_inline,
    output wire [              7:0] key_type,
    output wire [ `RPK_CLASS_W-1:0] key_class,
    output wire [             15:0] key_gen,
    input  wire                     rec_slot,
    output wire [  `RPK_RING_W-1:0] rec_ring,
    output wire [   `RPK_SEQ_W-1:0] rec_seq,
    output wire [   `RPK_TAG_W-1:0] rec_tag,
    output wire                     rec_irq,
    output wire                     fault_state
);

  localparam SLOTS = 2;
  localparam AGE_W = `RPK_AGE_W;
  localparam GEN_W = 16;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] AGE_ONE = 1;

  localparam [7:0] TYPE_NONE = 8'd0;
  localparam [7:0] TYPE_RSA = 8'd1;
  localparam [7:0] TYPE_ECC = 8'd2;

  reg     [     `RPK_RING_W-1:0] ring_reg        [0:SLOTS-1];
  reg     [      `RPK_SEQ_W-1:0] seq_reg         [0:SLOTS-1];
  reg     [      `RPK_TAG_W-1:0] tag_reg         [0:SLOTS-1];
  reg     [       `RPK_OP_W-1:0] opcode_reg      [0:SLOTS-1];
  reg     [    `RPK_CLASS_W-1:0] class_reg       [0:SLOTS-1];
  reg                            irq_reg         [0:SLOTS-1];
  reg                            inline_reg      [0:SLOTS-1];
  reg     [     `RPK_SLOT_W-1:0] key_slot_reg    [0:SLOTS-1];
  reg     [           GEN_W-1:0] gen_reg         [0:SLOTS-1];
  reg     [           AGE_W-1:0] age_reg         [0:SLOTS-1];
  reg     [`RPK_SLOTS*GEN_W-1:0] fetch_gen_reg;

  // complements of the fields that name a job's operation, key and record, and second copies of
  // the record's fields
  reg     [     `RPK_RING_W-1:0] ring_n_reg      [0:SLOTS-1];
  reg     [      `RPK_SEQ_W-1:0] seq_n_reg       [0:SLOTS-1];
  reg     [      `RPK_TAG_W-1:0] tag_n_reg       [0:SLOTS-1];
  reg     [       `RPK_OP_W-1:0] opcode_n_reg    [0:SLOTS-1];
  reg     [    `RPK_CLASS_W-1:0] class_n_reg     [0:SLOTS-1];
  reg                            irq_n_reg       [0:SLOTS-1];
  reg                            inline_n_reg    [0:SLOTS-1];
  reg     [     `RPK_SLOT_W-1:0] key_slot_n_reg  [0:SLOTS-1];
  reg     [     `RPK_RING_W-1:0] ring_t_reg      [0:SLOTS-1];
  reg     [      `RPK_SEQ_W-1:0] seq_t_reg       [0:SLOTS-1];
  reg     [      `RPK_TAG_W-1:0] tag_t_reg       [0:SLOTS-1];
  reg                            irq_t_reg       [0:SLOTS-1];
  wire    [     `RPK_RING_W-1:0] ring_vote       [0:SLOTS-1];
  wire    [      `RPK_SEQ_W-1:0] seq_vote        [0:SLOTS-1];
  wire    [      `RPK_TAG_W-1:0] tag_vote        [0:SLOTS-1];
  wire                           irq_vote        [0:SLOTS-1];
  reg                            fault_state_reg;

  wire                           slot_opcode;
  wire                           start_ecc_draw;
  wire                           start_sign;
  wire    [                 5:0] ecc_words;
  wire    [           SLOTS-1:0] field_bad;

  integer                        s;
  integer                        k;

  // the key store judges only slot keys of the private opcodes
  assign slot_opcode = (load_opcode == `RPK_OP_RSA_CRT) || (load_opcode == `RPK_OP_ECDSA_SIGN) ||
      (load_opcode == `RPK_OP_ECDH) || (load_opcode == `RPK_OP_X25519);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        ring_reg[s]       <= {`RPK_RING_W{1'b0}};
        ring_n_reg[s]     <= {`RPK_RING_W{1'b1}};
        ring_t_reg[s]     <= {`RPK_RING_W{1'b0}};
        irq_reg[s]        <= 1'b0;
        irq_n_reg[s]      <= 1'b1;
        irq_t_reg[s]      <= 1'b0;
        opcode_reg[s]     <= {`RPK_OP_W{1'b0}};
        opcode_n_reg[s]   <= {`RPK_OP_W{1'b1}};
        class_reg[s]      <= {`RPK_CLASS_W{1'b0}};
        class_n_reg[s]    <= {`RPK_CLASS_W{1'b1}};
        inline_reg[s]     <= 1'b1;
        inline_n_reg[s]   <= 1'b0;
        key_slot_reg[s]   <= {`RPK_SLOT_W{1'b0}};
        key_slot_n_reg[s] <= {`RPK_SLOT_W{1'b1}};
        gen_reg[s]        <= {GEN_W{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (claim && (claim_slot == s[0])) begin
          ring_reg[s]   <= claim_ring;
          ring_n_reg[s] <= ~claim_ring;
          ring_t_reg[s] <= claim_ring;
          irq_reg[s]    <= 1'b0;
          irq_n_reg[s]  <= 1'b1;
          irq_t_reg[s]  <= 1'b0;
        end
        if (load && (load_slot == s[0])) begin
          opcode_reg[s]     <= load_opcode;
          opcode_n_reg[s]   <= ~load_opcode;
          class_reg[s]      <= load_class;
          class_n_reg[s]    <= ~load_class;
          irq_reg[s]        <= load_flags[`RPK_FLAG_IRQ];
          irq_n_reg[s]      <= !load_flags[`RPK_FLAG_IRQ];
          irq_t_reg[s]      <= load_flags[`RPK_FLAG_IRQ];
          inline_reg[s]     <= load_flags[`RPK_FLAG_KEY_INLINE] || !slot_opcode;
          inline_n_reg[s]   <= !(load_flags[`RPK_FLAG_KEY_INLINE] || !slot_opcode);
          key_slot_reg[s]   <= load_key_slot;
          key_slot_n_reg[s] <= ~load_key_slot;
          gen_reg[s]        <= fetch_gen_reg[load_key_slot*GEN_W+:GEN_W];
        end
      end
    end
  end

  // The slot is named only by the descriptor's data, and a reload can land while the read is
  // out. Every slot's generation is kept from the claim, so such a reload fails the job.
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_gen_reg <= {(`RPK_SLOTS * GEN_W) {1'b0}};
    end else if (claim) begin
      for (k = 0; k < `RPK_SLOTS; k = k + 1) begin
        fetch_gen_reg[k*GEN_W+:GEN_W] <= slot_status[k*32+16+:GEN_W];
      end
    end
  end

  // Sequence and tag are left without reset. Every use is qualified by the slot's state, and
  // they are written at claim and at the descriptor's load before that state is entered.
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (claim && (claim_slot == s[0])) begin
        seq_reg[s]   <= claim_seq;
        seq_n_reg[s] <= ~claim_seq;
        seq_t_reg[s] <= claim_seq;
        tag_reg[s]   <= {`RPK_TAG_W{1'b0}};
        tag_n_reg[s] <= {`RPK_TAG_W{1'b1}};
        tag_t_reg[s] <= {`RPK_TAG_W{1'b0}};
      end
      if (load && (load_slot == s[0])) begin
        tag_reg[s]   <= load_tag;
        tag_n_reg[s] <= ~load_tag;
        tag_t_reg[s] <= load_tag;
      end
    end
  end

  // job age, from t0 and again from release
  // an idle slot's age is saturated, as after a long wait
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        age_reg[s] <= AGE_MAX;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (rd_ar_fire && !rd_ar_tag[2] && (rd_ar_tag[1] == s[0])) begin
          age_reg[s] <= AGE_ONE;
        end else if (restart[s]) begin
          age_reg[s] <= AGE_ONE;
        end else if (age_reg[s] != AGE_MAX) begin
          age_reg[s] <= age_reg[s] + AGE_ONE;
        end
      end
    end
  end

  assign ring = {ring_vote[1], ring_vote[0]};
  assign age  = {age_reg[1], age_reg[0]};

  genvar r;
  generate
    for (r = 0; r < `RPK_RINGS; r = r + 1) begin : gen_busy
      assign ring_busy[r] = (valid[0] && (ring_vote[0] == r)) || (valid[1] && (ring_vote[1] == r));
    end
  endgenerate

  function is_ecc;
    input [`RPK_OP_W-1:0] opcode;
    begin
      is_ecc = (opcode == `RPK_OP_ECDSA_SIGN) || (opcode == `RPK_OP_ECDSA_VERIFY) ||
          (opcode == `RPK_OP_ECDH) || (opcode == `RPK_OP_X25519);
    end
  endfunction

  // Entropy words of the job that starts. ECDSA_SIGN takes twice the ECDH count, its nonce's
  // m + 1 words on top, and ECDSA_VERIFY takes none.
  assign start_ecc_draw = is_ecc(
      opcode_reg[start_slot]
  ) && (opcode_reg[start_slot] != `RPK_OP_ECDSA_VERIFY);
  assign start_sign = opcode_reg[start_slot] == `RPK_OP_ECDSA_SIGN;
  assign ecc_words = `RPK_ENT_WORDS_ECC(class_reg[start_slot]);
  assign start_entropy = (opcode_reg[start_slot] == `RPK_OP_RSA_CRT) ||
                         (opcode_reg[start_slot] == `RPK_OP_DH_MODEXP) || start_ecc_draw;
  assign start_words = start_sign ? {ecc_words[4:0], 1'b0} : start_ecc_draw ? ecc_words :
                       (opcode_reg[start_slot] == `RPK_OP_RSA_CRT) ? `RPK_ENT_WORDS_CRT :
                       `RPK_ENT_WORDS_DH;

  assign job_opcode = opcode_reg[exec_now];
  assign job_class = class_reg[exec_now];
  assign job_ecc = is_ecc(opcode_reg[exec_now]);

  assign exec_ecc = is_ecc(opcode_reg[exec_slot]);

  assign key_slot = key_slot_reg[exec_slot];
  assign key_inline = inline_reg[exec_slot];
  assign key_type = (opcode_reg[exec_slot] == `RPK_OP_RSA_CRT) ? TYPE_RSA :
                    ((opcode_reg[exec_slot] == `RPK_OP_ECDSA_SIGN) ||
                     (opcode_reg[exec_slot] == `RPK_OP_ECDH) ||
                     (opcode_reg[exec_slot] == `RPK_OP_X25519)) ? TYPE_ECC : TYPE_NONE;
  assign key_class = class_reg[exec_slot];
  assign key_gen = gen_reg[exec_slot];

  // A field that differs from its complement in a held slot is a state fault, flagged a cycle
  // later. Sequence and tag have no reset, so an empty slot is not compared.
  genvar f;
  generate
    for (f = 0; f < SLOTS; f = f + 1) begin : gen_check
      // the record's fields still go out after the alarm, so they are read through a vote
      assign ring_vote[f] = (ring_reg[f] & ~ring_n_reg[f]) | (ring_reg[f] & ring_t_reg[f]) |
          (~ring_n_reg[f] & ring_t_reg[f]);
      assign seq_vote[f] = (seq_reg[f] & ~seq_n_reg[f]) | (seq_reg[f] & seq_t_reg[f]) |
          (~seq_n_reg[f] & seq_t_reg[f]);
      assign tag_vote[f] = (tag_reg[f] & ~tag_n_reg[f]) | (tag_reg[f] & tag_t_reg[f]) |
          (~tag_n_reg[f] & tag_t_reg[f]);
      assign irq_vote[f] = (irq_reg[f] & ~irq_n_reg[f]) | (irq_reg[f] & irq_t_reg[f]) |
          (~irq_n_reg[f] & irq_t_reg[f]);
      assign field_bad[f] = valid[f] && ((ring_reg[f] != ~ring_n_reg[f]) ||
          (ring_reg[f] != ring_t_reg[f]) || (seq_reg[f] != ~seq_n_reg[f]) ||
          (seq_reg[f] != seq_t_reg[f]) || (tag_reg[f] != ~tag_n_reg[f]) ||
          (tag_reg[f] != tag_t_reg[f]) || (irq_reg[f] != irq_t_reg[f]) ||
          (opcode_reg[f] != ~opcode_n_reg[f]) || (class_reg[f] != ~class_n_reg[f]) ||
          (irq_reg[f] == irq_n_reg[f]) || (inline_reg[f] == inline_n_reg[f]) ||
          (key_slot_reg[f] != ~key_slot_n_reg[f]));
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_state_reg <= 1'b0;
    end else begin
      fault_state_reg <= |field_bad;
    end
  end

  assign fault_state = fault_state_reg;

  assign rec_ring = ring_vote[rec_slot];
  assign rec_seq = seq_vote[rec_slot];
  assign rec_tag = tag_vote[rec_slot];
  assign rec_irq = irq_vote[rec_slot];

  wire unused_bits = ^{rd_ar_tag[0], load_flags[7:2]};

endmodule
