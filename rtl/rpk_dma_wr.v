`include "rpk_defs.vh"

module rpk_dma_wr (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              drop,
    input  wire                              drop_n,
    input  wire                              zeroize,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_base,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_limit,
    input  wire                              wrc_valid,
    output wire                              wrc_ready,
    input  wire [           `RPK_RING_W-1:0] wrc_ring,
    input  wire [           `RPK_AXI_AW-1:0] wrc_addr,
    input  wire [                      12:0] wrc_bytes,
    input  wire                              wrc_le,
    input  wire                              wrc_kind,
    input  wire                              wrc_kind_n,
    input  wire [           `RPK_AXI_DW-1:0] wrc_record,
    input  wire                              wrc_bank,
    input  wire                              wrc_bank_n,
    input  wire [           `RPK_OPM_AW-1:0] wrc_word,
    input  wire [           `RPK_GATE_W-1:0] wrc_gate,
    input  wire [           `RPK_GATE_W-1:0] wrc_gate_n,
    input  wire                              wrc_keep,
    input  wire                              wrc_keep_n,
    input  wire [           `RPK_SLOT_W-1:0] wrc_tag,
    output wire                              wrr_valid,
    output wire [                       1:0] wrr_err,
    output wire [           `RPK_SLOT_W-1:0] wrr_tag,
    output wire                              wrr_flush,
    output wire                              wr_aw_fire,
    output wire [           `RPK_SLOT_W-1:0] wr_aw_tag,
    output wire [           `RPK_AXI_AW-1:0] m_axi_awaddr,
    output wire [                       7:0] m_axi_awlen,
    output wire                              m_axi_awvalid,
    input  wire                              m_axi_awready,
    output wire [           `RPK_AXI_DW-1:0] m_axi_wdata,
    output wire [           `RPK_AXI_SW-1:0] m_axi_wstrb,
    output wire                              m_axi_wlast,
    output wire                              m_axi_wvalid,
    input  wire                              m_axi_wready,
    input  wire [                       1:0] m_axi_bresp,
    input  wire                              m_axi_bvalid,
    output wire                              m_axi_bready,
    output wire                              drain_req,
    input  wire                              drain_gnt,
    output wire                              drain_bank,
    output wire [           `RPK_OPM_AW-1:0] drain_addr,
    input  wire [           `RPK_CODE_W-1:0] d_rcode,
    output wire                              fault_gate,
    output wire                              fault_state,
    output wire                              fault_counter,
    output wire                              zeroize_busy,
    output wire                              idle
);

  localparam BEATS_W = 10;
  localparam BURSTS_W = 6;
  localparam OUT_W = 4;
  localparam WORDS_W = 11;
  localparam [OUT_W-1:0] OUT_MAX = `RPK_AXI_MAX_OUTST;
  localparam BYTES_W = 13;
  localparam LEN_W = $clog2(`RPK_AXI_MAX_BURST);
  localparam DERR_W = 2;
  localparam [LEN_W:0] BURST_MAX = `RPK_AXI_MAX_BURST;
  localparam [BYTES_W-1:0] BEAT_BYTES = `RPK_AXI_SW;
  localparam [LEN_W:0] ONE_BEAT = 1;
  localparam FIELD_W = 1 + 1 + `RPK_OPM_AW + BYTES_W;
  localparam BURST_W = 1 + LEN_W + 1 + 2 + 2 + 2 * `RPK_GATE_W + `RPK_AXI_DW;
  localparam SHAPE_W = 1 + LEN_W + 1;
  localparam BURST_ENTRY_W = 2 * SHAPE_W + 3 * FIELD_W + BURST_W;
  localparam END_W = BURSTS_W + DERR_W + `RPK_SLOT_W;
  localparam END_ENTRY_W = 3 * END_W;
  localparam BURST_DEPTH = 4;
  localparam END_DEPTH = 8;
  localparam [1:0] SLOT_PRIME = 2'd0;
  localparam [1:0] SLOT_FIRST = 2'd1;
  localparam [1:0] SLOT_SECOND = 2'd2;
  localparam CTL_W = 6;
  localparam [CTL_W-1:0] CTL_RESET = {3'b000, SLOT_PRIME, 1'b0};
  localparam WIN_LO = `RPK_WIN_SHIFT;
  localparam WIN_W = `RPK_AXI_AW - WIN_LO;
  localparam EDGE_W = 9;

  // command register
  reg                              cmd_valid_reg;
  reg  [          `RPK_RING_W-1:0] cmd_ring_reg;
  reg  [          `RPK_AXI_AW-1:0] cmd_addr_reg;
  reg  [              BEATS_W-1:0] cmd_beats_reg;
  reg  [              BYTES_W-1:0] cmd_bytes_reg;
  reg                              cmd_le_reg;
  reg                              cmd_kind_reg;
  reg  [                      1:0] cmd_kind_pair_reg;
  reg  [          `RPK_AXI_DW-1:0] cmd_record_reg;
  reg                              cmd_bank_reg;
  reg  [          `RPK_OPM_AW-1:0] cmd_word_reg;

  // place the last stage expects, apart from the reader's copy
  reg                              place_record_reg;
  reg                              place_bank_reg;
  reg                              place_le_reg;
  reg  [          `RPK_OPM_AW-1:0] place_start_reg;
  reg  [              WORDS_W-1:0] place_words_reg;
  reg  [              BEATS_W-1:0] place_beats_reg;
  reg  [          `RPK_GATE_W-1:0] cmd_gate_reg;
  reg  [          `RPK_GATE_W-1:0] cmd_gate_n_reg;
  reg                              cmd_keep_reg;
  reg                              cmd_keep_n_reg;
  reg  [          `RPK_SLOT_W-1:0] cmd_tag_reg;
  reg                              cmd_first_reg;
  reg                              cmd_first_n_reg;
  reg                              cmd_first_t_reg;
  reg  [             BURSTS_W-1:0] cmd_bursts_reg;

  // write address
  reg                              aw_valid_reg;
  reg  [          `RPK_AXI_AW-1:0] aw_addr_reg;
  reg  [                LEN_W-1:0] aw_len_reg;
  reg  [                LEN_W-1:0] aw_len_n_reg;
  reg  [                LEN_W-1:0] aw_len_t_reg;
  reg                              aw_first_reg;
  reg  [          `RPK_SLOT_W-1:0] aw_tag_reg;
  reg  [                OUT_W-1:0] out_count_reg;
  reg  [                OUT_W-1:0] aw_credit_reg;

  // operand reader
  reg                              rb_valid_reg;
  reg  [                      1:0] rb_slot_reg;
  reg  [                  LEN_W:0] rb_beats_reg;
  reg                              rb_burst_first_reg;
  reg                              rb_burst_first_n_reg;
  reg                              rb_burst_first_t_reg;
  reg                              rb_cmd_first_reg;
  reg                              rb_cmd_first_n_reg;
  reg                              rb_kind_reg;
  reg  [                      1:0] rb_kind_pair_reg;
  reg                              rb_keep_reg;
  reg                              rb_keep_n_reg;
  reg  [          `RPK_GATE_W-1:0] rb_gate_reg;
  reg  [          `RPK_GATE_W-1:0] rb_gate_n_reg;
  reg  [          `RPK_AXI_DW-1:0] rb_record_reg;
  reg                              rc_le_reg;
  reg                              rc_bank_reg;
  reg  [                      2:0] rc_pad_reg;
  reg  [              WORDS_W-1:0] rc_words_reg;
  reg  [              WORDS_W-1:0] rc_index_reg;
  reg  [          `RPK_OPM_AW-1:0] rc_addr_reg;
  reg  [              BYTES_W-1:0] rc_left_reg;


  // control state, its complement and a second true copy, read through a vote
  reg  [                CTL_W-1:0] ctl_n_reg;
  reg  [                CTL_W-1:0] ctl_t_reg;
  wire [                CTL_W-1:0] ctl_vote;
  wire                             cmd_valid;
  wire                             aw_valid;
  wire                             rb_valid;
  wire [                      1:0] rb_slot;
  wire                             wrr_valid_vote;
  wire                             cmd_first;
  reg                              fault_state_reg;

  // each counter is held three times, true, complemented and true again, and read through a vote
  reg  [              BEATS_W-1:0] cmd_beats_n_reg;
  reg  [              BEATS_W-1:0] cmd_beats_t_reg;
  reg  [             BURSTS_W-1:0] cmd_bursts_n_reg;
  reg  [             BURSTS_W-1:0] cmd_bursts_t_reg;
  reg  [             BURSTS_W-1:0] cmd_bursts_up_reg;
  reg  [             BURSTS_W-1:0] cmd_bursts_up_n_reg;
  reg  [             BURSTS_W-1:0] cmd_bursts_up_t_reg;
  reg  [               EDGE_W-1:0] cmd_edge_reg;
  reg  [               EDGE_W-1:0] cmd_edge_n_reg;
  reg  [               EDGE_W-1:0] cmd_edge_t_reg;
  reg  [                  LEN_W:0] rb_beats_n_reg;
  reg  [                  LEN_W:0] rb_beats_t_reg;
  reg  [                OUT_W-1:0] out_count_n_reg;
  reg  [                OUT_W-1:0] out_count_t_reg;
  reg  [                OUT_W-1:0] aw_credit_n_reg;
  reg  [                OUT_W-1:0] aw_credit_t_reg;
  reg  [             BURSTS_W-1:0] b_count_n_reg;
  reg  [             BURSTS_W-1:0] b_count_t_reg;
  reg                              fault_counter_reg;

  // addresses, rings, tags and response codes are held the same way
  reg  [          `RPK_RING_W-1:0] cmd_ring_n_reg;
  reg  [          `RPK_RING_W-1:0] cmd_ring_t_reg;
  reg  [          `RPK_AXI_AW-1:0] cmd_addr_n_reg;
  reg  [          `RPK_AXI_AW-1:0] cmd_addr_t_reg;
  reg  [          `RPK_SLOT_W-1:0] cmd_tag_n_reg;
  reg  [          `RPK_SLOT_W-1:0] cmd_tag_t_reg;
  reg  [          `RPK_AXI_AW-1:0] aw_addr_n_reg;
  reg  [          `RPK_AXI_AW-1:0] aw_addr_t_reg;
  reg  [          `RPK_SLOT_W-1:0] aw_tag_n_reg;
  reg  [          `RPK_SLOT_W-1:0] aw_tag_t_reg;
  reg  [               DERR_W-1:0] wrr_err_n_reg;
  reg  [               DERR_W-1:0] wrr_err_t_reg;
  reg  [          `RPK_SLOT_W-1:0] wrr_tag_n_reg;
  reg  [          `RPK_SLOT_W-1:0] wrr_tag_t_reg;
  reg                              wrr_flush_n_reg;
  reg                              wrr_flush_t_reg;
  reg                              b_bus_n_reg;
  reg                              b_bus_t_reg;

  // command fields and the reader's field state, held the same way
  reg  [              BYTES_W-1:0] cmd_bytes_n_reg;
  reg  [              BYTES_W-1:0] cmd_bytes_t_reg;
  reg                              cmd_le_n_reg;
  reg                              cmd_le_t_reg;
  reg                              cmd_bank_n_reg;
  reg                              cmd_bank_t_reg;
  reg                              cmd_kind_n_reg;
  reg                              cmd_kind_t_reg;
  reg  [          `RPK_AXI_DW-1:0] cmd_record_n_reg;
  reg  [          `RPK_AXI_DW-1:0] cmd_record_t_reg;
  reg                              rb_kind_n_reg;
  reg                              rb_kind_t_reg;
  reg  [          `RPK_AXI_DW-1:0] rb_record_n_reg;
  reg  [          `RPK_AXI_DW-1:0] rb_record_t_reg;
  reg  [          `RPK_OPM_AW-1:0] cmd_word_n_reg;
  reg  [          `RPK_OPM_AW-1:0] cmd_word_t_reg;
  reg                              rc_le_n_reg;
  reg                              rc_le_t_reg;
  reg                              rc_bank_n_reg;
  reg                              rc_bank_t_reg;
  reg  [                      2:0] rc_pad_n_reg;
  reg  [                      2:0] rc_pad_t_reg;
  reg  [              WORDS_W-1:0] rc_words_n_reg;
  reg  [              WORDS_W-1:0] rc_words_t_reg;
  reg  [              WORDS_W-1:0] rc_index_n_reg;
  reg  [              WORDS_W-1:0] rc_index_t_reg;
  reg  [          `RPK_OPM_AW-1:0] rc_addr_n_reg;
  reg  [          `RPK_OPM_AW-1:0] rc_addr_t_reg;
  reg  [              BYTES_W-1:0] rc_left_n_reg;
  reg  [              BYTES_W-1:0] rc_left_t_reg;
  wire [              BYTES_W-1:0] cmd_bytes_vote;
  wire                             cmd_le_vote;
  wire                             cmd_bank_vote;
  wire                             cmd_kind;
  wire [          `RPK_AXI_DW-1:0] cmd_record_vote;
  wire                             rb_kind;
  wire [          `RPK_AXI_DW-1:0] rb_record_vote;
  wire [          `RPK_OPM_AW-1:0] cmd_word_vote;
  wire                             rc_le_vote;
  wire                             rc_bank_vote;
  wire [                      2:0] rc_pad_vote;
  wire [              WORDS_W-1:0] rc_words_vote;
  wire [              WORDS_W-1:0] rc_index_vote;
  wire [          `RPK_OPM_AW-1:0] rc_addr_vote;
  wire [              BYTES_W-1:0] rc_left_vote;
  wire                             fields_bad;
  wire [          `RPK_OPM_AW-1:0] first_addr;
  wire [              WORDS_W-1:0] next_index;
  wire [          `RPK_OPM_AW-1:0] next_addr;
  wire [              BYTES_W-1:0] next_left;
  wire [              FIELD_W-1:0] bq_field_n;
  wire [              FIELD_W-1:0] bq_field_t;
  wire [              FIELD_W-1:0] bq_field;
  wire [              FIELD_W-1:0] bq_field_vote;
  wire [              FIELD_W-1:0] field_s_data;

  // window of the command's ring, taken at intake
  reg  [                WIN_W-1:0] cmd_base_reg;
  reg  [                WIN_W-1:0] cmd_base_n_reg;
  reg  [                WIN_W-1:0] cmd_base_t_reg;
  reg  [                WIN_W-1:0] cmd_limit_reg;
  reg  [                WIN_W-1:0] cmd_limit_n_reg;
  reg  [                WIN_W-1:0] cmd_limit_t_reg;
  wire [                WIN_W-1:0] cmd_base_vote;
  wire [                WIN_W-1:0] cmd_limit_vote;
  reg  [                      1:0] cmd_pages_reg;
  reg  [                      1:0] cmd_pages_n_reg;
  reg  [                      1:0] cmd_pages_t_reg;
  wire [                      1:0] cmd_pages_vote;
  wire [                      1:0] pages_in;
  wire [                WIN_W-1:0] page_one;
  wire [                     13:0] low_sum;
  wire [                WIN_W-1:0] page_up_next;
  wire [                WIN_W-1:0] page_next;
  wire [                      7:0] line_next;
  wire [                WIN_W-1:0] cmd_page_up_vote;
  wire                             at_edge;
  reg  [                WIN_W-1:0] cmd_page_up_reg;
  reg  [                WIN_W-1:0] cmd_page_up_n_reg;
  reg  [                WIN_W-1:0] cmd_page_up_t_reg;
  wire [                WIN_W-1:0] base_in;
  wire [                WIN_W-1:0] limit_in;
  wire [          `RPK_AXI_AW-1:0] cmd_addr_vote;
  wire [          `RPK_SLOT_W-1:0] cmd_tag_vote;
  wire [          `RPK_AXI_AW-1:0] aw_addr_vote;
  wire [          `RPK_SLOT_W-1:0] aw_tag_vote;
  wire [               DERR_W-1:0] wrr_err_vote;
  wire [          `RPK_SLOT_W-1:0] wrr_tag_vote;
  wire                             wrr_flush_vote;
  wire                             b_bus_vote;
  wire                             names_bad;
  wire [          `RPK_AXI_AW-1:0] cmd_addr_next;
  wire [               DERR_W-1:0] wrr_err_next;
  wire                             wrr_flush_next;
  wire                             b_bus_next;
  wire [              BEATS_W-1:0] cmd_beats_vote;
  wire [             BURSTS_W-1:0] cmd_bursts_vote;
  wire [             BURSTS_W-1:0] cmd_bursts_up_vote;
  wire [               EDGE_W-1:0] cmd_edge_vote;
  wire [               EDGE_W-1:0] edge_in;
  wire [               EDGE_W-1:0] edge_next;
  wire [              BEATS_W-1:0] beats_next;
  wire [                  LEN_W:0] rb_beats_vote;
  wire [                OUT_W-1:0] out_count_vote;
  wire [                OUT_W-1:0] aw_credit_vote;
  wire [             BURSTS_W-1:0] b_count_vote;
  wire [                LEN_W-1:0] aw_len_vote;
  wire                             rb_burst_first_vote;
  wire                             rb_marks_bad;
  wire                             first_bad;
  wire                             burst_fault;
  wire                             end_fault;
  wire                             int_fault;
  wire                             data_fault_counter;

  // write responses
  reg  [             BURSTS_W-1:0] b_count_reg;
  reg                              b_bus_reg;
  reg                              b_int_reg;
  reg                              b_int_n_reg;
  reg                              b_kill_reg;
  reg                              b_kill_n_reg;
  reg                              wrr_valid_reg;
  reg  [               DERR_W-1:0] wrr_err_reg;
  reg  [          `RPK_SLOT_W-1:0] wrr_tag_reg;
  reg                              wrr_flush_reg;

  wire                             accept;
  wire                             cmd_valid_next;
  wire                             aw_valid_next;
  wire                             rb_valid_next;
  reg  [                      1:0] rb_slot_next;
  wire [                CTL_W-1:0] ctl;
  wire [                CTL_W-1:0] ctl_next;
  wire                             data_fault_state;
  wire                             unused_burst_zeroize_busy;
  wire                             unused_end_zeroize_busy;
  wire                             unused_int_zeroize_busy;
  wire [              BYTES_W-1:0] bytes_in;
  wire [              BEATS_W-1:0] beats_in;
  wire [              WORDS_W-1:0] words_in;
  wire                             place_room;
  wire                             in_window;
  wire                             within_max;
  wire                             within_edge;
  wire [                  LEN_W:0] cap_beats;
  wire [                  LEN_W:0] len_beats;
  wire                             last_burst;
  wire                             aw_free;
  wire                             out_room;
  wire                             refuse;
  wire                             issue;
  wire                             retire;
  wire [               DERR_W-1:0] retire_code;
  wire                             aw_fire;

  wire                             burst_s_ready;
  wire                             burst_m_valid;
  wire                             burst_pop;
  wire [              BURST_W-1:0] burst_s_data;
  wire [              BURST_W-1:0] burst_m_data;
  wire [        BURST_ENTRY_W-1:0] burst_m_entry;
  wire [              SHAPE_W-1:0] bq_shape;
  wire [              SHAPE_W-1:0] bq_shape_n;
  wire [              SHAPE_W-1:0] bq_shape_t;
  wire [              SHAPE_W-1:0] bq_shape_vote;
  wire [$clog2(BURST_DEPTH+1)-1:0] unused_burst_count;
  wire                             bq_first;
  wire [                LEN_W-1:0] bq_len;
  wire                             bq_kind;
  wire [                      1:0] bq_kind_pair;
  wire                             record_in;
  wire                             bq_keep;
  wire                             bq_keep_n;
  wire [          `RPK_GATE_W-1:0] bq_gate;
  wire [          `RPK_GATE_W-1:0] bq_gate_n;
  wire [          `RPK_AXI_DW-1:0] bq_payload;
  wire                             bq_le;
  wire                             bq_bank;
  wire [          `RPK_OPM_AW-1:0] bq_word;
  wire [              BYTES_W-1:0] bq_bytes;
  wire [              WORDS_W-1:0] bq_words;

  wire                             end_s_ready;
  wire                             end_m_valid;
  wire                             end_push;
  wire [                END_W-1:0] end_s_data;
  wire [                END_W-1:0] end_m_data;
  wire [          END_ENTRY_W-1:0] end_m_entry;
  wire [                END_W-1:0] end_n;
  wire [                END_W-1:0] end_t;
  wire                             entries_bad;
  wire [  $clog2(END_DEPTH+1)-1:0] unused_end_count;
  wire [             BURSTS_W-1:0] end_bursts;
  wire [               DERR_W-1:0] end_code;
  wire [          `RPK_SLOT_W-1:0] end_tag;

  wire                             slot_read;
  wire                             slot_needs_room;
  wire                             beat_room;
  wire                             burst_start;
  wire                             mark_valid;
  wire                             mark_int;
  wire                             mark_int_n;
  wire                             mark_kill;
  wire                             mark_kill_n;
  wire                             data_busy;
  wire                             slot_fire;
  wire                             slot_burst_end;
  wire [          `RPK_WORD_W-1:0] slot_literal;
  wire [          `RPK_AXI_SW-1:0] slot_strb;

  wire                             unused_int_s_ready;
  wire                             unused_int_m_valid;
  wire [                      3:0] int_m_data;
  wire                             marks_bad;
  wire                             counts_bad;
  wire [  $clog2(END_DEPTH+1)-1:0] unused_int_count;
  wire                             b_fire;
  wire                             unused_bresp_low;
  wire                             resp_due;

  // majority of the three copies
  assign cmd_beats_vote = (cmd_beats_reg & ~cmd_beats_n_reg) | (cmd_beats_reg & cmd_beats_t_reg) |
      (~cmd_beats_n_reg & cmd_beats_t_reg);
  assign cmd_bursts_vote = (cmd_bursts_reg & ~cmd_bursts_n_reg) | (cmd_bursts_reg & cmd_bursts_t_reg) |
      (~cmd_bursts_n_reg & cmd_bursts_t_reg);
  assign rb_beats_vote = (rb_beats_reg & ~rb_beats_n_reg) | (rb_beats_reg & rb_beats_t_reg) |
      (~rb_beats_n_reg & rb_beats_t_reg);
  assign out_count_vote = (out_count_reg & ~out_count_n_reg) | (out_count_reg & out_count_t_reg) |
      (~out_count_n_reg & out_count_t_reg);
  assign aw_credit_vote = (aw_credit_reg & ~aw_credit_n_reg) | (aw_credit_reg & aw_credit_t_reg) |
      (~aw_credit_n_reg & aw_credit_t_reg);
  assign b_count_vote = (b_count_reg & ~b_count_n_reg) | (b_count_reg & b_count_t_reg) |
      (~b_count_n_reg & b_count_t_reg);
  assign aw_len_vote = (aw_len_reg & ~aw_len_n_reg) | (aw_len_reg & aw_len_t_reg) | (~aw_len_n_reg & aw_len_t_reg);
  assign rb_burst_first_vote = (rb_burst_first_reg && !rb_burst_first_n_reg) ||
      (rb_burst_first_reg && rb_burst_first_t_reg) || (!rb_burst_first_n_reg && rb_burst_first_t_reg);

  assign cmd_addr_vote = (cmd_addr_reg & ~cmd_addr_n_reg) | (cmd_addr_reg & cmd_addr_t_reg) |
      (~cmd_addr_n_reg & cmd_addr_t_reg);
  assign cmd_tag_vote = (cmd_tag_reg & ~cmd_tag_n_reg) | (cmd_tag_reg & cmd_tag_t_reg) |
      (~cmd_tag_n_reg & cmd_tag_t_reg);
  assign aw_addr_vote = (aw_addr_reg & ~aw_addr_n_reg) | (aw_addr_reg & aw_addr_t_reg) |
      (~aw_addr_n_reg & aw_addr_t_reg);
  assign aw_tag_vote = (aw_tag_reg & ~aw_tag_n_reg) | (aw_tag_reg & aw_tag_t_reg) | (~aw_tag_n_reg & aw_tag_t_reg);
  assign wrr_err_vote = (wrr_err_reg & ~wrr_err_n_reg) | (wrr_err_reg & wrr_err_t_reg) |
      (~wrr_err_n_reg & wrr_err_t_reg);
  assign wrr_tag_vote = (wrr_tag_reg & ~wrr_tag_n_reg) | (wrr_tag_reg & wrr_tag_t_reg) |
      (~wrr_tag_n_reg & wrr_tag_t_reg);
  assign wrr_flush_vote = (wrr_flush_reg && !wrr_flush_n_reg) || (wrr_flush_reg && wrr_flush_t_reg) ||
      (!wrr_flush_n_reg && wrr_flush_t_reg);
  assign b_bus_vote = (b_bus_reg && !b_bus_n_reg) || (b_bus_reg && b_bus_t_reg) || (!b_bus_n_reg && b_bus_t_reg);
  assign cmd_bytes_vote = (cmd_bytes_reg & ~cmd_bytes_n_reg) | (cmd_bytes_reg & cmd_bytes_t_reg) |
      (~cmd_bytes_n_reg & cmd_bytes_t_reg);
  assign cmd_le_vote = (cmd_le_reg && !cmd_le_n_reg) || (cmd_le_reg && cmd_le_t_reg) || (!cmd_le_n_reg && cmd_le_t_reg);
  assign cmd_bank_vote = (cmd_bank_reg && !cmd_bank_n_reg) || (cmd_bank_reg && cmd_bank_t_reg) ||
      (!cmd_bank_n_reg && cmd_bank_t_reg);
  assign cmd_word_vote = (cmd_word_reg & ~cmd_word_n_reg) | (cmd_word_reg & cmd_word_t_reg) |
      (~cmd_word_n_reg & cmd_word_t_reg);
  assign rc_le_vote = (rc_le_reg && !rc_le_n_reg) || (rc_le_reg && rc_le_t_reg) || (!rc_le_n_reg && rc_le_t_reg);
  assign rc_bank_vote = (rc_bank_reg && !rc_bank_n_reg) || (rc_bank_reg && rc_bank_t_reg) ||
      (!rc_bank_n_reg && rc_bank_t_reg);
  assign rc_pad_vote = (rc_pad_reg & ~rc_pad_n_reg) | (rc_pad_reg & rc_pad_t_reg) | (~rc_pad_n_reg & rc_pad_t_reg);
  assign rc_words_vote = (rc_words_reg & ~rc_words_n_reg) | (rc_words_reg & rc_words_t_reg) |
      (~rc_words_n_reg & rc_words_t_reg);
  assign rc_index_vote = (rc_index_reg & ~rc_index_n_reg) | (rc_index_reg & rc_index_t_reg) |
      (~rc_index_n_reg & rc_index_t_reg);
  assign rc_addr_vote = (rc_addr_reg & ~rc_addr_n_reg) | (rc_addr_reg & rc_addr_t_reg) |
      (~rc_addr_n_reg & rc_addr_t_reg);
  assign rc_left_vote = (rc_left_reg & ~rc_left_n_reg) | (rc_left_reg & rc_left_t_reg) |
      (~rc_left_n_reg & rc_left_t_reg);
  assign cmd_pages_vote = (cmd_pages_reg & ~cmd_pages_n_reg) | (cmd_pages_reg & cmd_pages_t_reg) |
      (~cmd_pages_n_reg & cmd_pages_t_reg);
  assign cmd_page_up_vote = (cmd_page_up_reg & ~cmd_page_up_n_reg) | (cmd_page_up_reg & cmd_page_up_t_reg) |
      (~cmd_page_up_n_reg & cmd_page_up_t_reg);
  assign cmd_edge_vote = (cmd_edge_reg & ~cmd_edge_n_reg) | (cmd_edge_reg & cmd_edge_t_reg) |
      (~cmd_edge_n_reg & cmd_edge_t_reg);
  assign cmd_bursts_up_vote = (cmd_bursts_up_reg & ~cmd_bursts_up_n_reg) | (cmd_bursts_up_reg & cmd_bursts_up_t_reg) |
      (~cmd_bursts_up_n_reg & cmd_bursts_up_t_reg);
  assign cmd_kind = (cmd_kind_reg && !cmd_kind_n_reg) || (cmd_kind_reg && cmd_kind_t_reg) ||
      (!cmd_kind_n_reg && cmd_kind_t_reg);
  assign cmd_record_vote = (cmd_record_reg & ~cmd_record_n_reg) | (cmd_record_reg & cmd_record_t_reg) |
      (~cmd_record_n_reg & cmd_record_t_reg);
  assign rb_kind = (rb_kind_reg && !rb_kind_n_reg) || (rb_kind_reg && rb_kind_t_reg) || (!rb_kind_n_reg && rb_kind_t_reg);
  assign rb_record_vote = (rb_record_reg & ~rb_record_n_reg) | (rb_record_reg & rb_record_t_reg) |
      (~rb_record_n_reg & rb_record_t_reg);
  assign cmd_base_vote = (cmd_base_reg & ~cmd_base_n_reg) | (cmd_base_reg & cmd_base_t_reg) |
      (~cmd_base_n_reg & cmd_base_t_reg);
  assign cmd_limit_vote = (cmd_limit_reg & ~cmd_limit_n_reg) | (cmd_limit_reg & cmd_limit_t_reg) |
      (~cmd_limit_n_reg & cmd_limit_t_reg);

  assign ctl_vote = (ctl & ~ctl_n_reg) | (ctl & ctl_t_reg) | (~ctl_n_reg & ctl_t_reg);
  assign {cmd_valid, aw_valid, rb_valid, rb_slot, wrr_valid_vote} = ctl_vote;
  assign cmd_first = (cmd_first_reg && !cmd_first_n_reg) || (cmd_first_reg && cmd_first_t_reg) ||
      (!cmd_first_n_reg && cmd_first_t_reg);

  // command intake; a record is always one 16-byte beat
  assign wrc_ready = rst_n && !cmd_valid;
  assign accept = wrc_valid && wrc_ready;
  assign record_in = wrc_kind && !wrc_kind_n;
  assign bytes_in = record_in ? BEAT_BYTES : wrc_bytes;
  assign beats_in = bytes_in[12:4] + {{(BEATS_W - 1) {1'b0}}, |bytes_in[3:0]};
  assign words_in = bytes_in[12:3] + {{(WORDS_W - 1) {1'b0}}, |bytes_in[2:0]};

  // window of the command's ring, checked once over all of its beats
  assign base_in = win_base[wrc_ring*`RPK_AXI_AW+WIN_LO+:WIN_W];
  assign limit_in = win_limit[wrc_ring*`RPK_AXI_AW+WIN_LO+:WIN_W];

  // The pages that the beats touch and the page after the first are summed
  // at intake, so that no adder stands between the command registers and the
  // queues in the issue cycle. The beats end at most two pages past the first.
  assign low_sum = {2'b00, wrc_addr[WIN_LO-1:0]} + {beats_in, 4'h0};
  assign pages_in = low_sum[13:12] + {1'b0, |low_sum[WIN_LO-1:0]};
  assign page_one = wrc_addr[`RPK_AXI_AW-1:WIN_LO] + 1'b1;

  rpk_dma_window u_window (
      .page     (cmd_addr_vote[`RPK_AXI_AW-1:WIN_LO]),
      .pages    (cmd_pages_vote),
      .empty    (cmd_bytes_vote == {BYTES_W{1'b0}}),
      .win_base (cmd_base_vote),
      .win_limit(cmd_limit_vote),
      .in_window(in_window)
  );

  // burst split at 16 beats and at 4 KiB, the beats to the next edge kept apart
  assign edge_in = 9'd256 - {1'b0, wrc_addr[11:4]};
  assign within_max = cmd_beats_vote <= {{(BEATS_W - 5) {1'b0}}, BURST_MAX};
  assign within_edge = cmd_beats_vote <= {1'b0, cmd_edge_vote};
  assign cap_beats = within_max ? cmd_beats_vote[LEN_W:0] : BURST_MAX;
  assign len_beats = ({4'h0, cap_beats} > cmd_edge_vote) ? cmd_edge_vote[LEN_W:0] : cap_beats;
  assign last_burst = within_max && within_edge;
  assign beats_next = cmd_beats_vote - {{(BEATS_W - 5) {1'b0}}, len_beats};
  assign edge_next = at_edge ? 9'd256 : cmd_edge_vote - {4'h0, len_beats};

  // the first burst is issued in the cycle after the command is taken
  assign aw_free = !aw_valid || m_axi_awready;
  assign out_room = out_count_vote < OUT_MAX;
  assign refuse = cmd_first && !in_window;

  assign issue = cmd_valid && !drop && !refuse && aw_free && out_room && burst_s_ready && end_s_ready &&
      (!cmd_first || place_room);
  assign retire = cmd_valid && (drop || refuse) && end_s_ready;
  assign retire_code = drop ? `RPK_DERR_BUS : `RPK_DERR_WINDOW;

  assign burst_s_data = {
    cmd_first,
    len_beats[LEN_W-1:0] - 1'b1,
    cmd_kind,
    cmd_kind_pair_reg,
    cmd_keep_reg,
    cmd_keep_n_reg,
    cmd_gate_reg,
    cmd_gate_n_reg,
    cmd_kind ? cmd_record_vote :
                         {{(`RPK_AXI_DW - FIELD_W) {1'b0}}, cmd_le_vote, cmd_bank_vote, cmd_word_vote, cmd_bytes_vote}
  };
  // the field's place is queued three times above the payload, which zeroize clears
  assign field_s_data = {cmd_le_vote, cmd_bank_vote, cmd_word_vote, cmd_bytes_vote};
  assign end_push = (issue && last_burst) || retire;
  assign end_s_data = retire ? {cmd_bursts_vote, retire_code, cmd_tag_vote} :
                      {cmd_bursts_up_vote, `RPK_DERR_OK, cmd_tag_vote};

  assign cmd_valid_next = accept || (cmd_valid && !((issue && last_burst) || retire));

  // a burst never crosses 4 KiB, so the next address takes the next page
  // from registers of its own when the burst ends on the edge
  assign at_edge = cmd_edge_vote == {4'h0, len_beats};
  assign line_next = cmd_addr_vote[WIN_LO-1:4] + {3'b000, len_beats};
  assign page_next = at_edge ? cmd_page_up_vote : cmd_addr_vote[`RPK_AXI_AW-1:WIN_LO];
  assign page_up_next = cmd_page_up_vote + 1'b1;
  assign cmd_addr_next = accept ? wrc_addr : {page_next, line_next, cmd_addr_vote[3:0]};

  always @(posedge clk) begin
    if (accept) begin
      cmd_ring_reg        <= wrc_ring;
      cmd_ring_n_reg      <= ~wrc_ring;
      cmd_ring_t_reg      <= wrc_ring;
      cmd_base_reg        <= base_in;
      cmd_base_n_reg      <= ~base_in;
      cmd_base_t_reg      <= base_in;
      cmd_limit_reg       <= limit_in;
      cmd_limit_n_reg     <= ~limit_in;
      cmd_limit_t_reg     <= limit_in;
      cmd_beats_reg       <= beats_in;
      cmd_beats_n_reg     <= ~(beats_in);
      cmd_beats_t_reg     <= beats_in;
      cmd_bytes_reg       <= bytes_in;
      cmd_bytes_n_reg     <= ~bytes_in;
      cmd_bytes_t_reg     <= bytes_in;
      cmd_le_reg          <= wrc_le;
      cmd_le_n_reg        <= !wrc_le;
      cmd_le_t_reg        <= wrc_le;
      cmd_kind_reg        <= record_in;
      cmd_kind_n_reg      <= !record_in;
      cmd_kind_t_reg      <= record_in;
      cmd_pages_reg       <= pages_in;
      cmd_pages_n_reg     <= ~pages_in;
      cmd_pages_t_reg     <= pages_in;
      cmd_edge_reg        <= edge_in;
      cmd_edge_n_reg      <= ~edge_in;
      cmd_edge_t_reg      <= edge_in;
      cmd_kind_pair_reg   <= {wrc_kind, wrc_kind_n};
      cmd_bank_reg        <= wrc_bank;
      cmd_bank_n_reg      <= !wrc_bank;
      cmd_bank_t_reg      <= wrc_bank;
      cmd_word_reg        <= wrc_word;
      cmd_word_n_reg      <= ~wrc_word;
      cmd_word_t_reg      <= wrc_word;
      cmd_gate_reg        <= wrc_gate;
      cmd_gate_n_reg      <= wrc_gate_n;
      cmd_keep_reg        <= wrc_keep;
      cmd_keep_n_reg      <= wrc_keep_n;
      cmd_tag_reg         <= wrc_tag;
      cmd_tag_n_reg       <= ~wrc_tag;
      cmd_tag_t_reg       <= wrc_tag;
      cmd_first_reg       <= 1'b1;
      cmd_first_n_reg     <= 1'b0;
      cmd_first_t_reg     <= 1'b1;
      cmd_bursts_reg      <= {BURSTS_W{1'b0}};
      cmd_bursts_n_reg    <= ~({BURSTS_W{1'b0}});
      cmd_bursts_t_reg    <= {BURSTS_W{1'b0}};
      cmd_bursts_up_reg   <= {{(BURSTS_W - 1) {1'b0}}, 1'b1};
      cmd_bursts_up_n_reg <= ~({{(BURSTS_W - 1) {1'b0}}, 1'b1});
      cmd_bursts_up_t_reg <= {{(BURSTS_W - 1) {1'b0}}, 1'b1};
    end else if (issue) begin
      cmd_beats_reg <= beats_next;
      cmd_beats_n_reg <= ~beats_next;
      cmd_beats_t_reg <= beats_next;
      cmd_edge_reg <= edge_next;
      cmd_edge_n_reg <= ~edge_next;
      cmd_edge_t_reg <= edge_next;
      cmd_first_reg <= 1'b0;
      cmd_first_n_reg <= 1'b1;
      cmd_first_t_reg <= 1'b0;
      cmd_bursts_reg <= cmd_bursts_up_vote;
      cmd_bursts_n_reg <= ~cmd_bursts_up_vote;
      cmd_bursts_t_reg <= cmd_bursts_up_vote;
      cmd_bursts_up_reg <= cmd_bursts_up_vote + 1'b1;
      cmd_bursts_up_n_reg <= ~(cmd_bursts_up_vote + 1'b1);
      cmd_bursts_up_t_reg <= cmd_bursts_up_vote + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept || issue) begin
      cmd_addr_reg   <= cmd_addr_next;
      cmd_addr_n_reg <= ~cmd_addr_next;
      cmd_addr_t_reg <= cmd_addr_next;
    end
    if (accept) begin
      cmd_page_up_reg   <= page_one;
      cmd_page_up_n_reg <= ~page_one;
      cmd_page_up_t_reg <= page_one;
    end else if (issue && at_edge) begin
      cmd_page_up_reg   <= page_up_next;
      cmd_page_up_n_reg <= ~page_up_next;
      cmd_page_up_t_reg <= page_up_next;
    end
  end

  // the bank comes from the job's complement rail and the first word from the
  // command, so that neither passes through the reader's registers
  always @(posedge clk) begin
    if (accept) begin
      place_record_reg <= record_in;
      place_bank_reg   <= !wrc_bank_n;
      place_le_reg     <= wrc_le;
      place_start_reg  <= wrc_le ? wrc_word : wrc_word + words_in[`RPK_OPM_AW-1:0] - 1'b1;
      place_words_reg  <= words_in;
      place_beats_reg  <= beats_in;
    end
  end

  // records are not secret, but are cleared with the other buffers
  always @(posedge clk) begin
    if (zeroize) begin
      cmd_record_reg   <= {`RPK_AXI_DW{1'b0}};
      cmd_record_n_reg <= {`RPK_AXI_DW{1'b1}};
      cmd_record_t_reg <= {`RPK_AXI_DW{1'b0}};
    end else if (accept) begin
      cmd_record_reg   <= wrc_record;
      cmd_record_n_reg <= ~wrc_record;
      cmd_record_t_reg <= wrc_record;
    end
  end

  // address channel
  assign aw_fire = m_axi_awvalid && m_axi_awready;

  assign aw_valid_next = issue || (aw_valid && !m_axi_awready);

  always @(posedge clk) begin
    if (issue) begin
      aw_addr_reg   <= cmd_addr_vote;
      aw_addr_n_reg <= ~cmd_addr_vote;
      aw_addr_t_reg <= cmd_addr_vote;
      aw_len_reg    <= len_beats[LEN_W-1:0] - 1'b1;
      aw_len_n_reg  <= ~(len_beats[LEN_W-1:0] - 1'b1);
      aw_len_t_reg  <= len_beats[LEN_W-1:0] - 1'b1;
      aw_first_reg  <= cmd_first;
      aw_tag_reg    <= cmd_tag_vote;
      aw_tag_n_reg  <= ~cmd_tag_vote;
      aw_tag_t_reg  <= cmd_tag_vote;
    end
  end

  // bursts issued and not answered, and addresses accepted ahead of data
  always @(posedge clk) begin
    if (!rst_n) begin
      out_count_reg   <= {OUT_W{1'b0}};
      out_count_n_reg <= ~({OUT_W{1'b0}});
      out_count_t_reg <= {OUT_W{1'b0}};
      aw_credit_reg   <= {OUT_W{1'b0}};
      aw_credit_n_reg <= ~({OUT_W{1'b0}});
      aw_credit_t_reg <= {OUT_W{1'b0}};
    end else begin
      if (issue && !b_fire) begin
        out_count_reg   <= out_count_vote + 1'b1;
        out_count_n_reg <= ~(out_count_vote + 1'b1);
        out_count_t_reg <= out_count_vote + 1'b1;
      end else if (!issue && b_fire) begin
        out_count_reg   <= out_count_vote - 1'b1;
        out_count_n_reg <= ~(out_count_vote - 1'b1);
        out_count_t_reg <= out_count_vote - 1'b1;
      end
      if (aw_fire && !burst_start) begin
        aw_credit_reg   <= aw_credit_vote + 1'b1;
        aw_credit_n_reg <= ~(aw_credit_vote + 1'b1);
        aw_credit_t_reg <= aw_credit_vote + 1'b1;
      end else if (!aw_fire && burst_start) begin
        aw_credit_reg   <= aw_credit_vote - 1'b1;
        aw_credit_n_reg <= ~(aw_credit_vote - 1'b1);
        aw_credit_t_reg <= aw_credit_vote - 1'b1;
      end
    end
  end

  assign m_axi_awaddr  = aw_addr_vote;
  assign m_axi_awlen   = {{(8 - LEN_W) {1'b0}}, aw_len_vote};
  assign m_axi_awvalid = rst_n && aw_valid;
  assign wr_aw_fire    = aw_fire && aw_first_reg;
  assign wr_aw_tag     = aw_tag_vote;

  rpk_fifo #(
      .WIDTH (BURST_ENTRY_W),
      .DEPTH (BURST_DEPTH),
      .ZERO_W(`RPK_AXI_DW),
      .VOTE  (1)
  ) u_burst_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .zeroize(zeroize),
      .zeroize_busy(unused_burst_zeroize_busy),
      .s_valid(issue),
      .s_ready(burst_s_ready),
      .s_data({
        ~burst_s_data[BURST_W-1-:SHAPE_W],
        burst_s_data[BURST_W-1-:SHAPE_W],
        ~field_s_data,
        field_s_data,
        field_s_data,
        burst_s_data
      }),
      .m_valid(burst_m_valid),
      .m_ready(burst_pop),
      .m_data(burst_m_entry),
      .count(unused_burst_count),
      .fault(burst_fault)
  );

  rpk_fifo #(
      .WIDTH(END_ENTRY_W),
      .DEPTH(END_DEPTH),
      .VOTE (1)
  ) u_end_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .zeroize     (1'b0),
      .zeroize_busy(unused_end_zeroize_busy),
      .s_valid     (end_push),
      .s_ready     (end_s_ready),
      .s_data      ({~end_s_data, end_s_data, end_s_data}),
      .m_valid     (end_m_valid),
      .m_ready     (resp_due),
      .m_data      (end_m_entry),
      .count       (unused_end_count),
      .fault       (end_fault)
  );

  // a burst's first mark, length and field, and every response entry, are queued three times and voted
  assign {bq_shape_n, bq_shape_t, bq_field_n, bq_field_t, bq_field} = burst_m_entry[BURST_ENTRY_W-1:BURST_W];
  assign bq_shape = burst_m_entry[BURST_W-1-:SHAPE_W];
  assign bq_shape_vote = (bq_shape & ~bq_shape_n) | (bq_shape & bq_shape_t) | (~bq_shape_n & bq_shape_t);
  assign bq_field_vote = (bq_field & ~bq_field_n) | (bq_field & bq_field_t) | (~bq_field_n & bq_field_t);
  assign burst_m_data = {bq_shape_vote, burst_m_entry[BURST_W-SHAPE_W-1:0]};
  assign end_n = end_m_entry[END_ENTRY_W-1:2*END_W];
  assign end_t = end_m_entry[2*END_W-1:END_W];
  assign end_m_data = (end_m_entry[END_W-1:0] & ~end_n) | (end_m_entry[END_W-1:0] & end_t) | (~end_n & end_t);
  assign entries_bad = (burst_m_valid && ((bq_shape != ~bq_shape_n) || (bq_shape != bq_shape_t) ||
                                         (bq_field != ~bq_field_n) || (bq_field != bq_field_t))) ||
      (end_m_valid && ((end_m_entry[END_W-1:0] != ~end_n) || (end_m_entry[END_W-1:0] != end_t)));

  assign {bq_first, bq_len, bq_kind, bq_kind_pair, bq_keep, bq_keep_n, bq_gate, bq_gate_n, bq_payload} =
      burst_m_data;
  assign {bq_le, bq_bank, bq_word, bq_bytes} = bq_field_vote;
  assign bq_words = bq_bytes[12:3] + {{(WORDS_W - 1) {1'b0}}, |bq_bytes[2:0]};
  assign {end_bursts, end_code, end_tag} = end_m_data;

  // operand reader: one leading word per command, then two words per beat
  assign slot_read = !rb_kind && (rc_index_vote < rc_words_vote) && !drop;
  assign slot_needs_room = rb_slot == SLOT_SECOND;

  assign drain_req = rb_valid && slot_read && (!slot_needs_room || beat_room);
  assign drain_bank = rc_bank_vote;
  assign drain_addr = rc_addr_vote;
  assign slot_fire = rb_valid && (!slot_needs_room || beat_room) && (!slot_read || drain_gnt);
  assign slot_burst_end = slot_fire && slot_needs_room && (rb_beats_vote == ONE_BEAT);
  assign burst_pop = burst_m_valid && (!rb_valid || slot_burst_end);

  assign slot_literal = !rb_kind ? {`RPK_WORD_W{1'b0}} :
                        (rb_slot == SLOT_PRIME) ? rb_record_vote[`RPK_WORD_W-1:0] :
                        (rb_slot == SLOT_FIRST) ? rb_record_vote[`RPK_AXI_DW-1:`RPK_WORD_W] :
                        {`RPK_WORD_W{1'b0}};
  assign slot_strb = (rb_kind || (rc_left_vote >= BEAT_BYTES)) ? {`RPK_AXI_SW{1'b1}} :
                     ~({`RPK_AXI_SW{1'b1}} << rc_left_vote[3:0]);

  assign rb_valid_next = burst_pop || (rb_valid && !slot_burst_end);

  always @(*) begin
    rb_slot_next = rb_slot;
    if (burst_pop) begin
      rb_slot_next = bq_first ? SLOT_PRIME : SLOT_FIRST;
    end else if (slot_fire) begin
      rb_slot_next = (rb_slot == SLOT_FIRST) ? SLOT_SECOND : SLOT_FIRST;
    end
  end

  // control state, each bit with its complement
  assign ctl = {cmd_valid_reg, aw_valid_reg, rb_valid_reg, rb_slot_reg, wrr_valid_reg};
  assign ctl_next = {cmd_valid_next, aw_valid_next, rb_valid_next, rb_slot_next, resp_due};

  always @(posedge clk) begin
    if (!rst_n) begin
      {cmd_valid_reg, aw_valid_reg, rb_valid_reg, rb_slot_reg, wrr_valid_reg} <= CTL_RESET;
      ctl_n_reg <= ~CTL_RESET;
      ctl_t_reg <= CTL_RESET;
      fault_state_reg <= 1'b0;
    end else begin
      {cmd_valid_reg, aw_valid_reg, rb_valid_reg, rb_slot_reg, wrr_valid_reg} <= ctl_next;
      ctl_n_reg <= ~ctl_next;
      ctl_t_reg <= ctl_next;
      fault_state_reg <= (ctl != ~ctl_n_reg) || (ctl != ctl_t_reg) || first_bad || data_fault_state ||
          marks_bad || rb_marks_bad;
    end
  end

  assign fault_state = fault_state_reg;

  always @(posedge clk) begin
    if (zeroize) begin
      rb_record_reg   <= {`RPK_AXI_DW{1'b0}};
      rb_record_n_reg <= {`RPK_AXI_DW{1'b1}};
      rb_record_t_reg <= {`RPK_AXI_DW{1'b0}};
    end else if (burst_pop) begin
      rb_record_reg   <= bq_payload;
      rb_record_n_reg <= ~bq_payload;
      rb_record_t_reg <= bq_payload;
    end
  end

  always @(posedge clk) begin
    if (burst_pop) begin
      rb_beats_reg         <= {1'b0, bq_len} + ONE_BEAT;
      rb_beats_n_reg       <= ~({1'b0, bq_len} + ONE_BEAT);
      rb_beats_t_reg       <= {1'b0, bq_len} + ONE_BEAT;
      rb_burst_first_reg   <= 1'b1;
      rb_burst_first_n_reg <= 1'b0;
      rb_burst_first_t_reg <= 1'b1;
      rb_cmd_first_reg     <= bq_first;
      rb_cmd_first_n_reg   <= !bq_first;
      rb_kind_reg          <= bq_kind;
      rb_kind_n_reg        <= !bq_kind;
      rb_kind_t_reg        <= bq_kind;
      rb_kind_pair_reg     <= bq_kind_pair;
      rb_keep_reg          <= bq_keep;
      rb_keep_n_reg        <= bq_keep_n;
      rb_gate_reg          <= bq_gate;
      rb_gate_n_reg        <= bq_gate_n;
    end else if (slot_fire) begin
      if (rb_slot == SLOT_SECOND) begin
        rb_beats_reg         <= rb_beats_vote - ONE_BEAT;
        rb_beats_n_reg       <= ~(rb_beats_vote - ONE_BEAT);
        rb_beats_t_reg       <= rb_beats_vote - ONE_BEAT;
        rb_burst_first_reg   <= 1'b0;
        rb_burst_first_n_reg <= 1'b1;
        rb_burst_first_t_reg <= 1'b0;
        rb_cmd_first_reg     <= 1'b0;
        rb_cmd_first_n_reg   <= 1'b1;
      end
    end
  end


  assign first_addr = bq_le ? bq_word : bq_word + bq_words[`RPK_OPM_AW-1:0] - 1'b1;
  assign next_index = rc_index_vote + 1'b1;
  assign next_addr  = rc_le_vote ? rc_addr_vote + 1'b1 : rc_addr_vote - 1'b1;
  assign next_left  = (rc_left_vote >= BEAT_BYTES) ? rc_left_vote - BEAT_BYTES : {BYTES_W{1'b0}};

  always @(posedge clk) begin
    if (burst_pop && bq_first) begin
      rc_le_reg      <= bq_le;
      rc_le_n_reg    <= !bq_le;
      rc_le_t_reg    <= bq_le;
      rc_bank_reg    <= bq_bank;
      rc_bank_n_reg  <= !bq_bank;
      rc_bank_t_reg  <= bq_bank;
      rc_pad_reg     <= bq_le ? 3'd0 : 3'd0 - bq_bytes[2:0];
      rc_pad_n_reg   <= ~(bq_le ? 3'd0 : 3'd0 - bq_bytes[2:0]);
      rc_pad_t_reg   <= bq_le ? 3'd0 : 3'd0 - bq_bytes[2:0];
      rc_words_reg   <= bq_words;
      rc_words_n_reg <= ~bq_words;
      rc_words_t_reg <= bq_words;
      rc_index_reg   <= {WORDS_W{1'b0}};
      rc_index_n_reg <= {WORDS_W{1'b1}};
      rc_index_t_reg <= {WORDS_W{1'b0}};
      rc_addr_reg    <= first_addr;
      rc_addr_n_reg  <= ~first_addr;
      rc_addr_t_reg  <= first_addr;
      rc_left_reg    <= bq_bytes;
      rc_left_n_reg  <= ~bq_bytes;
      rc_left_t_reg  <= bq_bytes;
    end else if (slot_fire && !rb_kind) begin
      rc_index_reg   <= next_index;
      rc_index_n_reg <= ~next_index;
      rc_index_t_reg <= next_index;
      rc_addr_reg    <= next_addr;
      rc_addr_n_reg  <= ~next_addr;
      rc_addr_t_reg  <= next_addr;
      if (slot_needs_room) begin
        rc_left_reg   <= next_left;
        rc_left_n_reg <= ~next_left;
        rc_left_t_reg <= next_left;
      end
    end
  end

  // the reader's field state is loaded by every command's first burst, so it is compared while a burst is read
  assign fields_bad =
      (cmd_valid && ((cmd_bytes_reg != ~cmd_bytes_n_reg) || (cmd_bytes_reg != cmd_bytes_t_reg) ||
                     (cmd_le_reg == cmd_le_n_reg) || (cmd_le_reg != cmd_le_t_reg) ||
                     (cmd_bank_reg == cmd_bank_n_reg) || (cmd_bank_reg != cmd_bank_t_reg) ||
                     (cmd_word_reg != ~cmd_word_n_reg) || (cmd_word_reg != cmd_word_t_reg))) ||
      (rb_valid && ((rc_le_reg == rc_le_n_reg) || (rc_le_reg != rc_le_t_reg) ||
                    (rc_bank_reg == rc_bank_n_reg) || (rc_bank_reg != rc_bank_t_reg) ||
                    (rc_pad_reg != ~rc_pad_n_reg) || (rc_pad_reg != rc_pad_t_reg) ||
                    (rc_words_reg != ~rc_words_n_reg) || (rc_words_reg != rc_words_t_reg) ||
                    (rc_index_reg != ~rc_index_n_reg) || (rc_index_reg != rc_index_t_reg) ||
                    (rc_addr_reg != ~rc_addr_n_reg) || (rc_addr_reg != rc_addr_t_reg) ||
                    (rc_left_reg != ~rc_left_n_reg) || (rc_left_reg != rc_left_t_reg)));

  // latency line, beat assembly and the last stage before the write data
  rpk_dma_wr_data u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .drop              (drop),
      .drop_n            (drop_n),
      .zeroize           (zeroize),
      .slot_fire         (slot_fire),
      .slot_first        (rb_slot == SLOT_FIRST),
      .slot_second       (rb_slot == SLOT_SECOND),
      .slot_read         (slot_read),
      .slot_literal      (slot_literal),
      .slot_strb         (slot_strb),
      .slot_last         (rb_beats_vote == ONE_BEAT),
      .slot_last_n       (rb_beats_vote != ONE_BEAT),
      .slot_last_t       (rb_beats_vote == ONE_BEAT),
      .slot_burst_first  (rb_burst_first_vote),
      .slot_burst_first_n(!rb_burst_first_vote),
      .slot_burst_first_t(rb_burst_first_vote),
      .slot_cmd_first    (rb_cmd_first_reg),
      .slot_cmd_first_n  (rb_cmd_first_n_reg),
      .slot_kind         (rb_kind_pair_reg[1]),
      .slot_kind_n       (rb_kind_pair_reg[0]),
      .slot_keep         (rb_keep_reg),
      .slot_keep_n       (rb_keep_n_reg),
      .slot_gate         (rb_gate_reg),
      .slot_gate_n       (rb_gate_n_reg),
      .slot_pad          (rb_kind ? 3'd0 : rc_pad_vote),
      .slot_le           (rb_kind || rc_le_vote),
      .d_rcode           (d_rcode),
      .place_push        (issue && cmd_first),
      .place_record      (place_record_reg),
      .place_bank        (place_bank_reg),
      .place_le          (place_le_reg),
      .place_start       (place_start_reg),
      .place_words       (place_words_reg),
      .place_beats       (place_beats_reg),
      .place_room        (place_room),
      .beat_room         (beat_room),
      .aw_credit         (aw_credit_vote != {OUT_W{1'b0}}),
      .burst_start       (burst_start),
      .m_axi_wdata       (m_axi_wdata),
      .m_axi_wstrb       (m_axi_wstrb),
      .m_axi_wlast       (m_axi_wlast),
      .m_axi_wvalid      (m_axi_wvalid),
      .m_axi_wready      (m_axi_wready),
      .mark_valid        (mark_valid),
      .mark_int          (mark_int),
      .mark_int_n        (mark_int_n),
      .mark_kill         (mark_kill),
      .mark_kill_n       (mark_kill_n),
      .fault_gate        (fault_gate),
      .fault_state       (data_fault_state),
      .fault_counter     (data_fault_counter),
      .zeroize_busy      (zeroize_busy),
      .busy              (data_busy)
  );

  // per-burst integrity and flush marks, read back with the burst's response
  rpk_fifo #(
      .WIDTH(4),
      .DEPTH(END_DEPTH),
      .VOTE (1)
  ) u_int_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .zeroize     (1'b0),
      .zeroize_busy(unused_int_zeroize_busy),
      .s_valid     (mark_valid),
      .s_ready     (unused_int_s_ready),
      .s_data      ({mark_int, mark_int_n, mark_kill, mark_kill_n}),
      .m_valid     (unused_int_m_valid),
      .m_ready     (b_fire),
      .m_data      (int_m_data),
      .count       (unused_int_count),
      .fault       (int_fault)
  );

  // write responses, answered after the last burst of a command
  assign m_axi_bready     = rst_n;
  assign unused_bresp_low = m_axi_bresp[0];
  assign b_fire           = m_axi_bvalid && m_axi_bready;
  assign resp_due         = end_m_valid && (b_count_vote == end_bursts);

  // a mark is the OR over the command's bursts, and its complement the AND
  assign b_bus_next       = resp_due ? (b_fire && m_axi_bresp[1]) : (b_bus_vote || m_axi_bresp[1]);
  always @(posedge clk) begin
    if (!rst_n) begin
      b_count_reg   <= {BURSTS_W{1'b0}};
      b_count_n_reg <= ~({BURSTS_W{1'b0}});
      b_count_t_reg <= {BURSTS_W{1'b0}};
      b_bus_reg     <= 1'b0;
      b_bus_n_reg   <= 1'b1;
      b_bus_t_reg   <= 1'b0;
      b_int_reg     <= 1'b0;
      b_int_n_reg   <= 1'b1;
      b_kill_reg    <= 1'b0;
      b_kill_n_reg  <= 1'b1;
    end else if (resp_due) begin
      b_count_reg   <= {{(BURSTS_W - 1) {1'b0}}, b_fire};
      b_count_n_reg <= ~({{(BURSTS_W - 1) {1'b0}}, b_fire});
      b_count_t_reg <= {{(BURSTS_W - 1) {1'b0}}, b_fire};
      b_bus_reg     <= b_bus_next;
      b_bus_n_reg   <= !b_bus_next;
      b_bus_t_reg   <= b_bus_next;
      b_int_reg     <= b_fire && int_m_data[3];
      b_int_n_reg   <= !b_fire || int_m_data[2];
      b_kill_reg    <= b_fire && int_m_data[1];
      b_kill_n_reg  <= !b_fire || int_m_data[0];
    end else if (b_fire) begin
      b_count_reg   <= b_count_vote + 1'b1;
      b_count_n_reg <= ~(b_count_vote + 1'b1);
      b_count_t_reg <= b_count_vote + 1'b1;
      b_bus_reg     <= b_bus_next;
      b_bus_n_reg   <= !b_bus_next;
      b_bus_t_reg   <= b_bus_next;
      b_int_reg     <= b_int_reg || int_m_data[3];
      b_int_n_reg   <= b_int_n_reg && int_m_data[2];
      b_kill_reg    <= b_kill_reg || int_m_data[1];
      b_kill_n_reg  <= b_kill_n_reg && int_m_data[0];
    end
  end

  // rails of the marks and complements of the counters
  assign marks_bad = (b_int_reg == b_int_n_reg) || (b_kill_reg == b_kill_n_reg) ||
      (b_bus_reg == b_bus_n_reg) || (b_bus_reg != b_bus_t_reg) ||
      (b_fire && ((int_m_data[3] == int_m_data[2]) || (int_m_data[1] == int_m_data[0])));
  assign counts_bad = (out_count_reg != ~out_count_n_reg) || (out_count_reg != out_count_t_reg) ||
      (aw_credit_reg != ~aw_credit_n_reg) || (aw_credit_reg != aw_credit_t_reg) ||
      (b_count_reg != ~b_count_n_reg) || (b_count_reg != b_count_t_reg) ||
      (cmd_valid && ((cmd_beats_reg != ~cmd_beats_n_reg) || (cmd_beats_reg != cmd_beats_t_reg) ||
                     (cmd_bursts_reg != ~cmd_bursts_n_reg) || (cmd_bursts_reg != cmd_bursts_t_reg) ||
                     (cmd_bursts_up_reg != ~cmd_bursts_up_n_reg) || (cmd_bursts_up_reg != cmd_bursts_up_t_reg) ||
                     (cmd_edge_reg != ~cmd_edge_n_reg) || (cmd_edge_reg != cmd_edge_t_reg))) ||
      (rb_valid && ((rb_beats_reg != ~rb_beats_n_reg) || (rb_beats_reg != rb_beats_t_reg))) ||
      (aw_valid && ((aw_len_reg != ~aw_len_n_reg) || (aw_len_reg != aw_len_t_reg))) ||
      burst_fault || end_fault || int_fault || data_fault_counter || entries_bad || names_bad || fields_bad;

  // the copies are loaded together, so they are compared only while in use
  assign names_bad =
      (cmd_valid && ((cmd_ring_reg != ~cmd_ring_n_reg) || (cmd_ring_reg != cmd_ring_t_reg) ||
                     (cmd_base_reg != ~cmd_base_n_reg) || (cmd_base_reg != cmd_base_t_reg) ||
                     (cmd_limit_reg != ~cmd_limit_n_reg) || (cmd_limit_reg != cmd_limit_t_reg) ||
                     (cmd_addr_reg != ~cmd_addr_n_reg) || (cmd_addr_reg != cmd_addr_t_reg) ||
                     (cmd_pages_reg != ~cmd_pages_n_reg) || (cmd_pages_reg != cmd_pages_t_reg) ||
                     (cmd_page_up_reg != ~cmd_page_up_n_reg) || (cmd_page_up_reg != cmd_page_up_t_reg) ||
                     (cmd_record_reg != ~cmd_record_n_reg) || (cmd_record_reg != cmd_record_t_reg) ||
                     (cmd_tag_reg != ~cmd_tag_n_reg) || (cmd_tag_reg != cmd_tag_t_reg))) ||
      (rb_valid && ((rb_record_reg != ~rb_record_n_reg) || (rb_record_reg != rb_record_t_reg))) ||
      (aw_valid && ((aw_addr_reg != ~aw_addr_n_reg) || (aw_addr_reg != aw_addr_t_reg) ||
                    (aw_tag_reg != ~aw_tag_n_reg) || (aw_tag_reg != aw_tag_t_reg))) ||
      (wrr_valid_vote && ((wrr_err_reg != ~wrr_err_n_reg) || (wrr_err_reg != wrr_err_t_reg) ||
                          (wrr_tag_reg != ~wrr_tag_n_reg) || (wrr_tag_reg != wrr_tag_t_reg) ||
                          (wrr_flush_reg == wrr_flush_n_reg) || (wrr_flush_reg != wrr_flush_t_reg)));

  assign first_bad = cmd_valid && ((cmd_first_reg == cmd_first_n_reg) || (cmd_first_reg != cmd_first_t_reg) ||
                                   (cmd_kind_reg == cmd_kind_n_reg) || (cmd_kind_reg != cmd_kind_t_reg));

  // burst marks of the reader
  assign rb_marks_bad = rb_valid && ((rb_burst_first_reg == rb_burst_first_n_reg) ||
                                     (rb_burst_first_reg != rb_burst_first_t_reg) ||
                                     (rb_cmd_first_reg == rb_cmd_first_n_reg) ||
                                     (rb_kind_reg == rb_kind_n_reg) || (rb_kind_reg != rb_kind_t_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_counter_reg <= 1'b0;
    end else begin
      fault_counter_reg <= counts_bad;
    end
  end

  assign fault_counter = fault_counter_reg;

  // response register, its valid bit in the control state
  assign wrr_err_next = (end_code != `RPK_DERR_OK) ? end_code :
                        (b_int_reg || !b_int_n_reg) ? `RPK_DERR_INTEGRITY :
                        (b_bus_vote || b_kill_reg || !b_kill_n_reg) ? `RPK_DERR_BUS : `RPK_DERR_OK;

  // A command that the flush retired, or with a beat that it stopped, is reported apart from a
  // bus error, because its beats were not written. Only a drop retires with a bus error code.
  assign wrr_flush_next = (end_code == `RPK_DERR_BUS) || b_kill_reg || !b_kill_n_reg;

  always @(posedge clk) begin
    if (resp_due) begin
      wrr_tag_reg   <= end_tag;
      wrr_tag_n_reg <= ~end_tag;
      wrr_tag_t_reg <= end_tag;
      wrr_err_reg   <= wrr_err_next;
      wrr_err_n_reg <= ~wrr_err_next;
      wrr_err_t_reg <= wrr_err_next;
    end
  end

  always @(posedge clk) begin
    if (resp_due) begin
      wrr_flush_reg   <= wrr_flush_next;
      wrr_flush_n_reg <= !wrr_flush_next;
      wrr_flush_t_reg <= wrr_flush_next;
    end
  end

  assign wrr_valid = wrr_valid_vote;
  assign wrr_err = wrr_err_vote;
  assign wrr_tag = wrr_tag_vote;
  assign wrr_flush = wrr_flush_vote;

  assign idle = !cmd_valid && !aw_valid && (out_count_vote == {OUT_W{1'b0}}) && !burst_m_valid &&
                !rb_valid && !data_busy && !end_m_valid;

endmodule
