`include "rpk_defs.vh"

module rpk_job_ctrl (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `RPK_RINGS-1:0] ring_abort,
    input  wire                     engine_abort,
    output wire                     engine_abort_done,
    output wire                     abort_clear,
    output wire [   `RPK_RINGS-1:0] ring_busy,
    input  wire                     alarm,
    input  wire                     alarm_zeroize,
    output wire                     fault_state,
    output wire                     fault_gate,
    output wire                     fault_counter,
    output wire                     fault_span,
    // job slots
    output wire                     slot_free,
    output wire                     slot_id,
    input  wire                     claim,
    input  wire                     claim_sweep,
    input  wire [  `RPK_RING_W-1:0] claim_ring,
    input  wire [   `RPK_SEQ_W-1:0] claim_seq,
    input  wire [  `RPK_AXI_AW-1:0] claim_addr,
    output wire                     probe_block,
    input  wire                     load,
    input  wire [   `RPK_ERR_W-1:0] load_err,
    input  wire [    `RPK_OP_W-1:0] load_opcode,
    input  wire [ `RPK_CLASS_W-1:0] load_class,
    input  wire [              7:0] load_flags,
    input  wire [  `RPK_SLOT_W-1:0] load_slot,
    input  wire [   `RPK_TAG_W-1:0] load_tag,
    input  wire [  `RPK_AXI_AW-1:0] load_keyptr,
    input  wire [  `RPK_AXI_AW-1:0] load_src0,
    input  wire [  `RPK_AXI_AW-1:0] load_src1,
    input  wire [  `RPK_AXI_AW-1:0] load_src2,
    input  wire [  `RPK_AXI_AW-1:0] load_dst,
    // dma
    output wire                     dma_flush,
    input  wire                     dma_idle,
    input  wire                     rd_ar_fire,
    input  wire [  `RPK_SLOT_W-1:0] rd_ar_tag,
    output wire                     rdc_valid,
    input  wire                     rdc_ready,
    output wire [  `RPK_RING_W-1:0] rdc_ring,
    output wire [  `RPK_AXI_AW-1:0] rdc_addr,
    output wire [ `RPK_BYTES_W-1:0] rdc_bytes,
    output wire                     rdc_bank,
    output wire [  `RPK_OPM_AW-1:0] rdc_word,
    output wire                     rdc_le,
    output wire [  `RPK_SLOT_W-1:0] rdc_tag,
    input  wire                     rdr_valid,
    input  wire [              1:0] rdr_err,
    input  wire [  `RPK_SLOT_W-1:0] rdr_tag,
    output wire                     wrc_valid,
    input  wire                     wrc_ready,
    output wire [  `RPK_RING_W-1:0] wrc_ring,
    output wire [  `RPK_AXI_AW-1:0] wrc_addr,
    output wire [ `RPK_BYTES_W-1:0] wrc_bytes,
    output wire                     wrc_bank,
    output wire                     wrc_bank_n,
    output wire [  `RPK_OPM_AW-1:0] wrc_word,
    output wire                     wrc_le,
    output wire [  `RPK_GATE_W-1:0] wrc_gate,
    output wire [  `RPK_GATE_W-1:0] wrc_gate_n,
    output wire                     wrc_keep,
    output wire                     wrc_keep_n,
    output wire [  `RPK_SLOT_W-1:0] wrc_tag,
    input  wire                     wrr_valid,
    input  wire [              1:0] wrr_err,
    input  wire [  `RPK_SLOT_W-1:0] wrr_tag,
    // completion
    output wire                     rec_valid,
    input  wire                     rec_ready,
    output wire                     rec_slot,
    output wire [  `RPK_RING_W-1:0] rec_ring,
    output wire [   `RPK_SEQ_W-1:0] rec_seq,
    output wire [   `RPK_TAG_W-1:0] rec_tag,
    output wire [   `RPK_ERR_W-1:0] rec_code,
    output wire [  `RPK_AXI_AW-1:0] rec_addr,
    output wire                     rec_irq,
    input  wire                     rec_ack,
    input  wire                     rec_ack_slot,
    input  wire                     cpl_busy,
    // arithmetic
    output wire [ `RPK_GRANT_W-1:0] grant,
    output wire                     active_bank,
    output wire [    `RPK_OP_W-1:0] job_opcode,
    output wire [ `RPK_CLASS_W-1:0] job_class,
    output wire                     val_start,
    input  wire                     val_done,
    input  wire [   `RPK_ERR_W-1:0] val_err,
    input  wire                     val_poison,
    output wire                     exp_start,
    input  wire                     exp_done,
    input  wire [  `RPK_GATE_W-1:0] exp_gate,
    input  wire [  `RPK_GATE_W-1:0] exp_gate_n,
    output wire                     ecc_start,
    input  wire                     ecc_done,
    input  wire [  `RPK_GATE_W-1:0] ecc_gate,
    input  wire [  `RPK_GATE_W-1:0] ecc_gate_n,
    input  wire [   `RPK_ERR_W-1:0] ecc_err,
    // key store
    input  wire [`RPK_SLOTS*32-1:0] slot_status,
    output wire [  `RPK_SLOT_W-1:0] key_slot,
    output wire                     key_inline,
    output wire [              7:0] key_type,
    output wire [ `RPK_CLASS_W-1:0] key_class,
    output wire [             15:0] key_gen,
    output wire                     key_end,
    output wire                     pair_commit,
    output wire                     pair_drop,
    input  wire                     key_err,
    // entropy
    output wire                     ent_reserve,
    output wire [              5:0] ent_reserve_words,
    output wire                     ent_cancel,
    input  wire                     ent_reserved,
    input  wire                     ent_stall,
    input  wire                     ent_fail,
    // operand memory banks
    input  wire                     zeroize_busy,
    output wire                     scrub_req,
    output wire                     scrub_bank,
    output wire [  `RPK_OPM_AW-1:0] scrub_last,
    input  wire                     scrub_done
);

  localparam SLOTS = 2;
  localparam AGE_W = `RPK_AGE_W;
  localparam STEP_W = `RPK_STEP_W;

  reg                          claim_ptr_reg;
  reg                          head_reg;
  reg                          turn_reg;
  reg                          exec_reg;
  reg                          active_bank_reg;
  reg                          claim_ptr_n_reg;
  reg                          head_n_reg;
  reg                          head_t_reg;
  reg                          turn_n_reg;
  reg                          turn_t_reg;
  reg                          exec_n_reg;
  reg                          active_bank_n_reg;
  reg                          order_fault_reg;
  reg                          abort_cleared_reg;
  reg                          abort_cleared_n_reg;
  reg                          resume_reg;
  reg                          resume_n_reg;

  // per-slot decisions
  wire [            SLOTS-1:0] valid;
  wire [            SLOTS-1:0] live;
  wire [            SLOTS-1:0] fetching;
  wire [            SLOTS-1:0] validating;
  wire [            SLOTS-1:0] sequencing;
  wire [            SLOTS-1:0] zero;
  wire [            SLOTS-1:0] bank;
  wire [            SLOTS-1:0] bank_n;
  wire [            SLOTS-1:0] ent_used;
  wire [            SLOTS-1:0] fill_hazard;
  wire [            SLOTS-1:0] fill_open;
  wire [            SLOTS-1:0] fill_issued;
  wire [            SLOTS-1:0] fill_done;
  wire [            SLOTS-1:0] fill_held;
  wire [            SLOTS-1:0] fill_quiet;
  wire [            SLOTS-1:0] read_err;
  wire [            SLOTS-1:0] alloc_go;
  wire [            SLOTS-1:0] draining;
  wire [            SLOTS-1:0] released;
  wire [            SLOTS-1:0] failed;
  wire [            SLOTS-1:0] drain_rsp;
  wire [            SLOTS-1:0] drain_last;
  wire [            SLOTS-1:0] drain_end;
  wire                         fill_fault_counter;
  wire                         drain_fault_counter;
  wire [            SLOTS-1:0] can_start;
  wire [            SLOTS-1:0] job_end;
  wire [            SLOTS-1:0] release_banks;
  wire [SLOTS*`RPK_GATE_W-1:0] gate;
  wire [SLOTS*`RPK_GATE_W-1:0] gate_n;
  wire                         arith_busy;
  wire                         start_go;
  wire                         start_slot;
  wire                         exec_sel;
  wire                         fill_slot;
  wire                         fill_take;
  wire [           STEP_W-1:0] fill_step;
  wire                         drain_slot;
  wire                         drain_take;
  wire                         drain_zero;
  wire [           STEP_W-1:0] drain_step;
  wire                         alloc_bank;
  wire                         bank_avail;
  wire                         bank_alloc;
  wire                         banks_clean;
  wire                         release_open;
  wire                         abort_quiet;
  wire                         write_hold;
  wire                         start_entropy;
  wire [     SLOTS*STEP_W-1:0] fill_count;
  wire [     SLOTS*STEP_W-1:0] drain_count;
  wire [     SLOTS*STEP_W-1:0] drain_dst_count;
  wire                         job_ecc;
  wire                         exec_ecc;
  wire                         exp_ends;
  wire                         ecc_ends;
  wire                         seq_start;
  wire                         seq_done;
  wire [      `RPK_GATE_W-1:0] seq_gate;
  wire [      `RPK_GATE_W-1:0] seq_gate_n;
  wire [       `RPK_ERR_W-1:0] seq_err;
  wire [      SLOTS*AGE_W-1:0] fill_time;
  wire [      SLOTS*AGE_W-1:0] drain_time;
  wire [SLOTS*`RPK_OPM_AW-1:0] layout_last;
  wire [    2*`RPK_RING_W-1:0] ring;
  wire [      SLOTS*AGE_W-1:0] age;
  wire [                  5:0] start_words;
  wire                         table_fault_state;
  wire                         watch_fault_state;
  wire                         banks_fault_state;
  wire                         fill_fault_state;
  wire                         record_fault_state;
  wire                         drain_fault_state;
  wire                         order_bad;
  wire                         head;
  wire                         turn;
  wire                         resume;
  wire                         abort_cleared;

  // job table
  rpk_job_table u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort_clear  (abort_clear),
      .engine_abort (engine_abort),
      .ring_abort   (ring_abort),
      .alarm        (alarm),
      .claim        (claim),
      .claim_sweep  (claim_sweep),
      .claim_slot   (claim_ptr_reg),
      .load         (load),
      .load_err     (load_err),
      .ring         (ring),
      .age          (age),
      .head         (head),
      .valid        (valid),
      .live         (live),
      .fetching     (fetching),
      .bank_avail   (bank_avail),
      .alloc_bank   (alloc_bank),
      .alloc_go     (alloc_go),
      .bank         (bank),
      .bank_n       (bank_n),
      .fill_hazard  (fill_hazard),
      .fill_open    (fill_open),
      .fill_issued  (fill_issued),
      .fill_done    (fill_done),
      .fill_held    (fill_held),
      .fill_quiet   (fill_quiet),
      .fill_time    (fill_time),
      .read_err     (read_err),
      .arith_busy   (arith_busy),
      .can_start    (can_start),
      .start_go     (start_go),
      .start_slot   (start_slot),
      .start_entropy(start_entropy),
      .exec_slot    (exec_reg),
      .validating   (validating),
      .sequencing   (sequencing),
      .job_end      (job_end),
      .val_done     (val_done),
      .val_err      (val_err),
      .val_poison   (val_poison),
      .seq_done     (seq_done),
      .seq_gate     (seq_gate),
      .seq_gate_n   (seq_gate_n),
      .seq_err      (seq_err),
      .key_err      (key_err),
      .release_open (release_open),
      .ent_used     (ent_used),
      .ent_reserved (ent_reserved),
      .ent_stall    (ent_stall),
      .ent_fail     (ent_fail),
      .write_hold   (write_hold),
      .draining     (draining),
      .zero         (zero),
      .released     (released),
      .failed       (failed),
      .gate         (gate),
      .gate_n       (gate_n),
      .drain_rsp    (drain_rsp),
      .drain_last   (drain_last),
      .drain_end    (drain_end),
      .drain_time   (drain_time),
      .wrr_err      (wrr_err),
      .release_banks(release_banks),
      .turn         (turn),
      .rec_valid    (rec_valid),
      .rec_ready    (rec_ready),
      .rec_code     (rec_code),
      .rec_ack      (rec_ack),
      .rec_ack_slot (rec_ack_slot),
      .fault_state  (table_fault_state),
      .fault_gate   (fault_gate)
  );

  rpk_job_record u_record (
      .clk          (clk),
      .rst_n        (rst_n),
      .claim        (claim),
      .claim_slot   (claim_ptr_reg),
      .claim_ring   (claim_ring),
      .claim_seq    (claim_seq),
      .load         (load && fetching[!claim_ptr_reg]),
      .load_slot    (!claim_ptr_reg),
      .load_opcode  (load_opcode),
      .load_class   (load_class),
      .load_flags   (load_flags),
      .load_key_slot(load_slot),
      .load_tag     (load_tag),
      .slot_status  (slot_status),
      .valid        (valid),
      .rd_ar_fire   (rd_ar_fire),
      .rd_ar_tag    (rd_ar_tag),
      .restart      (job_end),
      .ring         (ring),
      .age          (age),
      .ring_busy    (ring_busy),
      .start_slot   (start_slot),
      .start_entropy(start_entropy),
      .start_words  (start_words),
      .exec_now     (exec_sel),
      .job_opcode   (job_opcode),
      .job_class    (job_class),
      .job_ecc      (job_ecc),
      .exec_slot    (exec_reg),
      .exec_ecc     (exec_ecc),
      .key_slot     (key_slot),
      .key_inline   (key_inline),
      .key_type     (key_type),
      .key_class    (key_class),
      .key_gen      (key_gen),
      .rec_slot     (turn),
      .rec_ring     (rec_ring),
      .rec_seq      (rec_seq),
      .rec_tag      (rec_tag),
      .rec_irq      (rec_irq),
      .fault_state  (record_fault_state)
  );

  // slot allocation
  assign slot_free = !valid[claim_ptr_reg];
  assign slot_id   = claim_ptr_reg;

  rpk_job_addr u_addr (
      .clk            (clk),
      .claim          (claim),
      .claim_slot     (claim_ptr_reg),
      .claim_addr     (claim_addr),
      .load           (load && fetching[!claim_ptr_reg]),
      .load_slot      (!claim_ptr_reg),
      .load_opcode    (load_opcode),
      .load_class     (load_class[3:0]),
      .load_inline    (load_flags[`RPK_FLAG_KEY_INLINE]),
      .load_keyptr    (load_keyptr),
      .load_src0      (load_src0),
      .load_src1      (load_src1),
      .load_src2      (load_src2),
      .load_dst       (load_dst),
      .valid          (valid),
      .outputs_live   (live),
      .head           (head),
      .older_slot     (claim_ptr_reg),
      .fill_hazard    (fill_hazard),
      .probe_block    (probe_block),
      .fill_slot      (fill_slot),
      .fill_step      (fill_step),
      .fill_take      (fill_take),
      .fill_addr      (rdc_addr),
      .fill_bytes     (rdc_bytes),
      .fill_word      (rdc_word),
      .fill_le        (rdc_le),
      .fill_count     (fill_count),
      .fill_time      (fill_time),
      .drain_slot     (drain_slot),
      .drain_step     (drain_step),
      .drain_zero     (drain_zero),
      .drain_take     (drain_take),
      .drain_addr     (wrc_addr),
      .drain_bytes    (wrc_bytes),
      .drain_word     (wrc_word),
      .drain_le       (wrc_le),
      .drain_keep     (wrc_keep),
      .drain_keep_n   (wrc_keep_n),
      .drain_count    (drain_count),
      .drain_dst_count(drain_dst_count),
      .drain_time     (drain_time),
      .layout_last    (layout_last),
      .rec_slot       (turn),
      .rec_addr       (rec_addr)
  );

  // operand fill
  rpk_job_fill u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_abort (engine_abort),
      .head         (head),
      .restart      (fetching),
      .open         (fill_open),
      .valid        (valid),
      .count        (fill_count),
      .ring         (ring),
      .bank         (bank),
      .rdc_valid    (rdc_valid),
      .rdc_ready    (rdc_ready),
      .rdc_ring     (rdc_ring),
      .rdc_bank     (rdc_bank),
      .rdc_tag      (rdc_tag),
      .rdr_valid    (rdr_valid),
      .rdr_err      (rdr_err),
      .rdr_tag      (rdr_tag),
      .slot         (fill_slot),
      .step         (fill_step),
      .take         (fill_take),
      .issued       (fill_issued),
      .done         (fill_done),
      .held         (fill_held),
      .quiet        (fill_quiet),
      .read_err     (read_err),
      .fault_counter(fill_fault_counter),
      .fault_state  (fill_fault_state)
  );

  // arithmetic, one job at a time, the next validator starting with the sequencer's done
  assign start_slot = can_start[head] ? head : !head;
  assign start_go = can_start[start_slot];
  assign exec_sel = start_go ? start_slot : exec_reg;
  assign val_start = start_go;
  assign seq_start = val_done && validating[exec_reg] && !alarm;
  assign exp_start = seq_start && !job_ecc;
  assign ecc_start = seq_start && job_ecc;
  // after the alarm no master reaches the arithmetic
  assign grant = alarm ? `RPK_GRANT_NONE : start_go ? `RPK_GRANT_VAL :
                 (seq_start || sequencing[exec_reg]) ?
                 (job_ecc ? `RPK_GRANT_ECC : `RPK_GRANT_EXP) :
                 validating[exec_reg] ? `RPK_GRANT_VAL : `RPK_GRANT_NONE;

  // Either done ends the job, but the release takes the pair and code only from the done of the
  // job's own sequencer. An idle sequencer keeps the pair of its last job, which may be open, so
  // a stray done of it gives no code and the release sees a protocol error.
  assign exp_ends = exp_done && !exec_ecc;
  assign ecc_ends = ecc_done && exec_ecc;
  assign seq_done = exp_done || ecc_done;
  assign seq_gate = ({`RPK_GATE_W{exp_ends}} & exp_gate) | ({`RPK_GATE_W{ecc_ends}} & ecc_gate);
  assign seq_gate_n = ({`RPK_GATE_W{exp_ends}} & exp_gate_n) |
      ({`RPK_GATE_W{ecc_ends}} & ecc_gate_n);
  assign seq_err = {`RPK_ERR_W{ecc_ends}} & ecc_err;
  assign active_bank = active_bank_reg;

  // span watchdog
  rpk_job_watchdog u_watchdog (
      .clk         (clk),
      .rst_n       (rst_n),
      .alarm       (alarm),
      .start       (start_go),
      .start_opcode(job_opcode),
      .start_class (job_class),
      .start_ecc   (job_ecc),
      .val_done    (val_done),
      .exp_done    (exp_done),
      .ecc_done    (ecc_done),
      .fault_span  (fault_span),
      .fault_state (watch_fault_state)
  );

  assign fault_state = table_fault_state || watch_fault_state || banks_fault_state ||
      fill_fault_state || drain_fault_state || record_fault_state || order_fault_reg;

  // key store, the executing job until the cycle after its release
  assign key_end = job_end[exec_reg];
  assign pair_commit = key_end && release_open;
  assign pair_drop = key_end && !release_open;

  // entropy words of a private job, reserved as it starts
  assign ent_reserve = start_go && start_entropy;
  assign ent_reserve_words = start_words;
  assign ent_cancel = key_end && ent_used[exec_reg] && !ent_reserve;

  // result drain
  rpk_job_drain u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .engine_abort (engine_abort),
      .pause        (write_hold),
      .head         (head),
      .draining     (draining),
      .zero         (zero),
      .released     (released),
      .failed       (failed),
      .count        (drain_count),
      .dst_count    (drain_dst_count),
      .ring         (ring),
      .bank         (bank),
      .bank_n       (bank_n),
      .gate         (gate),
      .gate_n       (gate_n),
      .wrc_valid    (wrc_valid),
      .wrc_ready    (wrc_ready),
      .wrc_ring     (wrc_ring),
      .wrc_bank     (wrc_bank),
      .wrc_bank_n   (wrc_bank_n),
      .wrc_gate     (wrc_gate),
      .wrc_gate_n   (wrc_gate_n),
      .wrc_tag      (wrc_tag),
      .wrr_valid    (wrr_valid),
      .wrr_err      (wrr_err),
      .wrr_tag      (wrr_tag),
      .slot         (drain_slot),
      .step         (drain_step),
      .slot_zero    (drain_zero),
      .take         (drain_take),
      .response     (drain_rsp),
      .last         (drain_last),
      .finished     (drain_end),
      .fault_counter(drain_fault_counter),
      .fault_state  (drain_fault_state)
  );

  assign fault_counter = fill_fault_counter || drain_fault_counter;

  // completion request
  assign rec_slot = turn;

  // The oldest slot and the record turn still order the zero rewrites and the records after the
  // alarm, so they are held true, complemented and true again and read through a vote. The other
  // pointers are held with their complements.
  assign head = (head_reg & ~head_n_reg) | (head_reg & head_t_reg) | (~head_n_reg & head_t_reg);
  assign turn = (turn_reg & ~turn_n_reg) | (turn_reg & turn_t_reg) | (~turn_n_reg & turn_t_reg);

  // order pointers
  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      claim_ptr_reg     <= 1'b0;
      claim_ptr_n_reg   <= 1'b1;
      head_reg          <= 1'b0;
      head_n_reg        <= 1'b1;
      head_t_reg        <= 1'b0;
      turn_reg          <= 1'b0;
      turn_n_reg        <= 1'b1;
      turn_t_reg        <= 1'b0;
      exec_reg          <= 1'b0;
      exec_n_reg        <= 1'b1;
      active_bank_reg   <= 1'b0;
      active_bank_n_reg <= 1'b1;
    end else begin
      if (claim) begin
        claim_ptr_reg   <= !claim_ptr_reg;
        claim_ptr_n_reg <= !claim_ptr_n_reg;
      end
      if (rec_ack) begin
        head_reg   <= !head;
        head_n_reg <= head;
        head_t_reg <= !head;
      end
      if (rec_valid && rec_ready) begin
        turn_reg   <= !turn;
        turn_n_reg <= turn;
        turn_t_reg <= !turn;
      end
      if (start_go) begin
        exec_reg          <= start_slot;
        exec_n_reg        <= !start_slot;
        active_bank_reg   <= bank[start_slot];
        active_bank_n_reg <= bank_n[start_slot];
      end
    end
  end

  // copies that disagree are a state fault, flagged a cycle later
  assign order_bad = (claim_ptr_reg == claim_ptr_n_reg) || (head_reg == head_n_reg) ||
      (head_reg != head_t_reg) || (turn_reg == turn_n_reg) || (turn_reg != turn_t_reg) ||
      (exec_reg == exec_n_reg) || (active_bank_reg == active_bank_n_reg) ||
      (resume_reg == resume_n_reg) || (abort_cleared_reg == abort_cleared_n_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      order_fault_reg <= 1'b0;
    end else begin
      order_fault_reg <= order_bad;
    end
  end

  // operand banks
  assign bank_alloc = alloc_go[0] || alloc_go[1];

  rpk_job_banks u_banks (
      .clk(clk),
      .rst_n(rst_n),
      .abort_clear(abort_clear),
      .zeroize_busy(zeroize_busy),
      .avail(bank_avail),
      .alloc_bank(alloc_bank),
      .alloc(bank_alloc),
      .alloc_last   (alloc_go[1] ? layout_last[`RPK_OPM_AW+:`RPK_OPM_AW] : layout_last[0+:`RPK_OPM_AW]),
      .release_banks(release_banks),
      .clean(banks_clean),
      .scrub_req(scrub_req),
      .scrub_bank(scrub_bank),
      .scrub_last(scrub_last),
      .scrub_done(scrub_done),
      .fault_state(banks_fault_state)
  );

  // The dma refuses every command while the alarm zeroizes it, so the zero rewrites and the
  // records of the jobs in flight wait for its zeroize to end and for it to go idle. The writes
  // resume only once both copies of the mark say so. The fault monitor restarts a zeroization
  // with a zeroize low for one cycle, so the end counts only after two low cycles.
  reg zeroize_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      zeroize_last_reg <= 1'b1;
    end else begin
      zeroize_last_reg <= alarm_zeroize;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resume_reg   <= 1'b0;
      resume_n_reg <= 1'b1;
    end else if (alarm && !alarm_zeroize && !zeroize_last_reg && dma_idle) begin
      resume_reg   <= 1'b1;
      resume_n_reg <= 1'b0;
    end
  end
  assign resume = resume_reg && !resume_n_reg;
  assign write_hold = alarm && !resume;

  // engine abort: drop both slots once the bus and the arithmetic are quiet, and report the
  // abort done only after both banks are clear, so a job run after it sees free banks. The
  // descriptor unit reloads its fetch points from TAIL with the clear, so the clear also waits
  // for the completion writer to have counted every record answered.
  assign abort_quiet = engine_abort && dma_idle && !arith_busy && !rdc_valid && !wrc_valid && !cpl_busy;
  // the clear is taken while either copy of its mark is low, and done is reported once both are set
  assign abort_cleared = abort_cleared_reg && !abort_cleared_n_reg;
  assign abort_clear = abort_quiet && !abort_cleared;
  assign engine_abort_done = abort_cleared && banks_clean;

  always @(posedge clk) begin
    if (!rst_n || !engine_abort) begin
      abort_cleared_reg   <= 1'b0;
      abort_cleared_n_reg <= 1'b1;
    end else if (abort_clear) begin
      abort_cleared_reg   <= 1'b1;
      abort_cleared_n_reg <= 1'b0;
    end
  end
  assign dma_flush = engine_abort;

  wire unused_bits = ^{rd_ar_tag[0], wrr_tag[0]};

endmodule
