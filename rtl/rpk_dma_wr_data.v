`include "rpk_defs.vh"

module rpk_dma_wr_data (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   drop,
    input  wire                   drop_n,
    input  wire                   zeroize,
    input  wire                   slot_fire,
    input  wire                   slot_first,
    input  wire                   slot_second,
    input  wire                   slot_read,
    input  wire [`RPK_WORD_W-1:0] slot_literal,
    input  wire [`RPK_AXI_SW-1:0] slot_strb,
    input  wire                   slot_last,
    input  wire                   slot_last_n,
    input  wire                   slot_last_t,
    input  wire                   slot_burst_first,
    input  wire                   slot_burst_first_n,
    input  wire                   slot_burst_first_t,
    input  wire                   slot_cmd_first,
    input  wire                   slot_cmd_first_n,
    input  wire                   slot_kind,
    input  wire                   slot_kind_n,
    input  wire                   slot_keep,
    input  wire                   slot_keep_n,
    input  wire [`RPK_GATE_W-1:0] slot_gate,
    input  wire [`RPK_GATE_W-1:0] slot_gate_n,
    input  wire [            2:0] slot_pad,
    input  wire                   slot_le,
    input  wire [`RPK_CODE_W-1:0] d_rcode,
    input  wire                   place_push,
    input  wire                   place_record,
    input  wire                   place_bank,
    input  wire                   place_le,
    input  wire [`RPK_OPM_AW-1:0] place_start,
    input  wire [           10:0] place_words,
    input  wire [            9:0] place_beats,
    output wire                   place_room,
    output wire                   beat_room,
    input  wire                   aw_credit,
    output wire                   burst_start,
    output wire [`RPK_AXI_DW-1:0] m_axi_wdata,
    output wire [`RPK_AXI_SW-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    output wire                   mark_valid,
    output wire                   mark_int,
    output wire                   mark_int_n,
    output wire                   mark_kill,
    output wire                   mark_kill_n,
    output wire                   fault_gate,
    output wire                   fault_state,
    output wire                   fault_counter,
    output wire                   zeroize_busy,
    output wire                   busy
);

  localparam LAT = `RPK_RD_LAT + 1;
  localparam PAD_W = 3;
  localparam INFO_W = `RPK_AXI_SW + 7 + 2 * `RPK_GATE_W + PAD_W + 1;
  localparam MARKS_W = 5;
  localparam LINE_W = MARKS_W + INFO_W;
  localparam CODES_W = 3 * `RPK_CODE_W;
  localparam BEAT_W = CODES_W + LINE_W;
  localparam BURST_FIRST_BIT = CODES_W + INFO_W - `RPK_AXI_SW - 2;
  localparam BEAT_DEPTH = 4;
  localparam COUNT_W = $clog2(BEAT_DEPTH + 1);
  localparam [COUNT_W:0] BEAT_SLOTS = BEAT_DEPTH;
  localparam [COUNT_W:0] ONE = 1;
  localparam WORDS_W = 11;
  localparam BEATS_W = 10;
  localparam PLACE_W = 3 + `RPK_OPM_AW + WORDS_W + BEATS_W;
  localparam PLACE_DEPTH = 8;
  localparam PLACE_COUNT_W = $clog2(PLACE_DEPTH + 1);
  localparam SLOTS = 3;
  localparam [`RPK_OPM_AW-1:0] STEP = 2;
  localparam [WORDS_W-1:0] WORD_STEP = 2;
  localparam [BEATS_W-1:0] BEAT_ONE = 1;

  // read latency line
  reg     [          LAT-1:0] dl_valid_reg;
  reg     [          LAT-1:0] dl_first_reg;
  reg     [          LAT-1:0] dl_second_reg;
  reg     [          LAT-1:0] dl_read_reg;
  reg     [  `RPK_WORD_W-1:0] dl_literal_reg            [  0:LAT-1];
  reg     [       LINE_W-1:0] dl_info_reg               [  0:LAT-1];

  // the line's control bits again, complemented and true, read through a vote
  reg     [          LAT-1:0] dl_valid_n_reg;
  reg     [          LAT-1:0] dl_valid_t_reg;
  reg     [          LAT-1:0] dl_first_n_reg;
  reg     [          LAT-1:0] dl_first_t_reg;
  reg     [          LAT-1:0] dl_second_n_reg;
  reg     [          LAT-1:0] dl_second_t_reg;
  reg     [          LAT-1:0] dl_read_n_reg;
  wire    [          LAT-1:0] dl_valid;
  wire    [          LAT-1:0] dl_first;
  wire    [          LAT-1:0] dl_second;
  wire                        line_bad;

  // beat assembly
  reg     [  `RPK_CODE_W-1:0] as_carry_reg;
  reg     [  `RPK_CODE_W-1:0] as_first_reg;

  // last stage before the write data
  reg                         w_valid_reg;
  reg                         w_valid_n_reg;
  reg                         w_valid_t_reg;
  reg                         fault_state_reg;
  reg                         wipe_pend_reg;
  reg     [  `RPK_CODE_W-1:0] w_code_0_reg;
  reg     [  `RPK_CODE_W-1:0] w_code_1_reg;
  reg     [  `RPK_CODE_W-1:0] w_code_2_reg;
  reg     [  `RPK_AXI_SW-1:0] w_strb_reg;
  reg                         w_last_reg;
  reg                         w_last_n_reg;
  reg                         w_last_t_reg;
  reg                         w_burst_first_reg;
  reg                         w_burst_first_n_reg;
  reg                         w_burst_first_t_reg;
  reg                         w_cmd_first_reg;
  reg                         w_cmd_first_n_reg;
  reg                         w_kind_reg;
  reg                         w_kind_n_reg;
  reg                         gate_fault_seen_reg;
  reg                         w_keep_reg;
  reg                         w_keep_n_reg;
  reg     [  `RPK_GATE_W-1:0] w_gate_reg;
  reg     [  `RPK_GATE_W-1:0] w_gate_n_reg;
  reg     [        PAD_W-1:0] w_pad_reg;
  reg                         w_le_reg;
  reg                         w_kill_reg;
  reg                         w_kill_n_reg;
  reg                         int_sticky_reg;
  reg                         int_sticky_n_reg;
  reg                         kill_sticky_reg;
  reg                         kill_sticky_n_reg;
  reg                         fault_gate_reg;

  // places the last stage expects
  reg     [   `RPK_ECC_W-1:0] w_fold_reg                [0:SLOTS-1];
  reg     [      BEATS_W-1:0] ex_beat_reg;
  reg     [  `RPK_OPM_AW-1:0] ex_addr_reg;
  reg     [      WORDS_W-1:0] ex_index_reg;
  reg     [  `RPK_OPM_AW-1:0] ex_base_addr;
  reg     [      WORDS_W-1:0] ex_base_index;
  reg     [  `RPK_OPM_AW-1:0] ex_slot_addr              [0:SLOTS-1];
  reg     [   `RPK_ECC_W-1:0] ex_slot_fold              [0:SLOTS-1];
  wire    [   `RPK_ECC_W-1:0] ex_fold                   [0:SLOTS-1];
  wire    [      PLACE_W-1:0] place_s_data;
  wire    [      PLACE_W-1:0] place_m_data;
  wire                        place_m_valid;
  wire                        place_pop;
  wire                        unused_place_zeroize_busy;
  wire    [PLACE_COUNT_W-1:0] unused_place_count;
  wire                        pl_record;
  wire                        pl_bank;
  wire                        pl_le;
  wire    [  `RPK_OPM_AW-1:0] pl_start;
  wire    [      WORDS_W-1:0] pl_words;
  wire    [      BEATS_W-1:0] pl_beats;
  wire                        ex_first;
  wire                        ex_last;
  wire    [  `RPK_CODE_W-1:0] check_code                [0:SLOTS-1];

  reg     [        COUNT_W:0] pending_second;
  integer                     s;
  integer                     e;

  wire    [       LINE_W-1:0] slot_info;
  wire    [  `RPK_CODE_W-1:0] literal_code;
  wire    [  `RPK_CODE_W-1:0] dl_code;
  wire                        as_push;
  wire                        unused_beat_s_ready;
  wire                        beat_m_valid;
  wire                        beat_pop;
  wire    [       BEAT_W-1:0] beat_s_data;
  wire    [       BEAT_W-1:0] beat_m_data;
  wire    [      COUNT_W-1:0] beat_count;
  wire                        beat_fault;
  wire                        place_fault;
  wire                        bt_burst_first;
  wire                        bt_burst_first_n;
  wire                        bt_burst_first_t;
  wire                        w_valid;
  wire                        w_last;
  wire                        marks_bad;
  wire                        w_fire;
  wire                        w_load;
  wire                        w_valid_next;
  wire                        w_hold;
  wire                        wipe;
  wire                        unused_beat_zeroize_busy;

  wire    [              2:0] code_bad;
  wire    [  `RPK_WORD_W-1:0] unused_data_0;
  wire    [  `RPK_WORD_W-1:0] unused_data_1;
  wire    [  `RPK_WORD_W-1:0] unused_data_2;
  wire    [  `RPK_CODE_W-1:0] unused_fixed_0;
  wire    [  `RPK_CODE_W-1:0] unused_fixed_1;
  wire    [  `RPK_CODE_W-1:0] unused_fixed_2;
  wire    [              2:0] single_err;
  wire    [              2:0] double_err;
  wire                        int_now;
  wire                        int_now_n;
  wire                        kill_now;
  wire                        kill_now_n;
  wire                        rails_bad;
  wire    [  `RPK_AXI_DW-1:0] beat_data;
  wire                        gate_illegal;
  wire                        stop;
  wire                        stop_n;

  assign slot_info = {
    slot_last_n,
    slot_last_t,
    slot_burst_first_n,
    slot_burst_first_t,
    slot_cmd_first_n,
    slot_strb,
    slot_last,
    slot_burst_first,
    slot_cmd_first,
    slot_kind,
    slot_kind_n,
    slot_keep,
    slot_keep_n,
    slot_gate,
    slot_gate_n,
    slot_pad,
    slot_le
  };

  // second words in the latency line still need a beat slot
  always @(*) begin
    pending_second = {(COUNT_W + 1) {1'b0}};
    for (s = 0; s < LAT; s = s + 1) begin
      pending_second = pending_second + ((dl_valid[s] && dl_second[s]) ? ONE : {(COUNT_W + 1) {1'b0}});
    end
  end

  assign beat_room = ({1'b0, beat_count} + pending_second) < BEAT_SLOTS;

  // words return RPK_RD_LAT cycles after the registered port request
  always @(posedge clk) begin
    if (!rst_n) begin
      dl_valid_reg   <= {LAT{1'b0}};
      dl_valid_n_reg <= {LAT{1'b1}};
      dl_valid_t_reg <= {LAT{1'b0}};
    end else begin
      dl_valid_reg   <= {dl_valid[LAT-2:0], slot_fire};
      dl_valid_n_reg <= ~{dl_valid[LAT-2:0], slot_fire};
      dl_valid_t_reg <= {dl_valid[LAT-2:0], slot_fire};
    end
  end

  always @(posedge clk) begin
    dl_first_reg    <= {dl_first[LAT-2:0], slot_first};
    dl_first_n_reg  <= ~{dl_first[LAT-2:0], slot_first};
    dl_first_t_reg  <= {dl_first[LAT-2:0], slot_first};
    dl_second_reg   <= {dl_second[LAT-2:0], slot_second};
    dl_second_n_reg <= ~{dl_second[LAT-2:0], slot_second};
    dl_second_t_reg <= {dl_second[LAT-2:0], slot_second};
    dl_read_reg     <= {dl_read_reg[LAT-2:0], slot_read};
    dl_read_n_reg   <= ~{dl_read_reg[LAT-2:0], slot_read};
    dl_info_reg[0]  <= slot_info;
    for (s = 1; s < LAT; s = s + 1) begin
      dl_info_reg[s] <= dl_info_reg[s-1];
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < LAT; s = s + 1) begin
      if (zeroize) begin
        dl_literal_reg[s] <= {`RPK_WORD_W{1'b0}};
      end else if (s == 0) begin
        dl_literal_reg[s] <= slot_literal;
      end else begin
        dl_literal_reg[s] <= dl_literal_reg[s-1];
      end
    end
  end

  assign dl_valid = (dl_valid_reg & ~dl_valid_n_reg) | (dl_valid_reg & dl_valid_t_reg) |
      (~dl_valid_n_reg & dl_valid_t_reg);
  assign dl_first = (dl_first_reg & ~dl_first_n_reg) | (dl_first_reg & dl_first_t_reg) |
      (~dl_first_n_reg & dl_first_t_reg);
  assign dl_second = (dl_second_reg & ~dl_second_n_reg) | (dl_second_reg & dl_second_t_reg) |
      (~dl_second_n_reg & dl_second_t_reg);

  // first, second and read bits only mean something in a valid stage
  assign line_bad = (dl_valid_reg != ~dl_valid_n_reg) || (dl_valid_reg != dl_valid_t_reg) ||
      ((dl_valid & ((dl_first_reg ^ ~dl_first_n_reg) | (dl_first_reg ^ dl_first_t_reg) |
                    (dl_second_reg ^ ~dl_second_n_reg) | (dl_second_reg ^ dl_second_t_reg) |
                    (dl_read_reg ^ ~dl_read_n_reg))) != {LAT{1'b0}});

  // beat assembly, codewords keep their check bits up to the last stage and
  // record words are encoded here so that every word of a beat is checked
  rpk_secded_enc u_literal_enc (
      .data(dl_literal_reg[LAT-1]),
      .code(literal_code)
  );

  // words still returning after a flush are not kept
  assign dl_code = (dl_read_reg[LAT-1] && !drop) ? d_rcode : literal_code;
  assign as_push = dl_valid[LAT-1] && dl_second[LAT-1];

  always @(posedge clk) begin
    if (zeroize) begin
      as_carry_reg <= {`RPK_CODE_W{1'b0}};
      as_first_reg <= {`RPK_CODE_W{1'b0}};
    end else begin
      if (dl_valid[LAT-1] && !dl_first[LAT-1]) begin
        as_carry_reg <= dl_code;
      end
      if (dl_valid[LAT-1] && dl_first[LAT-1]) begin
        as_first_reg <= dl_code;
      end
    end
  end

  assign beat_s_data = {dl_info_reg[LAT-1], as_carry_reg, as_first_reg, dl_code};

  rpk_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (BEAT_DEPTH),
      .ZERO_W(CODES_W),
      .VOTE  (1)
  ) u_beat_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .zeroize     (zeroize),
      .zeroize_busy(unused_beat_zeroize_busy),
      .s_valid     (as_push),
      .s_ready     (unused_beat_s_ready),
      .s_data      (beat_s_data),
      .m_valid     (beat_m_valid),
      .m_ready     (beat_pop),
      .m_data      (beat_m_data),
      .count       (beat_count),
      .fault       (beat_fault)
  );

  // a burst's data waits for its address handshake
  assign bt_burst_first_n = beat_m_data[BEAT_W-3];
  assign bt_burst_first_t = beat_m_data[BEAT_W-4];
  assign bt_burst_first = (beat_m_data[BURST_FIRST_BIT] && !bt_burst_first_n) ||
      (beat_m_data[BURST_FIRST_BIT] && bt_burst_first_t) || (!bt_burst_first_n && bt_burst_first_t);
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign w_load = beat_m_valid && (!w_valid || m_axi_wready) && (!bt_burst_first || aw_credit);
  assign beat_pop = w_load;
  assign burst_start = w_load && bt_burst_first;

  assign w_valid_next = w_load || (w_valid && !m_axi_wready);

  // One place per command is queued when its first burst issues. The last
  // stage counts the command's beats itself and expects words 2k, 2k+1 and
  // 2k+2 of the field in beat k, so a beat that the reader or the beat queue
  // repeats, skips or fetches from elsewhere fails its check. Records, the
  // padding past the field and beats after a flush carry no fold.
  assign place_s_data = {place_record, place_bank, place_le, place_start, place_words, place_beats};

  rpk_fifo #(
      .WIDTH (PLACE_W),
      .DEPTH (PLACE_DEPTH),
      .ZERO_W(0),
      .VOTE  (1)
  ) u_place_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (drop),
      .zeroize     (1'b0),
      .zeroize_busy(unused_place_zeroize_busy),
      .s_valid     (place_push),
      .s_ready     (place_room),
      .s_data      (place_s_data),
      .m_valid     (place_m_valid),
      .m_ready     (place_pop),
      .m_data      (place_m_data),
      .count       (unused_place_count),
      .fault       (place_fault)
  );

  assign {pl_record, pl_bank, pl_le, pl_start, pl_words, pl_beats} = place_m_data;

  assign ex_first = ex_beat_reg == {BEATS_W{1'b0}};
  assign ex_last = ex_beat_reg == pl_beats - BEAT_ONE;
  assign place_pop = w_load && place_m_valid && ex_last && !drop;

  always @(*) begin
    ex_base_addr  = ex_first ? pl_start : ex_addr_reg;
    ex_base_index = ex_first ? {WORDS_W{1'b0}} : ex_index_reg;
    for (e = 0; e < SLOTS; e = e + 1) begin
      ex_slot_addr[e] = pl_le ? ex_base_addr + e[`RPK_OPM_AW-1:0] : ex_base_addr - e[`RPK_OPM_AW-1:0];
    end
  end

  genvar f;
  generate
    for (f = 0; f < SLOTS; f = f + 1) begin : gen_expect
      rpk_opm_fold u_fold (
          .bank(pl_bank),
          .addr(ex_slot_addr[f]),
          .fold(ex_fold[f])
      );
    end
  endgenerate

  always @(*) begin
    for (e = 0; e < SLOTS; e = e + 1) begin
      ex_slot_fold[e] = (place_m_valid && !pl_record && (ex_base_index + e[WORDS_W-1:0] < pl_words)) ?
          ex_fold[e] : {`RPK_ECC_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      ex_beat_reg <= {BEATS_W{1'b0}};
    end else if (w_load && place_m_valid) begin
      ex_beat_reg <= ex_last ? {BEATS_W{1'b0}} : ex_beat_reg + BEAT_ONE;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      ex_addr_reg  <= pl_le ? ex_base_addr + STEP : ex_base_addr - STEP;
      ex_index_reg <= ex_base_index + WORD_STEP;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      for (e = 0; e < SLOTS; e = e + 1) begin
        w_fold_reg[e] <= drop ? {`RPK_ECC_W{1'b0}} : ex_slot_fold[e];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg     <= 1'b0;
      w_valid_n_reg   <= 1'b1;
      w_valid_t_reg   <= 1'b0;
      fault_state_reg <= 1'b0;
    end else begin
      w_valid_reg     <= w_valid_next;
      w_valid_n_reg   <= !w_valid_next;
      w_valid_t_reg   <= w_valid_next;
      fault_state_reg <= (w_valid_reg == w_valid_n_reg) || (w_valid_reg != w_valid_t_reg) || rails_bad ||
          line_bad || marks_bad;
    end
  end

  assign w_valid = (w_valid_reg && !w_valid_n_reg) || (w_valid_reg && w_valid_t_reg) ||
      (!w_valid_n_reg && w_valid_t_reg);
  assign w_last = (w_last_reg && !w_last_n_reg) || (w_last_reg && w_last_t_reg) ||
      (!w_last_n_reg && w_last_t_reg);

  // burst marks of the head entry and of the beat presented
  assign marks_bad = (beat_m_valid && ((beat_m_data[BURST_FIRST_BIT] == bt_burst_first_n) ||
                                       (beat_m_data[BURST_FIRST_BIT] != bt_burst_first_t))) ||
      (w_valid && ((w_last_reg == w_last_n_reg) || (w_last_reg != w_last_t_reg) ||
                   (w_burst_first_reg == w_burst_first_n_reg) || (w_burst_first_reg != w_burst_first_t_reg) ||
                   (w_cmd_first_reg == w_cmd_first_n_reg)));

  assign fault_state = fault_state_reg;
  assign fault_counter = beat_fault || place_fault;

  // beats loaded after a flush carry no data and no strobes; a beat already
  // presented stays as it is, as the write channel requires
  always @(posedge clk) begin
    if (w_load) begin
      {w_last_n_reg, w_last_t_reg, w_burst_first_n_reg, w_burst_first_t_reg, w_cmd_first_n_reg, w_strb_reg,
       w_last_reg, w_burst_first_reg, w_cmd_first_reg, w_kind_reg, w_kind_n_reg, w_keep_reg, w_keep_n_reg,
       w_gate_reg, w_gate_n_reg, w_pad_reg, w_le_reg} <= beat_m_data[BEAT_W-1:CODES_W];
      w_kill_reg <= drop;
      w_kill_n_reg <= drop_n;
    end
  end

  // a zeroize clears the codewords at once, or after the handshake of a beat
  // that was already presented
  assign w_hold = w_valid && !m_axi_wready;
  assign wipe   = zeroize || wipe_pend_reg;

  always @(posedge clk) begin
    if (w_load) begin
      {w_code_0_reg, w_code_1_reg, w_code_2_reg} <= drop ? {CODES_W{1'b0}} : beat_m_data[CODES_W-1:0];
    end else if (wipe && !w_hold) begin
      {w_code_0_reg, w_code_1_reg, w_code_2_reg} <= {CODES_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wipe_pend_reg <= 1'b0;
    end else begin
      wipe_pend_reg <= wipe && w_hold;
    end
  end

  assign zeroize_busy  = wipe_pend_reg;

  // each word is checked with the fold of the place expected for it
  assign check_code[0] = w_code_0_reg ^ {w_fold_reg[0], {`RPK_WORD_W{1'b0}}};
  assign check_code[1] = w_code_1_reg ^ {w_fold_reg[1], {`RPK_WORD_W{1'b0}}};
  assign check_code[2] = w_code_2_reg ^ {w_fold_reg[2], {`RPK_WORD_W{1'b0}}};

  rpk_secded_dec u_check_0 (
      .code      (check_code[0]),
      .data      (unused_data_0),
      .code_fixed(unused_fixed_0),
      .single_err(single_err[0]),
      .double_err(double_err[0])
  );

  rpk_secded_dec u_check_1 (
      .code      (check_code[1]),
      .data      (unused_data_1),
      .code_fixed(unused_fixed_1),
      .single_err(single_err[1]),
      .double_err(double_err[1])
  );

  rpk_secded_dec u_check_2 (
      .code      (check_code[2]),
      .data      (unused_data_2),
      .code_fixed(unused_fixed_2),
      .single_err(single_err[2]),
      .double_err(double_err[2])
  );

  // any non-zero syndrome here means the word changed after correction
  assign code_bad = single_err | double_err;

  // integrity and flush marks, each with a complement rail formed on its own
  assign int_now = (|code_bad) || (!w_cmd_first_reg && int_sticky_reg);
  assign int_now_n = !(|code_bad) && (w_cmd_first_reg || int_sticky_n_reg);
  assign kill_now = w_kill_reg || (!w_burst_first_reg && kill_sticky_reg);
  assign kill_now_n = w_kill_n_reg && (w_burst_first_reg || kill_sticky_n_reg);
  assign rails_bad = (int_sticky_reg == int_sticky_n_reg) || (kill_sticky_reg == kill_sticky_n_reg);

  rpk_dma_unpack u_unpack (
      .word_0(w_code_0_reg[`RPK_WORD_W-1:0]),
      .word_1(w_code_1_reg[`RPK_WORD_W-1:0]),
      .word_2(w_code_2_reg[`RPK_WORD_W-1:0]),
      .pad   (w_pad_reg),
      .le    (w_le_reg),
      .strb  (w_strb_reg),
      .beat  (beat_data)
  );

  // A pair beat that fails its check is stopped as a flushed beat is, so
  // memory keeps the input pair. The stop comes from the true rails and its
  // complement from the complement rails, so one upset of the keep or
  // integrity pair can only clear the strobes.
  assign stop   = w_kill_reg || (int_now && w_keep_reg);
  assign stop_n = w_kill_n_reg && (int_now_n || w_keep_n_reg);

  rpk_release_gate u_gate (
      .gate    (w_gate_reg),
      .gate_n  (w_gate_n_reg),
      .kind    (w_kind_reg),
      .kind_n  (w_kind_n_reg),
      .keep    (w_keep_reg),
      .keep_n  (w_keep_n_reg),
      .kill    (stop),
      .kill_n  (stop_n),
      .zero    (int_now || !int_now_n),
      .data_in (beat_data),
      .strb_in (w_strb_reg),
      .data_out(m_axi_wdata),
      .strb_out(m_axi_wstrb),
      .illegal (gate_illegal)
  );

  assign m_axi_wvalid = rst_n && w_valid;
  assign m_axi_wlast  = m_axi_wvalid && w_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      int_sticky_reg      <= 1'b0;
      int_sticky_n_reg    <= 1'b1;
      kill_sticky_reg     <= 1'b0;
      kill_sticky_n_reg   <= 1'b1;
      gate_fault_seen_reg <= 1'b0;
      fault_gate_reg      <= 1'b0;
    end else begin
      if (w_fire) begin
        int_sticky_reg      <= int_now;
        int_sticky_n_reg    <= int_now_n;
        kill_sticky_reg     <= kill_now;
        kill_sticky_n_reg   <= kill_now_n;
        gate_fault_seen_reg <= gate_illegal && (w_cmd_first_reg || gate_fault_seen_reg);
      end
      // one flag per command, and again for a pair that goes bad within one
      fault_gate_reg <= w_fire && gate_illegal && (w_cmd_first_reg || !gate_fault_seen_reg);
    end
  end

  assign fault_gate = fault_gate_reg;

  // integrity and flush marks of a burst's last beat
  assign mark_valid = w_fire && m_axi_wlast;
  assign mark_int = int_now;
  assign mark_int_n = int_now_n;
  assign mark_kill = kill_now;
  assign mark_kill_n = kill_now_n;

  assign busy = (dl_valid != {LAT{1'b0}}) || beat_m_valid || w_valid;

endmodule
