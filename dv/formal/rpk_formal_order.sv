`include "rpk_defs.vh"

module rpk_formal_order (
    input logic clk,
    input logic rst_n,
    input logic [`RPK_RINGS-1:0] ring_abort,
    input logic engine_abort,
    input logic alarm,
    input logic alarm_zeroize,
    input logic claim,
    input logic claim_sweep,
    input logic [`RPK_RING_W-1:0] claim_ring,
    input logic [`RPK_SEQ_W-1:0] claim_seq,
    input logic [`RPK_AXI_AW-1:0] claim_addr,
    input logic load,
    input logic [`RPK_ERR_W-1:0] load_err,
    input logic [`RPK_OP_W-1:0] load_opcode,
    input logic [`RPK_CLASS_W-1:0] load_class,
    input logic [7:0] load_flags,
    input logic [`RPK_SLOT_W-1:0] load_slot,
    input logic [`RPK_TAG_W-1:0] load_tag,
    input logic [`RPK_AXI_AW-1:0] load_keyptr,
    input logic [`RPK_AXI_AW-1:0] load_src0,
    input logic [`RPK_AXI_AW-1:0] load_src1,
    input logic [`RPK_AXI_AW-1:0] load_src2,
    input logic [`RPK_AXI_AW-1:0] load_dst,
    input logic dma_idle,
    input logic rd_ar_fire,
    input logic [`RPK_SLOT_W-1:0] rd_ar_tag,
    input logic rdc_ready,
    input logic rdr_valid,
    input logic [1:0] rdr_err,
    input logic [`RPK_SLOT_W-1:0] rdr_tag,
    input logic wrc_ready,
    input logic wrr_valid,
    input logic [1:0] wrr_err,
    input logic [`RPK_SLOT_W-1:0] wrr_tag,
    input logic wrr_flush,
    input logic val_done,
    input logic [`RPK_ERR_W-1:0] val_err,
    input logic val_poison,
    input logic exp_done,
    input logic [`RPK_GATE_W-1:0] exp_gate,
    input logic [`RPK_GATE_W-1:0] exp_gate_n,
    input logic ecc_done,
    input logic [`RPK_GATE_W-1:0] ecc_gate,
    input logic [`RPK_GATE_W-1:0] ecc_gate_n,
    input logic [`RPK_ERR_W-1:0] ecc_err,
    input logic [`RPK_SLOTS*32-1:0] slot_status,
    input logic key_err,
    input logic ent_reserved,
    input logic ent_stall,
    input logic ent_fail,
    input logic zeroize_busy,
    input logic scrub_done,
    input logic rec_wrc_ready
);

  logic engine_abort_done;
  logic abort_clear;
  logic [`RPK_RINGS-1:0] ring_busy;
  logic fault_state;
  logic slot_free;
  logic slot_id;
  logic probe_block;
  logic dma_flush;
  logic rdc_valid;
  logic [`RPK_RING_W-1:0] rdc_ring;
  logic [`RPK_AXI_AW-1:0] rdc_addr;
  logic [`RPK_BYTES_W-1:0] rdc_bytes;
  logic rdc_bank;
  logic [`RPK_OPM_AW-1:0] rdc_word;
  logic rdc_le;
  logic [`RPK_SLOT_W-1:0] rdc_tag;
  logic wrc_valid;
  logic [`RPK_RING_W-1:0] wrc_ring;
  logic [`RPK_AXI_AW-1:0] wrc_addr;
  logic [`RPK_BYTES_W-1:0] wrc_bytes;
  logic wrc_bank;
  logic [`RPK_OPM_AW-1:0] wrc_word;
  logic wrc_le;
  logic [`RPK_GATE_W-1:0] wrc_gate;
  logic [`RPK_GATE_W-1:0] wrc_gate_n;
  logic wrc_keep;
  logic [`RPK_SLOT_W-1:0] wrc_tag;
  logic rec_valid;
  logic rec_slot;
  logic [`RPK_RING_W-1:0] rec_ring;
  logic [`RPK_SEQ_W-1:0] rec_seq;
  logic [`RPK_TAG_W-1:0] rec_tag;
  logic [`RPK_ERR_W-1:0] rec_code;
  logic [`RPK_AXI_AW-1:0] rec_addr;
  logic rec_irq;
  logic [`RPK_GRANT_W-1:0] grant;
  logic active_bank;
  logic [`RPK_OP_W-1:0] job_opcode;
  logic [`RPK_CLASS_W-1:0] job_class;
  logic val_start;
  logic exp_start;
  logic ecc_start;
  logic [`RPK_SLOT_W-1:0] key_slot;
  logic key_inline;
  logic [7:0] key_type;
  logic [`RPK_CLASS_W-1:0] key_class;
  logic [15:0] key_gen;
  logic key_end;
  logic pair_commit;
  logic pair_drop;
  logic ent_reserve;
  logic [5:0] ent_reserve_words;
  logic ent_cancel;
  logic scrub_req;
  logic scrub_bank;
  logic [`RPK_OPM_AW-1:0] scrub_last;
  logic rec_ready;
  logic rec_ack;
  logic rec_ack_slot;
  logic rec_wrc_valid;
  logic [`RPK_RING_W-1:0] rec_wrc_ring;
  logic [`RPK_AXI_AW-1:0] rec_wrc_addr;
  logic [12:0] rec_wrc_bytes;
  logic [`RPK_AXI_DW-1:0] rec_wrc_record;
  logic [`RPK_SLOT_W-1:0] rec_wrc_tag;
  logic cpl_valid;
  logic [`RPK_RING_W-1:0] cpl_ring;
  logic [`RPK_ERR_W-1:0] cpl_code;
  logic cpl_irq_done;
  logic cpl_irq_error;
  logic cpl_busy;
  logic cpl_fault_state;

  rpk_job_ctrl u_job (
      .clk              (clk),
      .rst_n            (rst_n),
      .ring_abort       (ring_abort),
      .engine_abort     (engine_abort),
      .engine_abort_done(engine_abort_done),
      .abort_clear      (abort_clear),
      .ring_busy        (ring_busy),
      .alarm            (alarm),
      .alarm_zeroize    (alarm_zeroize),
      .fault_state      (fault_state),
      .slot_free        (slot_free),
      .slot_id          (slot_id),
      .claim            (claim),
      .claim_sweep      (claim_sweep),
      .claim_ring       (claim_ring),
      .claim_seq        (claim_seq),
      .claim_addr       (claim_addr),
      .probe_block      (probe_block),
      .load             (load),
      .load_err         (load_err),
      .load_opcode      (load_opcode),
      .load_class       (load_class),
      .load_flags       (load_flags),
      .load_slot        (load_slot),
      .load_tag         (load_tag),
      .load_keyptr      (load_keyptr),
      .load_src0        (load_src0),
      .load_src1        (load_src1),
      .load_src2        (load_src2),
      .load_dst         (load_dst),
      .dma_flush        (dma_flush),
      .dma_idle         (dma_idle),
      .rd_ar_fire       (rd_ar_fire),
      .rd_ar_tag        (rd_ar_tag),
      .rdc_valid        (rdc_valid),
      .rdc_ready        (rdc_ready),
      .rdc_ring         (rdc_ring),
      .rdc_addr         (rdc_addr),
      .rdc_bytes        (rdc_bytes),
      .rdc_bank         (rdc_bank),
      .rdc_word         (rdc_word),
      .rdc_le           (rdc_le),
      .rdc_tag          (rdc_tag),
      .rdr_valid        (rdr_valid),
      .rdr_err          (rdr_err),
      .rdr_tag          (rdr_tag),
      .wrc_valid        (wrc_valid),
      .wrc_ready        (wrc_ready),
      .wrc_ring         (wrc_ring),
      .wrc_addr         (wrc_addr),
      .wrc_bytes        (wrc_bytes),
      .wrc_bank         (wrc_bank),
      .wrc_word         (wrc_word),
      .wrc_le           (wrc_le),
      .wrc_gate         (wrc_gate),
      .wrc_gate_n       (wrc_gate_n),
      .wrc_keep         (wrc_keep),
      .wrc_tag          (wrc_tag),
      .wrr_valid        (wrr_valid),
      .wrr_err          (wrr_err),
      .wrr_tag          (wrr_tag),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_slot         (rec_slot),
      .rec_ring         (rec_ring),
      .rec_seq          (rec_seq),
      .rec_tag          (rec_tag),
      .rec_code         (rec_code),
      .rec_addr         (rec_addr),
      .rec_irq          (rec_irq),
      .rec_ack          (rec_ack),
      .rec_ack_slot     (rec_ack_slot),
      .cpl_busy         (cpl_busy),
      .grant            (grant),
      .active_bank      (active_bank),
      .job_opcode       (job_opcode),
      .job_class        (job_class),
      .val_start        (val_start),
      .val_done         (val_done),
      .val_err          (val_err),
      .val_poison       (val_poison),
      .exp_start        (exp_start),
      .exp_done         (exp_done),
      .exp_gate         (exp_gate),
      .exp_gate_n       (exp_gate_n),
      .ecc_start        (ecc_start),
      .ecc_done         (ecc_done),
      .ecc_gate         (ecc_gate),
      .ecc_gate_n       (ecc_gate_n),
      .ecc_err          (ecc_err),
      .slot_status      (slot_status),
      .key_slot         (key_slot),
      .key_inline       (key_inline),
      .key_type         (key_type),
      .key_class        (key_class),
      .key_gen          (key_gen),
      .key_end          (key_end),
      .pair_commit      (pair_commit),
      .pair_drop        (pair_drop),
      .key_err          (key_err),
      .ent_reserve      (ent_reserve),
      .ent_reserve_words(ent_reserve_words),
      .ent_cancel       (ent_cancel),
      .ent_reserved     (ent_reserved),
      .ent_stall        (ent_stall),
      .ent_fail         (ent_fail),
      .zeroize_busy     (zeroize_busy),
      .scrub_req        (scrub_req),
      .scrub_bank       (scrub_bank),
      .scrub_last       (scrub_last),
      .scrub_done       (scrub_done)
  );

  logic                   init_reg = 1'b1;

  // shadow of each job slot, from claim to its record
  logic                   live_reg        [0:1];
  logic [`RPK_RING_W-1:0] ring_reg        [0:1];
  logic [ `RPK_SEQ_W-1:0] seq_reg         [0:1];
  logic                   first_reg;

  // shadow of each record write, from its acceptance to its response
  logic                   out_reg         [0:1];
  logic [`RPK_RING_W-1:0] out_ring_reg    [0:1];
  logic                   out_first_reg;
  logic                   ack_reg;
  logic [`RPK_RING_W-1:0] ack_ring_reg;

  logic                   rec_take;
  logic                   rec_resp;
  logic                   resp_slot;

  rpk_cpl u_cpl (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort_clear  (abort_clear),
      .engine_abort (engine_abort),
      .alarm        (alarm),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_slot     (rec_slot),
      .rec_ring     (rec_ring),
      .rec_seq      (rec_seq),
      .rec_tag      (rec_tag),
      .rec_code     (rec_code),
      .rec_addr     (rec_addr),
      .rec_irq      (rec_irq),
      .rec_ack      (rec_ack),
      .rec_ack_slot (rec_ack_slot),
      .wrc_valid    (rec_wrc_valid),
      .wrc_ready    (rec_wrc_ready),
      .wrc_ring     (rec_wrc_ring),
      .wrc_addr     (rec_wrc_addr),
      .wrc_bytes    (rec_wrc_bytes),
      .wrc_record   (rec_wrc_record),
      .wrc_tag      (rec_wrc_tag),
      .wrr_valid    (wrr_valid),
      .wrr_err      (wrr_err),
      .wrr_tag      (wrr_tag),
      .wrr_flush    (wrr_flush),
      .cpl_valid    (cpl_valid),
      .cpl_ring     (cpl_ring),
      .cpl_code     (cpl_code),
      .cpl_irq_done (cpl_irq_done),
      .cpl_irq_error(cpl_irq_error),
      .busy         (cpl_busy),
      .fault_state  (cpl_fault_state)
  );

  assign rec_take  = rec_valid && rec_ready;
  assign rec_resp  = wrr_valid && wrr_tag[2];
  assign resp_slot = wrr_tag[1];

  // environment
  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (init_reg) begin
      assume (!rst_n);
    end
    if (claim) begin
      assume (slot_free);
    end
    if (rec_resp) begin
      assume (out_reg[resp_slot] && (!out_reg[!resp_slot] || (out_first_reg == resp_slot)));
    end
  end

  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      live_reg[0] <= 1'b0;
      live_reg[1] <= 1'b0;
      first_reg   <= 1'b0;
    end else begin
      if (rec_take) begin
        live_reg[rec_slot] <= 1'b0;
        first_reg          <= !rec_slot;
      end
      if (claim) begin
        live_reg[slot_id] <= 1'b1;
        ring_reg[slot_id] <= claim_ring;
        seq_reg[slot_id]  <= claim_seq;
        if (!live_reg[!slot_id] || (rec_take && (rec_slot == !slot_id))) begin
          first_reg <= slot_id;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ack_reg <= 1'b0;
    end else begin
      ack_reg <= rec_resp && (!wrr_flush || !engine_abort || alarm);
    end
  end

  always @(posedge clk) begin
    ack_ring_reg <= out_ring_reg[resp_slot];
  end

  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      out_reg[0]    <= 1'b0;
      out_reg[1]    <= 1'b0;
      out_first_reg <= 1'b0;
    end else begin
      if (rec_resp) begin
        out_reg[resp_slot] <= 1'b0;
        out_first_reg      <= !resp_slot;
      end
      if (rec_take) begin
        out_reg[rec_slot]      <= 1'b1;
        out_ring_reg[rec_slot] <= rec_ring;
        if (!out_reg[!rec_slot] || (rec_resp && (resp_slot == !rec_slot))) begin
          out_first_reg <= rec_slot;
        end
      end
    end
  end

  // a claim never lands on a job whose record is still to be written
  always @(posedge clk) begin
    if (rst_n && claim) begin
      assert (!live_reg[slot_id]);
    end
  end

  // records leave in claim order, once each, with the claimed ring and sequence
  always @(posedge clk) begin
    if (rst_n && !abort_clear && rec_take) begin
      assert (live_reg[rec_slot] && (rec_seq == seq_reg[rec_slot]) &&
              (rec_ring == ring_reg[rec_slot]) && (!live_reg[!rec_slot] || (first_reg == rec_slot)));
    end
  end

  // every record response counts one completion of its ring, and nothing else does, except a
  // record that the engine abort's flush stopped outside the alarm, which was not written and
  // counts nothing
  always @(posedge clk) begin
    if (rst_n) begin
      assert (cpl_valid == ack_reg);
    end
    if (rst_n && cpl_valid) begin
      assert (cpl_ring == ack_ring_reg);
    end
  end

  // the engine abort's clear waits until every record taken is answered and counted, so the
  // fetch points that reload from TAIL with it see the final count
  always @(posedge clk) begin
    if (rst_n && abort_clear) begin
      assert (!out_reg[0] && !out_reg[1] && !ack_reg && !rec_resp);
    end
  end

  // the completion writer's marks keep their complements
  always @(posedge clk) begin
    if (rst_n) begin
      assert (!cpl_fault_state);
    end
  end

endmodule
