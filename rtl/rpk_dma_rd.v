`include "rpk_defs.vh"

module rpk_dma_rd (
    input  wire                              clk,
    input  wire                              rst_n,
    input  wire                              drop,
    input  wire                              zeroize,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_base,
    input  wire [`RPK_RINGS*`RPK_AXI_AW-1:0] win_limit,
    input  wire                              rdc_valid,
    output wire                              rdc_ready,
    input  wire [           `RPK_RING_W-1:0] rdc_ring,
    input  wire [           `RPK_AXI_AW-1:0] rdc_addr,
    input  wire [                      12:0] rdc_bytes,
    input  wire                              rdc_desc,
    input  wire                              rdc_bank,
    input  wire [           `RPK_OPM_AW-1:0] rdc_word,
    input  wire                              rdc_le,
    input  wire [           `RPK_SLOT_W-1:0] rdc_tag,
    output wire                              rdr_valid,
    output wire [                       1:0] rdr_err,
    output wire [           `RPK_SLOT_W-1:0] rdr_tag,
    output wire                              rdd_valid,
    output wire [           `RPK_AXI_DW-1:0] rdd_data,
    output wire                              rd_ar_fire,
    output wire [           `RPK_SLOT_W-1:0] rd_ar_tag,
    output wire [           `RPK_AXI_AW-1:0] m_axi_araddr,
    output wire [                       7:0] m_axi_arlen,
    output wire                              m_axi_arvalid,
    input  wire                              m_axi_arready,
    input  wire [           `RPK_AXI_DW-1:0] m_axi_rdata,
    input  wire [                       1:0] m_axi_rresp,
    input  wire                              m_axi_rlast,
    input  wire                              m_axi_rvalid,
    output wire                              m_axi_rready,
    output wire                              fill_req,
    input  wire                              fill_gnt,
    output wire                              fill_bank,
    output wire [           `RPK_OPM_AW-1:0] fill_addr,
    output wire [           `RPK_WORD_W-1:0] fill_data,
    output wire                              idle,
    output wire                              fault_state,
    output wire                              fault_counter
);

  localparam BEATS_W = 10;
  localparam BURSTS_W = 6;
  localparam OUT_W = 4;
  localparam WORDS_W = 11;
  localparam [OUT_W-1:0] OUT_MAX = `RPK_AXI_MAX_OUTST;
  localparam [4:0] BURST_MAX = `RPK_AXI_MAX_BURST;
  localparam CTX_W = 1 + 1 + 1 + `RPK_OPM_AW + 13 + `RPK_SLOT_W;
  localparam END_W = BURSTS_W + 2;
  localparam META_W = 1 + 2 + 1 + 1 + 1 + CTX_W;
  localparam BEAT_W = META_W + `RPK_AXI_DW;
  localparam BEAT_ENTRY_W = 3 * META_W + `RPK_AXI_DW;
  localparam CTX_DEPTH = 8;
  localparam BEAT_DEPTH = 4;
  localparam CTL_W = 7;
  localparam [CTL_W-1:0] CTL_RESET = 7'b0010000;
  localparam WIN_LO = `RPK_WIN_SHIFT;
  localparam WIN_W = `RPK_AXI_AW - WIN_LO;
  localparam EDGE_W = 9;

  // command register
  reg                             cmd_valid_reg;
  reg  [         `RPK_RING_W-1:0] cmd_ring_reg;
  reg  [         `RPK_AXI_AW-1:0] cmd_addr_reg;
  reg  [             BEATS_W-1:0] cmd_beats_reg;
  reg  [                    12:0] cmd_bytes_reg;
  reg                             cmd_desc_reg;
  reg                             cmd_bank_reg;
  reg  [         `RPK_OPM_AW-1:0] cmd_word_reg;
  reg                             cmd_le_reg;
  reg  [         `RPK_SLOT_W-1:0] cmd_tag_reg;
  reg                             cmd_first_reg;
  reg  [            BURSTS_W-1:0] cmd_bursts_reg;

  // read address
  reg                             ar_valid_reg;
  reg  [         `RPK_AXI_AW-1:0] ar_addr_reg;
  reg  [                     3:0] ar_len_reg;
  reg                             ar_first_reg;
  reg  [         `RPK_SLOT_W-1:0] ar_tag_reg;
  reg  [               OUT_W-1:0] out_count_reg;

  // read data
  reg  [            BURSTS_W-1:0] done_bursts_reg;
  reg                             first_beat_reg;

  // packer
  reg                             pk_valid_reg;
  reg                             pk_token_reg;
  reg  [                     1:0] pk_code_reg;
  reg                             pk_err_reg;
  reg                             pk_flushed_reg;
  reg                             pk_desc_reg;
  reg  [         `RPK_SLOT_W-1:0] pk_tag_reg;
  reg  [         `RPK_AXI_DW-1:0] pk_data_reg;
  reg                             pk_phase_reg;
  reg  [         `RPK_WORD_W-9:0] pk_carry_reg;
  reg                             cs_le_reg;
  reg                             cs_bank_reg;
  reg  [                     2:0] cs_rem_reg;
  reg  [             WORDS_W-1:0] cs_words_reg;
  reg  [             WORDS_W-1:0] cs_index_reg;
  reg  [         `RPK_OPM_AW-1:0] cs_addr_reg;
  reg                             cs_err_reg;
  reg                             cs_flushed_reg;

  // control state, its complement and a second true copy, read through a vote
  reg  [               CTL_W-1:0] ctl_n_reg;
  reg  [               CTL_W-1:0] ctl_t_reg;
  wire [               CTL_W-1:0] ctl_vote;
  wire                            cmd_valid;
  wire                            ar_valid;
  wire                            first_beat;
  wire                            pk_valid;
  wire                            pk_phase;
  wire                            rdr_valid_vote;
  wire                            rdd_valid_vote;
  wire                            rdr_valid_next;
  wire                            rdd_valid_next;
  reg                             fault_state_reg;

  // first marks of the command and the burst presented, token and descriptor marks of the packed beat
  reg                             cmd_first_n_reg;
  reg                             cmd_first_t_reg;
  reg                             ar_first_n_reg;
  reg                             ar_first_t_reg;
  reg                             pk_token_n_reg;
  reg                             pk_token_t_reg;
  reg                             pk_desc_n_reg;
  reg                             pk_desc_t_reg;
  wire                            cmd_first;
  wire                            ar_first;
  wire                            pk_token;
  wire                            pk_desc;
  wire                            marks_bad;

  // each counter is held three times, true, complemented and true again, and read through a vote
  reg  [             BEATS_W-1:0] cmd_beats_n_reg;
  reg  [             BEATS_W-1:0] cmd_beats_t_reg;
  reg  [            BURSTS_W-1:0] cmd_bursts_n_reg;
  reg  [            BURSTS_W-1:0] cmd_bursts_t_reg;
  reg  [            BURSTS_W-1:0] cmd_bursts_up_reg;
  reg  [            BURSTS_W-1:0] cmd_bursts_up_n_reg;
  reg  [            BURSTS_W-1:0] cmd_bursts_up_t_reg;
  reg  [              EDGE_W-1:0] cmd_edge_reg;
  reg  [              EDGE_W-1:0] cmd_edge_n_reg;
  reg  [              EDGE_W-1:0] cmd_edge_t_reg;
  reg  [               OUT_W-1:0] out_count_n_reg;
  reg  [               OUT_W-1:0] out_count_t_reg;
  reg  [            BURSTS_W-1:0] done_bursts_n_reg;
  reg  [            BURSTS_W-1:0] done_bursts_t_reg;
  reg                             fault_counter_reg;

  // addresses, rings, tags, lengths and response codes are held the same way
  reg  [         `RPK_RING_W-1:0] cmd_ring_n_reg;
  reg  [         `RPK_RING_W-1:0] cmd_ring_t_reg;
  reg  [         `RPK_AXI_AW-1:0] cmd_addr_n_reg;
  reg  [         `RPK_AXI_AW-1:0] cmd_addr_t_reg;
  reg  [         `RPK_SLOT_W-1:0] cmd_tag_n_reg;
  reg  [         `RPK_SLOT_W-1:0] cmd_tag_t_reg;
  reg  [         `RPK_AXI_AW-1:0] ar_addr_n_reg;
  reg  [         `RPK_AXI_AW-1:0] ar_addr_t_reg;
  reg  [                     3:0] ar_len_n_reg;
  reg  [                     3:0] ar_len_t_reg;
  reg  [         `RPK_SLOT_W-1:0] ar_tag_n_reg;
  reg  [         `RPK_SLOT_W-1:0] ar_tag_t_reg;
  reg  [                     1:0] pk_code_n_reg;
  reg  [                     1:0] pk_code_t_reg;
  reg  [         `RPK_SLOT_W-1:0] pk_tag_n_reg;
  reg  [         `RPK_SLOT_W-1:0] pk_tag_t_reg;
  reg  [                     1:0] rdr_err_n_reg;
  reg  [                     1:0] rdr_err_t_reg;
  reg  [         `RPK_SLOT_W-1:0] rdr_tag_n_reg;
  reg  [         `RPK_SLOT_W-1:0] rdr_tag_t_reg;

  // command fields, the packer's marks and field state, held the same way
  reg  [                    12:0] cmd_bytes_n_reg;
  reg  [                    12:0] cmd_bytes_t_reg;
  reg                             cmd_desc_n_reg;
  reg                             cmd_desc_t_reg;
  reg                             cmd_bank_n_reg;
  reg                             cmd_bank_t_reg;
  reg  [         `RPK_OPM_AW-1:0] cmd_word_n_reg;
  reg  [         `RPK_OPM_AW-1:0] cmd_word_t_reg;
  reg                             cmd_le_n_reg;
  reg                             cmd_le_t_reg;
  reg                             pk_err_n_reg;
  reg                             pk_err_t_reg;
  reg                             pk_flushed_n_reg;
  reg                             pk_flushed_t_reg;
  reg                             cs_le_n_reg;
  reg                             cs_le_t_reg;
  reg                             cs_bank_n_reg;
  reg                             cs_bank_t_reg;
  reg  [                     2:0] cs_rem_n_reg;
  reg  [                     2:0] cs_rem_t_reg;
  reg  [             WORDS_W-1:0] cs_words_n_reg;
  reg  [             WORDS_W-1:0] cs_words_t_reg;
  reg  [             WORDS_W-1:0] cs_index_n_reg;
  reg  [             WORDS_W-1:0] cs_index_t_reg;
  reg  [         `RPK_OPM_AW-1:0] cs_addr_n_reg;
  reg  [         `RPK_OPM_AW-1:0] cs_addr_t_reg;
  reg                             cs_err_n_reg;
  reg                             cs_err_t_reg;
  reg                             cs_flushed_n_reg;
  reg                             cs_flushed_t_reg;
  wire [                    12:0] cmd_bytes_vote;
  wire                            cmd_desc_vote;
  wire                            cmd_bank_vote;
  wire [         `RPK_OPM_AW-1:0] cmd_word_vote;
  wire                            cmd_le_vote;
  wire                            pk_err_vote;
  wire                            pk_flushed_vote;
  wire                            cs_le_vote;
  wire                            cs_bank_vote;
  wire [                     2:0] cs_rem_vote;
  wire [             WORDS_W-1:0] cs_words_vote;
  wire [             WORDS_W-1:0] cs_index_vote;
  wire [         `RPK_OPM_AW-1:0] cs_addr_vote;
  wire                            cs_err_vote;
  wire                            cs_flushed_vote;
  wire                            fields_bad;
  wire [         `RPK_OPM_AW-1:0] first_addr;
  wire [             WORDS_W-1:0] next_index;
  wire [         `RPK_OPM_AW-1:0] next_addr;

  // window of the command's ring, taken at intake
  reg  [               WIN_W-1:0] cmd_base_reg;
  reg  [               WIN_W-1:0] cmd_base_n_reg;
  reg  [               WIN_W-1:0] cmd_base_t_reg;
  reg  [               WIN_W-1:0] cmd_limit_reg;
  reg  [               WIN_W-1:0] cmd_limit_n_reg;
  reg  [               WIN_W-1:0] cmd_limit_t_reg;
  wire [               WIN_W-1:0] cmd_base_vote;
  wire [               WIN_W-1:0] cmd_limit_vote;
  reg  [                     1:0] cmd_pages_reg;
  reg  [                     1:0] cmd_pages_n_reg;
  reg  [                     1:0] cmd_pages_t_reg;
  wire [                     1:0] cmd_pages_vote;
  wire [                     1:0] pages_in;
  wire [               WIN_W-1:0] page_one;
  wire [                    13:0] low_sum;
  wire [               WIN_W-1:0] page_up_next;
  wire [               WIN_W-1:0] page_next;
  wire [                     7:0] line_next;
  wire [               WIN_W-1:0] cmd_page_up_vote;
  wire                            at_edge;
  reg  [               WIN_W-1:0] cmd_page_up_reg;
  reg  [               WIN_W-1:0] cmd_page_up_n_reg;
  reg  [               WIN_W-1:0] cmd_page_up_t_reg;
  wire [               WIN_W-1:0] base_in;
  wire [               WIN_W-1:0] limit_in;
  wire [         `RPK_AXI_AW-1:0] cmd_addr_vote;
  wire [         `RPK_SLOT_W-1:0] cmd_tag_vote;
  wire [         `RPK_AXI_AW-1:0] ar_addr_vote;
  wire [                     3:0] ar_len_vote;
  wire [         `RPK_SLOT_W-1:0] ar_tag_vote;
  wire [                     1:0] pk_code_vote;
  wire [         `RPK_SLOT_W-1:0] pk_tag_vote;
  wire [                     1:0] rdr_err_vote;
  wire [         `RPK_SLOT_W-1:0] rdr_tag_vote;
  wire [         `RPK_AXI_AW-1:0] cmd_addr_next;
  wire [                     1:0] rdr_err_next;
  wire                            names_bad;
  wire                            entries_bad;
  wire                            ctx_fault;
  wire                            end_fault;
  wire                            beat_fault;
  wire [             3*CTX_W-1:0] ctx_m_entry;
  wire [             3*END_W-1:0] end_m_entry;
  wire [        BEAT_ENTRY_W-1:0] beat_m_entry;
  wire [               CTX_W-1:0] ctx_n;
  wire [               CTX_W-1:0] ctx_t;
  wire [               END_W-1:0] end_n;
  wire [               END_W-1:0] end_t;
  wire [              META_W-1:0] meta_s_data;
  wire [              META_W-1:0] meta;
  wire [              META_W-1:0] meta_n;
  wire [              META_W-1:0] meta_t;
  wire [              META_W-1:0] meta_vote;
  wire [             BEATS_W-1:0] cmd_beats_vote;
  wire [            BURSTS_W-1:0] cmd_bursts_vote;
  wire [            BURSTS_W-1:0] cmd_bursts_up_vote;
  wire [              EDGE_W-1:0] cmd_edge_vote;
  wire [              EDGE_W-1:0] edge_in;
  wire [              EDGE_W-1:0] edge_next;
  wire [             BEATS_W-1:0] beats_next;
  wire [               OUT_W-1:0] out_count_vote;
  wire [            BURSTS_W-1:0] done_bursts_vote;

  // responses
  reg                             rdr_valid_reg;
  reg  [                     1:0] rdr_err_reg;
  reg  [         `RPK_SLOT_W-1:0] rdr_tag_reg;
  reg                             rdd_valid_reg;
  reg  [         `RPK_AXI_DW-1:0] rdd_data_reg;

  wire                            accept;
  wire                            cmd_valid_next;
  wire                            ar_valid_next;
  wire                            first_beat_next;
  wire                            pk_valid_next;
  wire                            pk_phase_next;
  wire [               CTL_W-1:0] ctl;
  wire [               CTL_W-1:0] ctl_next;
  wire                            unused_rresp_low;
  wire [             BEATS_W-1:0] beats_in;
  wire                            in_window;
  wire                            within_max;
  wire                            within_edge;
  wire [                     4:0] cap_beats;
  wire [                     4:0] len_beats;
  wire                            last_burst;
  wire                            ar_free;
  wire                            out_room;
  wire                            refuse;
  wire                            issue;
  wire                            retire;
  wire                            retire_quiet;
  wire [                     1:0] retire_code;

  wire                            ctx_s_ready;
  wire                            ctx_m_valid;
  wire [               CTX_W-1:0] ctx_s_data;
  wire [               CTX_W-1:0] ctx_m_data;
  wire                            ctx_push;
  wire                            end_s_ready;
  wire                            end_m_valid;
  wire [               END_W-1:0] end_s_data;
  wire [               END_W-1:0] end_m_data;
  wire                            end_push;
  wire [            BURSTS_W-1:0] end_bursts;
  wire [                     1:0] end_code;
  wire [ $clog2(CTX_DEPTH+1)-1:0] unused_ctx_count;
  wire [ $clog2(CTX_DEPTH+1)-1:0] unused_end_count;

  wire                            token_due;
  wire                            token_push;
  wire                            r_ready;
  wire                            r_fire;
  wire                            beat_s_ready;
  wire                            beat_m_valid;
  wire                            beat_push;
  wire                            beat_pop;
  wire [         `RPK_AXI_DW-1:0] beat_data;
  wire [              BEAT_W-1:0] beat_s_data;
  wire [              BEAT_W-1:0] beat_m_data;
  wire [$clog2(BEAT_DEPTH+1)-1:0] unused_beat_count;
  wire                            unused_beat_zeroize_busy;
  wire                            unused_ctx_zeroize_busy;
  wire                            unused_end_zeroize_busy;

  wire                            bf_token;
  wire [                     1:0] bf_code;
  wire                            bf_err;
  wire                            bf_flushed;
  wire                            bf_first;
  wire                            bf_desc;
  wire                            bf_le;
  wire                            bf_bank;
  wire [         `RPK_OPM_AW-1:0] bf_word;
  wire [                    12:0] bf_bytes;
  wire [         `RPK_SLOT_W-1:0] bf_tag;
  wire [         `RPK_AXI_DW-1:0] bf_data;
  wire [             WORDS_W-1:0] bf_words;

  wire [                     2:0] cs_pad;
  wire [         `RPK_WORD_W-1:0] packed_lo;
  wire [         `RPK_WORD_W-1:0] packed_hi;
  wire [         `RPK_WORD_W-1:0] packed_word;
  reg  [         `RPK_WORD_W-1:0] top_mask;
  wire                            pk_field;
  wire                            pk_word_in;
  wire                            pk_write;
  wire                            pk_zero;
  wire                            pk_step;
  wire                            pk_done;

  // majority of the three copies
  assign cmd_beats_vote = (cmd_beats_reg & ~cmd_beats_n_reg) | (cmd_beats_reg & cmd_beats_t_reg) |
      (~cmd_beats_n_reg & cmd_beats_t_reg);
  assign cmd_bursts_vote = (cmd_bursts_reg & ~cmd_bursts_n_reg) | (cmd_bursts_reg & cmd_bursts_t_reg) |
      (~cmd_bursts_n_reg & cmd_bursts_t_reg);
  assign out_count_vote = (out_count_reg & ~out_count_n_reg) | (out_count_reg & out_count_t_reg) |
      (~out_count_n_reg & out_count_t_reg);
  assign done_bursts_vote = (done_bursts_reg & ~done_bursts_n_reg) | (done_bursts_reg & done_bursts_t_reg) |
      (~done_bursts_n_reg & done_bursts_t_reg);
  assign cmd_addr_vote = (cmd_addr_reg & ~cmd_addr_n_reg) | (cmd_addr_reg & cmd_addr_t_reg) |
      (~cmd_addr_n_reg & cmd_addr_t_reg);
  assign cmd_tag_vote = (cmd_tag_reg & ~cmd_tag_n_reg) | (cmd_tag_reg & cmd_tag_t_reg) |
      (~cmd_tag_n_reg & cmd_tag_t_reg);
  assign ar_addr_vote = (ar_addr_reg & ~ar_addr_n_reg) | (ar_addr_reg & ar_addr_t_reg) |
      (~ar_addr_n_reg & ar_addr_t_reg);
  assign ar_len_vote = (ar_len_reg & ~ar_len_n_reg) | (ar_len_reg & ar_len_t_reg) | (~ar_len_n_reg & ar_len_t_reg);
  assign ar_tag_vote = (ar_tag_reg & ~ar_tag_n_reg) | (ar_tag_reg & ar_tag_t_reg) | (~ar_tag_n_reg & ar_tag_t_reg);
  assign pk_code_vote = (pk_code_reg & ~pk_code_n_reg) | (pk_code_reg & pk_code_t_reg) |
      (~pk_code_n_reg & pk_code_t_reg);
  assign pk_tag_vote = (pk_tag_reg & ~pk_tag_n_reg) | (pk_tag_reg & pk_tag_t_reg) | (~pk_tag_n_reg & pk_tag_t_reg);
  assign rdr_err_vote = (rdr_err_reg & ~rdr_err_n_reg) | (rdr_err_reg & rdr_err_t_reg) |
      (~rdr_err_n_reg & rdr_err_t_reg);
  assign rdr_tag_vote = (rdr_tag_reg & ~rdr_tag_n_reg) | (rdr_tag_reg & rdr_tag_t_reg) |
      (~rdr_tag_n_reg & rdr_tag_t_reg);
  assign cmd_bytes_vote = (cmd_bytes_reg & ~cmd_bytes_n_reg) | (cmd_bytes_reg & cmd_bytes_t_reg) |
      (~cmd_bytes_n_reg & cmd_bytes_t_reg);
  assign cmd_desc_vote = (cmd_desc_reg && !cmd_desc_n_reg) || (cmd_desc_reg && cmd_desc_t_reg) ||
      (!cmd_desc_n_reg && cmd_desc_t_reg);
  assign cmd_bank_vote = (cmd_bank_reg && !cmd_bank_n_reg) || (cmd_bank_reg && cmd_bank_t_reg) ||
      (!cmd_bank_n_reg && cmd_bank_t_reg);
  assign cmd_word_vote = (cmd_word_reg & ~cmd_word_n_reg) | (cmd_word_reg & cmd_word_t_reg) |
      (~cmd_word_n_reg & cmd_word_t_reg);
  assign cmd_le_vote = (cmd_le_reg && !cmd_le_n_reg) || (cmd_le_reg && cmd_le_t_reg) || (!cmd_le_n_reg && cmd_le_t_reg);
  assign pk_err_vote = (pk_err_reg && !pk_err_n_reg) || (pk_err_reg && pk_err_t_reg) || (!pk_err_n_reg && pk_err_t_reg);
  assign pk_flushed_vote = (pk_flushed_reg && !pk_flushed_n_reg) || (pk_flushed_reg && pk_flushed_t_reg) ||
      (!pk_flushed_n_reg && pk_flushed_t_reg);
  assign cs_le_vote = (cs_le_reg && !cs_le_n_reg) || (cs_le_reg && cs_le_t_reg) || (!cs_le_n_reg && cs_le_t_reg);
  assign cs_bank_vote = (cs_bank_reg && !cs_bank_n_reg) || (cs_bank_reg && cs_bank_t_reg) ||
      (!cs_bank_n_reg && cs_bank_t_reg);
  assign cs_rem_vote = (cs_rem_reg & ~cs_rem_n_reg) | (cs_rem_reg & cs_rem_t_reg) | (~cs_rem_n_reg & cs_rem_t_reg);
  assign cs_words_vote = (cs_words_reg & ~cs_words_n_reg) | (cs_words_reg & cs_words_t_reg) |
      (~cs_words_n_reg & cs_words_t_reg);
  assign cs_index_vote = (cs_index_reg & ~cs_index_n_reg) | (cs_index_reg & cs_index_t_reg) |
      (~cs_index_n_reg & cs_index_t_reg);
  assign cs_addr_vote = (cs_addr_reg & ~cs_addr_n_reg) | (cs_addr_reg & cs_addr_t_reg) |
      (~cs_addr_n_reg & cs_addr_t_reg);
  assign cs_err_vote = (cs_err_reg && !cs_err_n_reg) || (cs_err_reg && cs_err_t_reg) || (!cs_err_n_reg && cs_err_t_reg);
  assign cs_flushed_vote = (cs_flushed_reg && !cs_flushed_n_reg) || (cs_flushed_reg && cs_flushed_t_reg) ||
      (!cs_flushed_n_reg && cs_flushed_t_reg);
  assign cmd_pages_vote = (cmd_pages_reg & ~cmd_pages_n_reg) | (cmd_pages_reg & cmd_pages_t_reg) |
      (~cmd_pages_n_reg & cmd_pages_t_reg);
  assign cmd_page_up_vote = (cmd_page_up_reg & ~cmd_page_up_n_reg) | (cmd_page_up_reg & cmd_page_up_t_reg) |
      (~cmd_page_up_n_reg & cmd_page_up_t_reg);
  assign cmd_edge_vote = (cmd_edge_reg & ~cmd_edge_n_reg) | (cmd_edge_reg & cmd_edge_t_reg) |
      (~cmd_edge_n_reg & cmd_edge_t_reg);
  assign cmd_bursts_up_vote = (cmd_bursts_up_reg & ~cmd_bursts_up_n_reg) | (cmd_bursts_up_reg & cmd_bursts_up_t_reg) |
      (~cmd_bursts_up_n_reg & cmd_bursts_up_t_reg);
  assign cmd_base_vote = (cmd_base_reg & ~cmd_base_n_reg) | (cmd_base_reg & cmd_base_t_reg) |
      (~cmd_base_n_reg & cmd_base_t_reg);
  assign cmd_limit_vote = (cmd_limit_reg & ~cmd_limit_n_reg) | (cmd_limit_reg & cmd_limit_t_reg) |
      (~cmd_limit_n_reg & cmd_limit_t_reg);

  assign cmd_first = (cmd_first_reg && !cmd_first_n_reg) || (cmd_first_reg && cmd_first_t_reg) ||
      (!cmd_first_n_reg && cmd_first_t_reg);
  assign ar_first = (ar_first_reg && !ar_first_n_reg) || (ar_first_reg && ar_first_t_reg) ||
      (!ar_first_n_reg && ar_first_t_reg);
  assign pk_token = (pk_token_reg && !pk_token_n_reg) || (pk_token_reg && pk_token_t_reg) ||
      (!pk_token_n_reg && pk_token_t_reg);
  assign pk_desc = (pk_desc_reg && !pk_desc_n_reg) || (pk_desc_reg && pk_desc_t_reg) ||
      (!pk_desc_n_reg && pk_desc_t_reg);

  assign ctl_vote = (ctl & ~ctl_n_reg) | (ctl & ctl_t_reg) | (~ctl_n_reg & ctl_t_reg);
  assign {cmd_valid, ar_valid, first_beat, pk_valid, pk_phase, rdr_valid_vote, rdd_valid_vote} = ctl_vote;

  // command intake
  assign rdc_ready = rst_n && !cmd_valid;
  assign accept = rdc_valid && rdc_ready;
  assign beats_in = rdc_bytes[12:4] + {{(BEATS_W - 1) {1'b0}}, |rdc_bytes[3:0]};

  // window of the command's ring, checked once over all of its beats
  assign base_in = win_base[rdc_ring*`RPK_AXI_AW+WIN_LO+:WIN_W];
  assign limit_in = win_limit[rdc_ring*`RPK_AXI_AW+WIN_LO+:WIN_W];

  // The pages that the beats touch and the page after the first are summed
  // at intake, so that no adder stands between the command registers and the
  // queues in the issue cycle. The beats end at most two pages past the first.
  assign low_sum = {2'b00, rdc_addr[WIN_LO-1:0]} + {beats_in, 4'h0};
  assign pages_in = low_sum[13:12] + {1'b0, |low_sum[WIN_LO-1:0]};
  assign page_one = rdc_addr[`RPK_AXI_AW-1:WIN_LO] + 1'b1;

  rpk_dma_window u_window (
      .page     (cmd_addr_vote[`RPK_AXI_AW-1:WIN_LO]),
      .pages    (cmd_pages_vote),
      .empty    (cmd_bytes_vote == 13'd0),
      .win_base (cmd_base_vote),
      .win_limit(cmd_limit_vote),
      .in_window(in_window)
  );

  // burst split at 16 beats and at 4 KiB, the beats to the next edge kept apart
  assign edge_in = 9'd256 - {1'b0, rdc_addr[11:4]};
  assign within_max = cmd_beats_vote <= {{(BEATS_W - 5) {1'b0}}, BURST_MAX};
  assign within_edge = cmd_beats_vote <= {1'b0, cmd_edge_vote};
  assign cap_beats = within_max ? cmd_beats_vote[4:0] : BURST_MAX;
  assign len_beats = ({4'h0, cap_beats} > cmd_edge_vote) ? cmd_edge_vote[4:0] : cap_beats;
  assign last_burst = within_max && within_edge;
  assign beats_next = cmd_beats_vote - {{(BEATS_W - 5) {1'b0}}, len_beats};
  assign edge_next = at_edge ? 9'd256 : cmd_edge_vote - {4'h0, len_beats};

  assign ar_free = !ar_valid || m_axi_arready;
  assign out_room = out_count_vote < OUT_MAX;
  assign refuse = cmd_first && !in_window;

  assign issue = cmd_valid && !drop && !refuse && ar_free && out_room && end_s_ready &&
                 (!cmd_first || ctx_s_ready);
  assign retire = cmd_valid && (drop || refuse) && end_s_ready && (!cmd_first || ctx_s_ready);
  assign retire_quiet = retire && cmd_first;
  assign retire_code = drop ? `RPK_DERR_BUS : `RPK_DERR_WINDOW;

  assign ctx_push = (issue || retire_quiet) && cmd_first;
  assign ctx_s_data = {
    cmd_desc_vote, cmd_le_vote, cmd_bank_vote, cmd_word_vote, cmd_bytes_vote, cmd_tag_vote
  };
  assign end_push = (issue && last_burst) || retire;
  assign end_s_data = retire ? {cmd_bursts_vote, retire_code} : {cmd_bursts_up_vote, `RPK_DERR_OK};

  assign cmd_valid_next = accept || (cmd_valid && !((issue && last_burst) || retire));

  // a burst never crosses 4 KiB, so the next address takes the next page
  // from registers of its own when the burst ends on the edge
  assign at_edge = cmd_edge_vote == {4'h0, len_beats};
  assign line_next = cmd_addr_vote[WIN_LO-1:4] + {3'b000, len_beats};
  assign page_next = at_edge ? cmd_page_up_vote : cmd_addr_vote[`RPK_AXI_AW-1:WIN_LO];
  assign page_up_next = cmd_page_up_vote + 1'b1;
  assign cmd_addr_next = accept ? rdc_addr : {page_next, line_next, cmd_addr_vote[3:0]};

  always @(posedge clk) begin
    if (accept) begin
      cmd_ring_reg        <= rdc_ring;
      cmd_ring_n_reg      <= ~rdc_ring;
      cmd_ring_t_reg      <= rdc_ring;
      cmd_base_reg        <= base_in;
      cmd_base_n_reg      <= ~base_in;
      cmd_base_t_reg      <= base_in;
      cmd_limit_reg       <= limit_in;
      cmd_limit_n_reg     <= ~limit_in;
      cmd_limit_t_reg     <= limit_in;
      cmd_beats_reg       <= beats_in;
      cmd_beats_n_reg     <= ~(beats_in);
      cmd_beats_t_reg     <= beats_in;
      cmd_pages_reg       <= pages_in;
      cmd_pages_n_reg     <= ~pages_in;
      cmd_pages_t_reg     <= pages_in;
      cmd_edge_reg        <= edge_in;
      cmd_edge_n_reg      <= ~edge_in;
      cmd_edge_t_reg      <= edge_in;
      cmd_bytes_reg       <= rdc_bytes;
      cmd_bytes_n_reg     <= ~rdc_bytes;
      cmd_bytes_t_reg     <= rdc_bytes;
      cmd_desc_reg        <= rdc_desc;
      cmd_desc_n_reg      <= !rdc_desc;
      cmd_desc_t_reg      <= rdc_desc;
      cmd_bank_reg        <= rdc_bank;
      cmd_bank_n_reg      <= !rdc_bank;
      cmd_bank_t_reg      <= rdc_bank;
      cmd_word_reg        <= rdc_word;
      cmd_word_n_reg      <= ~rdc_word;
      cmd_word_t_reg      <= rdc_word;
      cmd_le_reg          <= rdc_le;
      cmd_le_n_reg        <= !rdc_le;
      cmd_le_t_reg        <= rdc_le;
      cmd_tag_reg         <= rdc_tag;
      cmd_tag_n_reg       <= ~rdc_tag;
      cmd_tag_t_reg       <= rdc_tag;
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

  // address channel
  assign ar_valid_next = issue || (ar_valid && !m_axi_arready);

  always @(posedge clk) begin
    if (issue) begin
      ar_addr_reg    <= cmd_addr_vote;
      ar_addr_n_reg  <= ~cmd_addr_vote;
      ar_addr_t_reg  <= cmd_addr_vote;
      ar_len_reg     <= len_beats[3:0] - 4'd1;
      ar_len_n_reg   <= ~(len_beats[3:0] - 4'd1);
      ar_len_t_reg   <= len_beats[3:0] - 4'd1;
      ar_first_reg   <= cmd_first;
      ar_first_n_reg <= !cmd_first;
      ar_first_t_reg <= cmd_first;
      ar_tag_reg     <= cmd_tag_vote;
      ar_tag_n_reg   <= ~cmd_tag_vote;
      ar_tag_t_reg   <= cmd_tag_vote;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_count_reg   <= {OUT_W{1'b0}};
      out_count_n_reg <= ~({OUT_W{1'b0}});
      out_count_t_reg <= {OUT_W{1'b0}};
    end else if (issue && !(r_fire && m_axi_rlast)) begin
      out_count_reg   <= out_count_vote + 1'b1;
      out_count_n_reg <= ~(out_count_vote + 1'b1);
      out_count_t_reg <= out_count_vote + 1'b1;
    end else if (!issue && r_fire && m_axi_rlast) begin
      out_count_reg   <= out_count_vote - 1'b1;
      out_count_n_reg <= ~(out_count_vote - 1'b1);
      out_count_t_reg <= out_count_vote - 1'b1;
    end
  end

  assign m_axi_araddr  = ar_addr_vote;
  assign m_axi_arlen   = {4'h0, ar_len_vote};
  assign m_axi_arvalid = rst_n && ar_valid;
  assign rd_ar_fire    = m_axi_arvalid && m_axi_arready && ar_first;
  assign rd_ar_tag     = ar_tag_vote;

  // commands in flight, context from the first burst, burst count at the end, each entry queued three times
  rpk_fifo #(
      .WIDTH(3 * CTX_W),
      .DEPTH(CTX_DEPTH),
      .VOTE (1)
  ) u_ctx_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .zeroize     (1'b0),
      .zeroize_busy(unused_ctx_zeroize_busy),
      .s_valid     (ctx_push),
      .s_ready     (ctx_s_ready),
      .s_data      ({~ctx_s_data, ctx_s_data, ctx_s_data}),
      .m_valid     (ctx_m_valid),
      .m_ready     (token_push),
      .m_data      (ctx_m_entry),
      .count       (unused_ctx_count),
      .fault       (ctx_fault)
  );

  rpk_fifo #(
      .WIDTH(3 * END_W),
      .DEPTH(CTX_DEPTH),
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
      .m_ready     (token_push),
      .m_data      (end_m_entry),
      .count       (unused_end_count),
      .fault       (end_fault)
  );

  assign ctx_n = ctx_m_entry[3*CTX_W-1:2*CTX_W];
  assign ctx_t = ctx_m_entry[2*CTX_W-1:CTX_W];
  assign ctx_m_data = (ctx_m_entry[CTX_W-1:0] & ~ctx_n) | (ctx_m_entry[CTX_W-1:0] & ctx_t) | (~ctx_n & ctx_t);
  assign end_n = end_m_entry[3*END_W-1:2*END_W];
  assign end_t = end_m_entry[2*END_W-1:END_W];
  assign end_m_data = (end_m_entry[END_W-1:0] & ~end_n) | (end_m_entry[END_W-1:0] & end_t) | (~end_n & end_t);

  assign end_bursts = end_m_data[END_W-1:2];
  assign end_code = end_m_data[1:0];

  // read data; a command closes with a token once its issued bursts are in
  assign token_due = end_m_valid && (done_bursts_vote == end_bursts);
  assign token_push = token_due && beat_s_ready;
  assign r_ready = ctx_m_valid && !token_due && beat_s_ready;
  assign m_axi_rready = rst_n && r_ready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign unused_rresp_low = m_axi_rresp[0];
  assign beat_push = token_push || r_fire;

  // read data that arrives after a flush is dropped, so only zeros are kept
  assign beat_data = drop ? {`RPK_AXI_DW{1'b0}} : m_axi_rdata;
  assign meta_s_data = {token_push, end_code, m_axi_rresp[1], drop, first_beat, ctx_m_data};
  assign beat_s_data = {meta_s_data, beat_data};

  assign first_beat_next = token_push || (first_beat && !r_fire);

  always @(posedge clk) begin
    if (!rst_n) begin
      done_bursts_reg   <= {BURSTS_W{1'b0}};
      done_bursts_n_reg <= ~({BURSTS_W{1'b0}});
      done_bursts_t_reg <= {BURSTS_W{1'b0}};
    end else if (token_push) begin
      done_bursts_reg   <= {BURSTS_W{1'b0}};
      done_bursts_n_reg <= ~({BURSTS_W{1'b0}});
      done_bursts_t_reg <= {BURSTS_W{1'b0}};
    end else if (r_fire && m_axi_rlast) begin
      done_bursts_reg   <= done_bursts_vote + 1'b1;
      done_bursts_n_reg <= ~(done_bursts_vote + 1'b1);
      done_bursts_t_reg <= done_bursts_vote + 1'b1;
    end
  end

  // the data words stay in the low bits, where zeroize clears them
  rpk_fifo #(
      .WIDTH (BEAT_ENTRY_W),
      .DEPTH (BEAT_DEPTH),
      .ZERO_W(`RPK_AXI_DW),
      .VOTE  (1)
  ) u_beat_fifo (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (1'b0),
      .zeroize     (zeroize),
      .zeroize_busy(unused_beat_zeroize_busy),
      .s_valid     (beat_push),
      .s_ready     (beat_s_ready),
      .s_data      ({~meta_s_data, meta_s_data, beat_s_data}),
      .m_valid     (beat_m_valid),
      .m_ready     (beat_pop),
      .m_data      (beat_m_entry),
      .count       (unused_beat_count),
      .fault       (beat_fault)
  );

  assign meta_n = beat_m_entry[BEAT_ENTRY_W-1-:META_W];
  assign meta_t = beat_m_entry[BEAT_W+META_W-1-:META_W];
  assign meta = beat_m_entry[BEAT_W-1-:META_W];
  assign meta_vote = (meta & ~meta_n) | (meta & meta_t) | (~meta_n & meta_t);
  assign beat_m_data = {meta_vote, beat_m_entry[`RPK_AXI_DW-1:0]};

  assign entries_bad = (ctx_m_valid && ((ctx_m_entry[CTX_W-1:0] != ~ctx_n) || (ctx_m_entry[CTX_W-1:0] != ctx_t))) ||
      (end_m_valid && ((end_m_entry[END_W-1:0] != ~end_n) || (end_m_entry[END_W-1:0] != end_t))) ||
      (beat_m_valid && ((meta != ~meta_n) || (meta != meta_t)));

  assign {bf_token, bf_code, bf_err, bf_flushed, bf_first, bf_desc, bf_le, bf_bank, bf_word,
          bf_bytes, bf_tag, bf_data} = beat_m_data;
  assign bf_words = bf_bytes[12:3] + {{(WORDS_W - 1) {1'b0}}, |bf_bytes[2:0]};

  // packer, two words per beat into the operand memory
  assign cs_pad = cs_le_vote ? 3'd0 : 3'd0 - cs_rem_vote;

  rpk_dma_pack u_pack (
      .beat   (pk_data_reg),
      .carry  (pk_carry_reg),
      .pad    (cs_pad),
      .le     (cs_le_vote),
      .word_lo(packed_lo),
      .word_hi(packed_hi)
  );

  always @(*) begin
    case (cs_rem_vote)
      3'd1:    top_mask = 64'h0000_0000_0000_00ff;
      3'd2:    top_mask = 64'h0000_0000_0000_ffff;
      3'd3:    top_mask = 64'h0000_0000_00ff_ffff;
      3'd4:    top_mask = 64'h0000_0000_ffff_ffff;
      3'd5:    top_mask = 64'h0000_00ff_ffff_ffff;
      3'd6:    top_mask = 64'h0000_ffff_ffff_ffff;
      3'd7:    top_mask = 64'h00ff_ffff_ffff_ffff;
      default: top_mask = 64'hffff_ffff_ffff_ffff;
    endcase
  end

  assign packed_word = pk_phase ? packed_hi : packed_lo;
  assign pk_field = pk_valid && !pk_token && !pk_desc;
  assign pk_word_in = cs_index_vote < cs_words_vote;
  // a flush stops operand memory writes at once, so zeroization is not undone
  assign pk_write = pk_field && pk_word_in && !pk_flushed_vote && !drop;
  assign pk_zero = cs_err_vote || pk_err_vote;
  assign pk_step = pk_field && (!pk_write || fill_gnt);
  assign pk_done = (pk_valid && (pk_token || pk_desc)) || (pk_step && pk_phase);
  assign beat_pop = beat_m_valid && (!pk_valid || pk_done);

  // a little-endian field's top word may hold padding from the beat
  assign fill_req = pk_write;
  assign fill_bank = cs_bank_vote;
  assign fill_addr = cs_addr_vote;
  assign fill_data = pk_zero ? {`RPK_WORD_W{1'b0}} :
                     (cs_le_vote && (cs_index_vote == cs_words_vote - 1'b1)) ? (packed_word & top_mask) :
                     packed_word;

  assign pk_valid_next = beat_pop || (pk_valid && !pk_done);
  assign pk_phase_next = pk_phase ^ pk_step;

  always @(posedge clk) begin
    if (beat_pop) begin
      pk_token_reg     <= bf_token;
      pk_token_n_reg   <= !bf_token;
      pk_token_t_reg   <= bf_token;
      pk_code_reg      <= bf_code;
      pk_code_n_reg    <= ~bf_code;
      pk_code_t_reg    <= bf_code;
      pk_err_reg       <= bf_err;
      pk_err_n_reg     <= !bf_err;
      pk_err_t_reg     <= bf_err;
      pk_flushed_reg   <= bf_flushed;
      pk_flushed_n_reg <= !bf_flushed;
      pk_flushed_t_reg <= bf_flushed;
      pk_desc_reg      <= bf_desc;
      pk_desc_n_reg    <= !bf_desc;
      pk_desc_t_reg    <= bf_desc;
      pk_tag_reg       <= bf_tag;
      pk_tag_n_reg     <= ~bf_tag;
      pk_tag_t_reg     <= bf_tag;
    end
  end

  always @(posedge clk) begin
    if (zeroize) begin
      pk_data_reg <= {`RPK_AXI_DW{1'b0}};
    end else if (beat_pop) begin
      pk_data_reg <= bf_data;
    end
  end

  // control state, the response and descriptor valid bits included
  assign rdr_valid_next = pk_valid && pk_token;
  assign rdd_valid_next = pk_valid && !pk_token && pk_desc && !pk_flushed_vote;
  assign ctl = {
    cmd_valid_reg,
    ar_valid_reg,
    first_beat_reg,
    pk_valid_reg,
    pk_phase_reg,
    rdr_valid_reg,
    rdd_valid_reg
  };
  assign ctl_next = {
    cmd_valid_next,
    ar_valid_next,
    first_beat_next,
    pk_valid_next,
    pk_phase_next,
    rdr_valid_next,
    rdd_valid_next
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      {cmd_valid_reg, ar_valid_reg, first_beat_reg, pk_valid_reg, pk_phase_reg, rdr_valid_reg, rdd_valid_reg} <=
          CTL_RESET;
      ctl_n_reg <= ~CTL_RESET;
      ctl_t_reg <= CTL_RESET;
      fault_state_reg <= 1'b0;
    end else begin
      {cmd_valid_reg, ar_valid_reg, first_beat_reg, pk_valid_reg, pk_phase_reg, rdr_valid_reg, rdd_valid_reg} <=
          ctl_next;
      ctl_n_reg <= ~ctl_next;
      ctl_t_reg <= ctl_next;
      fault_state_reg <= (ctl != ~ctl_n_reg) || (ctl != ctl_t_reg) || marks_bad;
    end
  end

  // marks are compared while their command, burst or beat is held
  assign marks_bad = (cmd_valid && ((cmd_first_reg == cmd_first_n_reg) || (cmd_first_reg != cmd_first_t_reg))) ||
      (ar_valid && ((ar_first_reg == ar_first_n_reg) || (ar_first_reg != ar_first_t_reg))) ||
      (pk_valid && ((pk_token_reg == pk_token_n_reg) || (pk_token_reg != pk_token_t_reg) ||
                    (pk_desc_reg == pk_desc_n_reg) || (pk_desc_reg != pk_desc_t_reg) ||
                    (pk_err_reg == pk_err_n_reg) || (pk_err_reg != pk_err_t_reg) ||
                    (pk_flushed_reg == pk_flushed_n_reg) || (pk_flushed_reg != pk_flushed_t_reg))) ||
      (cs_err_reg == cs_err_n_reg) || (cs_err_reg != cs_err_t_reg) ||
      (cs_flushed_reg == cs_flushed_n_reg) || (cs_flushed_reg != cs_flushed_t_reg);

  assign fault_state = fault_state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_counter_reg <= 1'b0;
    end else begin
      fault_counter_reg <= (out_count_reg != ~out_count_n_reg) || (out_count_reg != out_count_t_reg) ||
          (done_bursts_reg != ~done_bursts_n_reg) || (done_bursts_reg != done_bursts_t_reg) ||
          (cmd_valid && ((cmd_beats_reg != ~cmd_beats_n_reg) || (cmd_beats_reg != cmd_beats_t_reg) ||
                         (cmd_bursts_reg != ~cmd_bursts_n_reg) || (cmd_bursts_reg != cmd_bursts_t_reg) ||
                         (cmd_bursts_up_reg != ~cmd_bursts_up_n_reg) ||
                         (cmd_bursts_up_reg != cmd_bursts_up_t_reg) ||
                         (cmd_edge_reg != ~cmd_edge_n_reg) || (cmd_edge_reg != cmd_edge_t_reg))) ||
          ctx_fault || end_fault || beat_fault || entries_bad || names_bad || fields_bad;
    end
  end

  assign names_bad =
      (cmd_valid && ((cmd_ring_reg != ~cmd_ring_n_reg) || (cmd_ring_reg != cmd_ring_t_reg) ||
                     (cmd_base_reg != ~cmd_base_n_reg) || (cmd_base_reg != cmd_base_t_reg) ||
                     (cmd_limit_reg != ~cmd_limit_n_reg) || (cmd_limit_reg != cmd_limit_t_reg) ||
                     (cmd_addr_reg != ~cmd_addr_n_reg) || (cmd_addr_reg != cmd_addr_t_reg) ||
                     (cmd_pages_reg != ~cmd_pages_n_reg) || (cmd_pages_reg != cmd_pages_t_reg) ||
                     (cmd_page_up_reg != ~cmd_page_up_n_reg) || (cmd_page_up_reg != cmd_page_up_t_reg) ||
                     (cmd_tag_reg != ~cmd_tag_n_reg) || (cmd_tag_reg != cmd_tag_t_reg))) ||
      (ar_valid && ((ar_addr_reg != ~ar_addr_n_reg) || (ar_addr_reg != ar_addr_t_reg) ||
                    (ar_len_reg != ~ar_len_n_reg) || (ar_len_reg != ar_len_t_reg) ||
                    (ar_tag_reg != ~ar_tag_n_reg) || (ar_tag_reg != ar_tag_t_reg))) ||
      (pk_valid && ((pk_code_reg != ~pk_code_n_reg) || (pk_code_reg != pk_code_t_reg) ||
                    (pk_tag_reg != ~pk_tag_n_reg) || (pk_tag_reg != pk_tag_t_reg))) ||
      (rdr_valid_vote && ((rdr_err_reg != ~rdr_err_n_reg) || (rdr_err_reg != rdr_err_t_reg) ||
                          (rdr_tag_reg != ~rdr_tag_n_reg) || (rdr_tag_reg != rdr_tag_t_reg)));

  assign fault_counter = fault_counter_reg;

  // per-command packer state
  always @(posedge clk) begin
    if (!rst_n) begin
      cs_err_reg       <= 1'b0;
      cs_err_n_reg     <= 1'b1;
      cs_err_t_reg     <= 1'b0;
      cs_flushed_reg   <= 1'b0;
      cs_flushed_n_reg <= 1'b1;
      cs_flushed_t_reg <= 1'b0;
    end else if ((beat_pop && bf_first) || (pk_valid && pk_token)) begin
      cs_err_reg       <= 1'b0;
      cs_err_n_reg     <= 1'b1;
      cs_err_t_reg     <= 1'b0;
      cs_flushed_reg   <= 1'b0;
      cs_flushed_n_reg <= 1'b1;
      cs_flushed_t_reg <= 1'b0;
    end else if (pk_done) begin
      cs_err_reg       <= cs_err_vote || pk_err_vote;
      cs_err_n_reg     <= !(cs_err_vote || pk_err_vote);
      cs_err_t_reg     <= cs_err_vote || pk_err_vote;
      cs_flushed_reg   <= cs_flushed_vote || pk_flushed_vote;
      cs_flushed_n_reg <= !(cs_flushed_vote || pk_flushed_vote);
      cs_flushed_t_reg <= cs_flushed_vote || pk_flushed_vote;
    end
  end

  always @(posedge clk) begin
    if (zeroize) begin
      pk_carry_reg <= {(`RPK_WORD_W - 8) {1'b0}};
    end else if (beat_pop && !bf_token) begin
      pk_carry_reg <= bf_first ? {(`RPK_WORD_W - 8) {1'b0}} : pk_data_reg[`RPK_AXI_DW-1:`RPK_WORD_W+8];
    end
  end

  assign first_addr = bf_le ? bf_word : bf_word + bf_words[`RPK_OPM_AW-1:0] - 1'b1;
  assign next_index = cs_index_vote + 1'b1;
  assign next_addr  = cs_le_vote ? cs_addr_vote + 1'b1 : cs_addr_vote - 1'b1;

  always @(posedge clk) begin
    if (beat_pop && bf_first) begin
      cs_le_reg      <= bf_le;
      cs_le_n_reg    <= !bf_le;
      cs_le_t_reg    <= bf_le;
      cs_bank_reg    <= bf_bank;
      cs_bank_n_reg  <= !bf_bank;
      cs_bank_t_reg  <= bf_bank;
      cs_rem_reg     <= bf_bytes[2:0];
      cs_rem_n_reg   <= ~bf_bytes[2:0];
      cs_rem_t_reg   <= bf_bytes[2:0];
      cs_words_reg   <= bf_words;
      cs_words_n_reg <= ~bf_words;
      cs_words_t_reg <= bf_words;
      cs_index_reg   <= {WORDS_W{1'b0}};
      cs_index_n_reg <= {WORDS_W{1'b1}};
      cs_index_t_reg <= {WORDS_W{1'b0}};
      cs_addr_reg    <= first_addr;
      cs_addr_n_reg  <= ~first_addr;
      cs_addr_t_reg  <= first_addr;
    end else if (pk_step) begin
      cs_index_reg   <= next_index;
      cs_index_n_reg <= ~next_index;
      cs_index_t_reg <= next_index;
      cs_addr_reg    <= next_addr;
      cs_addr_n_reg  <= ~next_addr;
      cs_addr_t_reg  <= next_addr;
    end
  end

  // the field state is loaded by every command's first beat, so it is compared while a beat is packed
  assign fields_bad =
      (cmd_valid && ((cmd_bytes_reg != ~cmd_bytes_n_reg) || (cmd_bytes_reg != cmd_bytes_t_reg) ||
                     (cmd_desc_reg == cmd_desc_n_reg) || (cmd_desc_reg != cmd_desc_t_reg) ||
                     (cmd_bank_reg == cmd_bank_n_reg) || (cmd_bank_reg != cmd_bank_t_reg) ||
                     (cmd_word_reg != ~cmd_word_n_reg) || (cmd_word_reg != cmd_word_t_reg) ||
                     (cmd_le_reg == cmd_le_n_reg) || (cmd_le_reg != cmd_le_t_reg))) ||
      (pk_valid && ((cs_le_reg == cs_le_n_reg) || (cs_le_reg != cs_le_t_reg) ||
                    (cs_bank_reg == cs_bank_n_reg) || (cs_bank_reg != cs_bank_t_reg) ||
                    (cs_rem_reg != ~cs_rem_n_reg) || (cs_rem_reg != cs_rem_t_reg) ||
                    (cs_words_reg != ~cs_words_n_reg) || (cs_words_reg != cs_words_t_reg) ||
                    (cs_index_reg != ~cs_index_n_reg) || (cs_index_reg != cs_index_t_reg) ||
                    (cs_addr_reg != ~cs_addr_n_reg) || (cs_addr_reg != cs_addr_t_reg)));

  // responses and descriptor beats
  assign rdr_err_next = (pk_code_vote != `RPK_DERR_OK) ? pk_code_vote :
                        (cs_err_vote || cs_flushed_vote) ? `RPK_DERR_BUS : `RPK_DERR_OK;

  always @(posedge clk) begin
    if (pk_valid && pk_token) begin
      rdr_tag_reg   <= pk_tag_vote;
      rdr_tag_n_reg <= ~pk_tag_vote;
      rdr_tag_t_reg <= pk_tag_vote;
      rdr_err_reg   <= rdr_err_next;
      rdr_err_n_reg <= ~rdr_err_next;
      rdr_err_t_reg <= rdr_err_next;
    end
    if (zeroize) begin
      rdd_data_reg <= {`RPK_AXI_DW{1'b0}};
    end else if (pk_valid && pk_desc) begin
      rdd_data_reg <= pk_zero ? {`RPK_AXI_DW{1'b0}} : pk_data_reg;
    end
  end

  assign rdr_valid = rdr_valid_vote;
  assign rdr_err = rdr_err_vote;
  assign rdr_tag = rdr_tag_vote;
  assign rdd_valid = rdd_valid_vote;
  assign rdd_data = rdd_data_reg;

  assign idle = !cmd_valid && !ar_valid && (out_count_vote == {OUT_W{1'b0}}) &&
                !ctx_m_valid && !end_m_valid && !beat_m_valid && !pk_valid;

endmodule
