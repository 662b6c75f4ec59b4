`include "rpk_defs.vh"

module rpk_job_ctrl (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [  `RPK_RINGS-1:0] ring_abort,
    input  wire                    engine_abort,
    output wire                    engine_abort_done,
    output wire                    abort_clear,
    output wire [  `RPK_RINGS-1:0] ring_busy,
    input  wire                    fault,
    output wire                    fault_state,
    // job slots
    output wire                    slot_free,
    output wire                    slot_id,
    input  wire                    claim,
    input  wire                    claim_sweep,
    input  wire [ `RPK_RING_W-1:0] claim_ring,
    input  wire [  `RPK_SEQ_W-1:0] claim_seq,
    input  wire [ `RPK_AXI_AW-1:0] claim_addr,
    output wire                    probe_block,
    input  wire                    load,
    input  wire [  `RPK_ERR_W-1:0] load_err,
    input  wire [   `RPK_OP_W-1:0] load_opcode,
    input  wire [`RPK_CLASS_W-1:0] load_class,
    input  wire [             7:0] load_flags,
    input  wire [            31:0] load_tag,
    input  wire [ `RPK_AXI_AW-1:0] load_src0,
    input  wire [ `RPK_AXI_AW-1:0] load_src1,
    input  wire [ `RPK_AXI_AW-1:0] load_dst,
    // dma
    output wire                    dma_flush,
    input  wire                    dma_idle,
    input  wire                    rd_ar_fire,
    input  wire [ `RPK_SLOT_W-1:0] rd_ar_tag,
    output wire                    rdc_valid,
    input  wire                    rdc_ready,
    output wire [ `RPK_RING_W-1:0] rdc_ring,
    output wire [ `RPK_AXI_AW-1:0] rdc_addr,
    output wire [            12:0] rdc_bytes,
    output wire                    rdc_bank,
    output wire [ `RPK_OPM_AW-1:0] rdc_word,
    output wire                    rdc_le,
    output wire [ `RPK_SLOT_W-1:0] rdc_tag,
    input  wire                    rdr_valid,
    input  wire [             1:0] rdr_err,
    input  wire [ `RPK_SLOT_W-1:0] rdr_tag,
    output wire                    wrc_valid,
    input  wire                    wrc_ready,
    output wire [ `RPK_RING_W-1:0] wrc_ring,
    output wire [ `RPK_AXI_AW-1:0] wrc_addr,
    output wire [            12:0] wrc_bytes,
    output wire                    wrc_bank,
    output wire [ `RPK_OPM_AW-1:0] wrc_word,
    output wire                    wrc_le,
    output wire [ `RPK_GATE_W-1:0] wrc_gate,
    output wire [ `RPK_GATE_W-1:0] wrc_gate_n,
    output wire                    wrc_keep,
    output wire [ `RPK_SLOT_W-1:0] wrc_tag,
    input  wire                    wrr_valid,
    input  wire [             1:0] wrr_err,
    input  wire [ `RPK_SLOT_W-1:0] wrr_tag,
    // completion
    output wire                    rec_valid,
    input  wire                    rec_ready,
    output wire                    rec_slot,
    output wire [ `RPK_RING_W-1:0] rec_ring,
    output wire [  `RPK_SEQ_W-1:0] rec_seq,
    output wire [            31:0] rec_tag,
    output wire [  `RPK_ERR_W-1:0] rec_code,
    output wire [ `RPK_AXI_AW-1:0] rec_addr,
    output wire                    rec_irq,
    input  wire                    rec_ack,
    input  wire                    rec_ack_slot,
    // arithmetic
    output wire [`RPK_GRANT_W-1:0] grant,
    output wire                    active_bank,
    output wire [   `RPK_OP_W-1:0] job_opcode,
    output wire [`RPK_CLASS_W-1:0] job_class,
    output wire                    val_start,
    input  wire                    val_done,
    input  wire [  `RPK_ERR_W-1:0] val_err,
    input  wire                    val_drop,
    output wire                    exp_start,
    input  wire                    exp_done,
    input  wire                    exp_drop,
    input  wire [ `RPK_GATE_W-1:0] exp_gate,
    input  wire [ `RPK_GATE_W-1:0] exp_gate_n,
    // entropy
    output wire                    ent_reserve,
    output wire [             5:0] ent_reserve_words,
    input  wire                    ent_stall,
    input  wire                    ent_fail,
    // operand memory banks
    input  wire                    zeroize_busy,
    output wire                    scrub_req,
    output wire                    scrub_bank,
    output wire [ `RPK_OPM_AW-1:0] scrub_last,
    input  wire                    scrub_done
);

  localparam AW = `RPK_AXI_AW;
  localparam SLOTS = 2;
  localparam AGE_W = 12;
  localparam BW = 13;
  localparam SW = 4;

  localparam [SW-1:0] S_EMPTY = 4'd0;
  localparam [SW-1:0] S_FETCH = 4'd1;
  localparam [SW-1:0] S_FILL = 4'd2;
  localparam [SW-1:0] S_READY = 4'd3;
  localparam [SW-1:0] S_VAL = 4'd4;
  localparam [SW-1:0] S_SEQ = 4'd5;
  localparam [SW-1:0] S_DRAIN = 4'd6;
  localparam [SW-1:0] S_ZERO = 4'd7;
  localparam [SW-1:0] S_WAITREC = 4'd8;
  localparam [SW-1:0] S_REC = 4'd9;
  localparam [SW-1:0] S_DEAD = 4'd10;

  localparam [1:0] FIELDS = 2'd3;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam [AGE_W-1:0] DECFAIL_ISSUE = `RPK_T_DECFAIL - `RPK_WR_AW_DELAY;
  localparam [BW-1:0] E_BYTES = 8 * `RPK_PUB_E_WORDS;
  localparam [AW:0] CPL_BYTES = `RPK_AXI_SW;
  localparam [AW-1:0] CPL_OFFSET = `RPK_CPL_OFFSET;
  localparam [AGE_W-1:0] FILL_FIXED = `RPK_T_FILL_BASE + 2 * (`RPK_DESC_BEATS + 1);
  localparam [AGE_W-1:0] DRAIN_FIXED = `RPK_T_DRAIN_BASE - `RPK_WR_AW_DELAY;
  localparam integer QUIET = `RPK_T_R2(`RPK_MAX_M) + 1;
  localparam QUIET_W = $clog2(QUIET + 1);
  localparam [QUIET_W-1:0] QUIET_COUNT = QUIET[QUIET_W-1:0];

  // slot context
  reg     [          SW-1:0] state_reg         [0:SLOTS-1];
  reg     [          SW-1:0] state_n_reg       [0:SLOTS-1];
  reg     [ `RPK_RING_W-1:0] ring_reg          [0:SLOTS-1];
  reg     [  `RPK_SEQ_W-1:0] seq_reg           [0:SLOTS-1];
  reg     [            31:0] tag_reg           [0:SLOTS-1];
  reg     [          AW-1:0] cpl_reg           [0:SLOTS-1];
  reg     [   `RPK_OP_W-1:0] opcode_reg        [0:SLOTS-1];
  reg     [`RPK_CLASS_W-1:0] class_reg         [0:SLOTS-1];
  reg                        irq_reg           [0:SLOTS-1];
  reg     [          AW-1:0] src0_reg          [0:SLOTS-1];
  reg     [          AW-1:0] src1_reg          [0:SLOTS-1];
  reg     [          AW-1:0] dst_reg           [0:SLOTS-1];
  reg     [            AW:0] src0_end_reg      [0:SLOTS-1];
  reg     [            AW:0] src1_end_reg      [0:SLOTS-1];
  reg     [            AW:0] dst_end_reg       [0:SLOTS-1];
  reg     [          BW-1:0] vec_bytes_reg     [0:SLOTS-1];
  reg     [       AGE_W-1:0] fill_time_reg     [0:SLOTS-1];
  reg     [       AGE_W-1:0] drain_time_reg    [0:SLOTS-1];
  reg     [       AGE_W-1:0] age_reg           [0:SLOTS-1];
  reg     [  `RPK_ERR_W-1:0] code_reg          [0:SLOTS-1];
  reg                        nowait_reg        [0:SLOTS-1];
  reg                        early_reg         [0:SLOTS-1];
  reg                        has_bank_reg      [0:SLOTS-1];
  reg                        bank_reg          [0:SLOTS-1];
  reg     [             1:0] fill_cmd_reg      [0:SLOTS-1];
  reg     [             1:0] fill_rsp_reg      [0:SLOTS-1];
  reg                        rd_err_reg        [0:SLOTS-1];
  reg                        aborted_reg       [0:SLOTS-1];
  reg                        faulted_reg       [0:SLOTS-1];
  reg                        poison_reg        [0:SLOTS-1];
  reg                        ent_used_reg      [0:SLOTS-1];
  reg                        ent_err_reg       [0:SLOTS-1];
  reg                        ent_fail_reg      [0:SLOTS-1];
  reg     [  `RPK_ERR_W-1:0] val_err_reg       [0:SLOTS-1];
  reg     [ `RPK_GATE_W-1:0] gate_reg          [0:SLOTS-1];
  reg     [ `RPK_GATE_W-1:0] gate_n_reg        [0:SLOTS-1];
  reg                        wr_issued_reg     [0:SLOTS-1];
  reg                        dst_live_reg      [0:SLOTS-1];

  reg                        claim_ptr_reg;
  reg                        head_reg;
  reg                        turn_reg;
  reg                        exec_reg;
  reg                        active_bank_reg;
  reg     [             1:0] bank_busy_reg;
  reg     [             1:0] bank_dirty_reg;
  reg                        scrub_active_reg;
  reg                        abort_cleared_reg;
  reg                        scrub_bank_reg;
  reg                        drop_reg;
  reg     [     QUIET_W-1:0] quiet_reg;
  reg                        rd_hold_reg;
  reg                        rd_hold_slot_reg;
  reg                        wr_hold_reg;
  reg                        wr_hold_slot_reg;

  // per-slot decisions
  wire    [       SLOTS-1:0] valid;
  wire    [       SLOTS-1:0] older_other;
  wire    [       SLOTS-1:0] in_order;
  wire    [       SLOTS-1:0] fill_hazard;
  wire    [       SLOTS-1:0] can_fill;
  wire    [       SLOTS-1:0] fill_order;
  wire    [       SLOTS-1:0] alloc_go;
  wire    [       SLOTS-1:0] drain_end;
  wire    [       SLOTS-1:0] can_start;
  wire    [       SLOTS-1:0] rec_ready_slot;
  wire    [       SLOTS-1:0] skip;
  wire    [       SLOTS-1:0] mismatch;
  wire    [       SLOTS-1:0] job_end;
  wire                       drop_hit;
  wire                       drop_end;
  wire                       arith_busy;
  wire                       start_go;
  wire                       start_slot;
  wire                       exec_sel;
  wire                       fill_pick;
  wire                       fill_slot;
  wire                       fill_go;
  wire                       drain_pick;
  wire                       drain_slot;
  wire                       drain_go;
  wire                       alloc_bank;
  wire                       bank_avail;
  wire    [             1:0] bank_free;
  wire    [  `RPK_ERR_W-1:0] release_code;
  wire                       release_open;
  wire                       gate_clean;
  wire                       gate_shut_code;
  wire                       rd_rsp_fill;
  wire                       rd_rsp_slot;
  wire                       wr_rsp_slot;
  wire                       abort_quiet;
  wire    [          AW-1:0] fetch_lo;
  wire    [            AW:0] fetch_hi;
  wire                       scrub_go;
  wire                       scrub_pick;

  integer                    s;

  function overlap;
    input [AW-1:0] a_lo;
    input [AW:0] a_hi;
    input [AW-1:0] b_lo;
    input [AW:0] b_hi;
    begin
      overlap = ({1'b0, a_lo} < b_hi) && ({1'b0, b_lo} < a_hi);
    end
  endfunction

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      localparam OTHER = 1 - g;
      wire other_live = valid[OTHER] && older_other[g];
      wire hazard_src0 = overlap(src0_reg[g], src0_end_reg[g], dst_reg[OTHER], dst_end_reg[OTHER]);
      wire hazard_src1 = overlap(src1_reg[g], src1_end_reg[g], dst_reg[OTHER], dst_end_reg[OTHER]);
      wire cpl_src0 = overlap(
          src0_reg[g], src0_end_reg[g], cpl_reg[OTHER], {1'b0, cpl_reg[OTHER]} + CPL_BYTES
      );
      wire cpl_src1 = overlap(
          src1_reg[g], src1_end_reg[g], cpl_reg[OTHER], {1'b0, cpl_reg[OTHER]} + CPL_BYTES
      );

      assign valid[g] = state_reg[g] != S_EMPTY;
      assign older_other[g] = (head_reg == OTHER);
      assign fill_hazard[g] = other_live &&
          ((dst_live_reg[OTHER] && (hazard_src0 || hazard_src1)) || cpl_src0 || cpl_src1);
      assign in_order[g] = (head_reg == g) ||
          ((state_reg[OTHER] != S_FETCH) && (state_reg[OTHER] != S_FILL) &&
           (state_reg[OTHER] != S_READY));
      assign fill_order[g] = (head_reg == g) ||
          ((state_reg[OTHER] != S_FETCH) && (state_reg[OTHER] != S_FILL));
      assign alloc_go[g] = (state_reg[g] == S_FILL) && !has_bank_reg[g] && bank_avail &&
          fill_order[g];
      assign drain_end[g] = ((state_reg[g] == S_DRAIN) || (state_reg[g] == S_ZERO)) && wrr_valid &&
          !wrr_tag[2] && (wrr_tag[1] == g) && !((state_reg[g] == S_DRAIN) &&
          (gate_reg[g] == `RPK_GATE_OPEN) &&
          ((wrr_err == `RPK_DERR_INTEGRITY) || faulted_reg[g] || fault));
      assign can_fill[g] = (state_reg[g] == S_FILL) && has_bank_reg[g] && fill_order[g] &&
          !fill_hazard[g] && !engine_abort && (fill_cmd_reg[g] != FIELDS);
      assign can_start[g] = (state_reg[g] == S_READY) && (fill_rsp_reg[g] == FIELDS) &&
          (age_reg[g] >= fill_time_reg[g]) && in_order[g] && !arith_busy && !engine_abort &&
          !aborted_reg[g];
      assign skip[g] = (state_reg[g] == S_READY) && (fill_rsp_reg[g] == FIELDS) &&
          aborted_reg[g] && !engine_abort;
      assign rec_ready_slot[g] = (state_reg[g] == S_WAITREC) && (turn_reg == g) && !engine_abort &&
          (nowait_reg[g] || (early_reg[g] ? (age_reg[g] >= DECFAIL_ISSUE) :
                             (age_reg[g] >= drain_time_reg[g])));
      assign mismatch[g] = state_reg[g] != ~state_n_reg[g];
      assign job_end[g] = ((state_reg[g] == S_SEQ) && exp_done && !drop_reg) ||
          (((state_reg[g] == S_VAL) || (state_reg[g] == S_SEQ)) && drop_end && (exec_reg == g));
    end
  endgenerate

  // slot allocation
  assign slot_free = !valid[claim_ptr_reg];
  assign slot_id = claim_ptr_reg;

  // descriptor fetch waits on the older job's outputs
  // the slot being fetched is the last claimed, the other one is older
  assign fetch_lo = cpl_reg[!claim_ptr_reg] - CPL_OFFSET;
  assign fetch_hi = {1'b0, cpl_reg[!claim_ptr_reg]} + CPL_BYTES;
  assign probe_block = valid[claim_ptr_reg] && ((dst_live_reg[claim_ptr_reg] && overlap(
      fetch_lo, fetch_hi, dst_reg[claim_ptr_reg], dst_end_reg[claim_ptr_reg]
  )) || overlap(
      fetch_lo, fetch_hi, cpl_reg[claim_ptr_reg], {1'b0, cpl_reg[claim_ptr_reg]} + CPL_BYTES
  ));

  // operand banks
  assign bank_free = ~bank_busy_reg & ~bank_dirty_reg & {2{!zeroize_busy}};
  assign bank_avail = |bank_free;
  assign alloc_bank = bank_free[0] ? 1'b0 : 1'b1;

  // fill commands, oldest filling slot first
  // A presented command keeps its slot and stays valid until accepted. Its hazard cannot come
  // back, because the older job's destination never turns live again.
  assign fill_pick = can_fill[head_reg] ? head_reg : !head_reg;
  assign fill_slot = rd_hold_reg ? rd_hold_slot_reg : fill_pick;
  // an engine abort flushes the dma engine, so a presented command may be withdrawn
  assign fill_go = rd_hold_reg ? !engine_abort : can_fill[fill_slot];
  assign rdc_valid = fill_go;
  assign rdc_ring = ring_reg[fill_slot];
  assign rdc_bank = bank_reg[fill_slot];
  assign rdc_le = 1'b0;
  assign rdc_tag = {1'b1, fill_slot, 1'b0};
  assign rdc_addr = (fill_cmd_reg[fill_slot] == 2'd0) ? src0_reg[fill_slot] :
                    (fill_cmd_reg[fill_slot] == 2'd1) ? src1_reg[fill_slot] :
                    src1_end_reg[fill_slot][AW-1:0] - {{(AW - BW) {1'b0}}, E_BYTES};
  assign rdc_bytes = (fill_cmd_reg[fill_slot] == 2'd2) ? E_BYTES : vec_bytes_reg[fill_slot];
  assign rdc_word = (fill_cmd_reg[fill_slot] == 2'd0) ? `RPK_LAY_PUB_MSG :
                    (fill_cmd_reg[fill_slot] == 2'd1) ? `RPK_LAY_PUB_N : `RPK_LAY_PUB_E;

  assign rd_rsp_fill = rdr_valid && rdr_tag[2];
  assign rd_rsp_slot = rdr_tag[1];
  assign wr_rsp_slot = wrr_tag[1];

  // arithmetic, one job at a time, the next validator starting with the sequencer's done
  assign arith_busy = (((state_reg[0] == S_VAL) || (state_reg[0] == S_SEQ)) && !job_end[0]) ||
                      (((state_reg[1] == S_VAL) || (state_reg[1] == S_SEQ)) && !job_end[1]);
  assign start_slot = can_start[head_reg] ? head_reg : !head_reg;
  assign start_go = can_start[start_slot];
  assign exec_sel = start_go ? start_slot : exec_reg;
  assign val_start = start_go;
  assign exp_start = val_done && (state_reg[exec_reg] == S_VAL) && !drop_reg;
  assign grant = start_go ? `RPK_GRANT_VAL :
                 (exp_start || (state_reg[exec_reg] == S_SEQ)) ? `RPK_GRANT_EXP :
                 (state_reg[exec_reg] == S_VAL) ? `RPK_GRANT_VAL : `RPK_GRANT_NONE;
  assign job_opcode = opcode_reg[exec_sel];
  assign job_class = class_reg[exec_sel];
  assign active_bank = active_bank_reg;

  // release decision
  assign gate_clean = (exp_gate == `RPK_GATE_OPEN) && (exp_gate_n == ~`RPK_GATE_OPEN);
  assign gate_shut_code = (exp_gate == `RPK_GATE_SHUT) && (exp_gate_n == ~`RPK_GATE_SHUT);
  assign release_code =
      (faulted_reg[exec_reg] || fault || drop_reg || !(gate_clean || gate_shut_code)) ?
      `RPK_ERR_FAULT :
      (aborted_reg[exec_reg] || ring_abort[ring_reg[exec_reg]]) ? `RPK_ERR_ABORTED :
      rd_err_reg[exec_reg] ? `RPK_ERR_READ_BUS :
      (val_err_reg[exec_reg] != `RPK_ERR_OK) ? val_err_reg[exec_reg] :
      (ent_used_reg[exec_reg] && ent_err_reg[exec_reg]) ? `RPK_ERR_ENTROPY_STALL :
      (ent_used_reg[exec_reg] && ent_fail_reg[exec_reg]) ? `RPK_ERR_ENTROPY_FAIL :
      (poison_reg[exec_reg] || !gate_clean) ? `RPK_ERR_CHECK : `RPK_ERR_OK;
  assign release_open = release_code == `RPK_ERR_OK;

  // result drain, one write command at a time
  assign drain_pick = ((state_reg[head_reg] == S_DRAIN) || (state_reg[head_reg] == S_ZERO)) ?
      head_reg : !head_reg;
  assign drain_slot = wr_hold_reg ? wr_hold_slot_reg : drain_pick;
  assign drain_go = ((state_reg[drain_slot] == S_DRAIN) || (state_reg[drain_slot] == S_ZERO)) &&
      !wr_issued_reg[drain_slot] && !engine_abort;
  // an engine abort flushes the dma engine, so a presented command may be withdrawn
  assign wrc_valid = wr_hold_reg ? !engine_abort : drain_go;
  assign wrc_ring = ring_reg[drain_slot];
  assign wrc_addr = dst_reg[drain_slot];
  assign wrc_bytes = vec_bytes_reg[drain_slot];
  assign wrc_bank = bank_reg[drain_slot];
  assign wrc_word = `RPK_LAY_PUB_RES;
  assign wrc_le = 1'b0;
  assign wrc_gate = (state_reg[drain_slot] == S_DRAIN) ? gate_reg[drain_slot] : `RPK_GATE_SHUT;
  assign wrc_gate_n = (state_reg[drain_slot] == S_DRAIN) ? gate_n_reg[drain_slot] : ~`RPK_GATE_SHUT;
  assign wrc_keep = 1'b0;
  assign wrc_tag = {1'b0, drain_slot, state_reg[drain_slot] == S_ZERO};

  // completion request
  assign rec_valid = rec_ready_slot[turn_reg];
  assign rec_slot = turn_reg;
  assign rec_ring = ring_reg[turn_reg];
  assign rec_seq = seq_reg[turn_reg];
  assign rec_tag = tag_reg[turn_reg];
  assign rec_addr = cpl_reg[turn_reg];
  assign rec_irq = irq_reg[turn_reg];
  assign rec_code = faulted_reg[turn_reg] ? `RPK_ERR_FAULT :
                    aborted_reg[turn_reg] ? `RPK_ERR_ABORTED : code_reg[turn_reg];

  // slot state machines
  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        state_reg[s]   <= S_EMPTY;
        state_n_reg[s] <= ~S_EMPTY;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        case (state_reg[s])
          S_EMPTY: begin
            if (claim && (claim_ptr_reg == s[0])) begin
              state_reg[s]   <= S_FETCH;
              state_n_reg[s] <= ~S_FETCH;
            end
          end
          S_FETCH: begin
            if (load && (claim_ptr_reg != s[0])) begin
              state_reg[s]   <= (load_err == `RPK_ERR_OK) ? S_FILL : S_WAITREC;
              state_n_reg[s] <= (load_err == `RPK_ERR_OK) ? ~S_FILL : ~S_WAITREC;
            end
          end
          S_FILL: begin
            if (fill_go && (fill_slot == s[0]) && rdc_ready && (fill_cmd_reg[s] == FIELDS - 1)) begin
              state_reg[s]   <= S_READY;
              state_n_reg[s] <= ~S_READY;
            end
          end
          S_READY: begin
            if (start_go && (start_slot == s[0])) begin
              state_reg[s]   <= S_VAL;
              state_n_reg[s] <= ~S_VAL;
            end else if (skip[s]) begin
              state_reg[s]   <= S_WAITREC;
              state_n_reg[s] <= ~S_WAITREC;
            end
          end
          S_VAL: begin
            if (job_end[s]) begin
              state_reg[s]   <= engine_abort ? S_DEAD : S_DRAIN;
              state_n_reg[s] <= engine_abort ? ~S_DEAD : ~S_DRAIN;
            end else if (val_done && !drop_reg) begin
              state_reg[s]   <= S_SEQ;
              state_n_reg[s] <= ~S_SEQ;
            end
          end
          S_SEQ: begin
            if (job_end[s]) begin
              state_reg[s]   <= engine_abort ? S_DEAD : S_DRAIN;
              state_n_reg[s] <= engine_abort ? ~S_DEAD : ~S_DRAIN;
            end
          end
          S_DRAIN, S_ZERO: begin
            // a fault or a failed check on the way out rewrites the destination
            if (drain_end[s]) begin
              state_reg[s]   <= S_WAITREC;
              state_n_reg[s] <= ~S_WAITREC;
            end else if (wrr_valid && !wrr_tag[2] && (wr_rsp_slot == s[0])) begin
              state_reg[s]   <= S_ZERO;
              state_n_reg[s] <= ~S_ZERO;
            end
          end
          S_WAITREC: begin
            if (rec_valid && rec_ready && (turn_reg == s[0])) begin
              state_reg[s]   <= S_REC;
              state_n_reg[s] <= ~S_REC;
            end
          end
          S_REC: begin
            if (rec_ack && (rec_ack_slot == s[0])) begin
              state_reg[s]   <= S_EMPTY;
              state_n_reg[s] <= ~S_EMPTY;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // slot control fields
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        ring_reg[s]       <= {`RPK_RING_W{1'b0}};
        irq_reg[s]        <= 1'b0;
        nowait_reg[s]     <= 1'b0;
        dst_live_reg[s]   <= 1'b0;
        code_reg[s]       <= `RPK_ERR_OK;
        opcode_reg[s]     <= {`RPK_OP_W{1'b0}};
        class_reg[s]      <= {`RPK_CLASS_W{1'b0}};
        early_reg[s]      <= 1'b0;
        fill_time_reg[s]  <= {AGE_W{1'b0}};
        drain_time_reg[s] <= {AGE_W{1'b0}};
        ent_used_reg[s]   <= 1'b0;
        gate_reg[s]       <= `RPK_GATE_SHUT;
        gate_n_reg[s]     <= ~`RPK_GATE_SHUT;
        val_err_reg[s]    <= `RPK_ERR_OK;
        wr_issued_reg[s]  <= 1'b0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (claim && (claim_ptr_reg == s[0])) begin
          ring_reg[s]     <= claim_ring;
          nowait_reg[s]   <= claim_sweep;
          dst_live_reg[s] <= 1'b0;
          code_reg[s]     <= `RPK_ERR_OK;
          irq_reg[s]      <= 1'b0;
        end
        if (load && (claim_ptr_reg != s[0]) && (state_reg[s] == S_FETCH)) begin
          opcode_reg[s] <= load_opcode;
          class_reg[s] <= load_class;
          irq_reg[s] <= load_flags[`RPK_FLAG_IRQ];
          code_reg[s] <= load_err;
          early_reg[s] <= load_err != `RPK_ERR_OK;
          dst_live_reg[s] <= load_err == `RPK_ERR_OK;
          // read beats: descriptor, message, modulus and exponent
          fill_time_reg[s] <= FILL_FIXED + {{(AGE_W - 8) {1'b0}}, load_class[3:0], 4'd0};
          drain_time_reg[s] <= DRAIN_FIXED + {{(AGE_W - 7) {1'b0}}, load_class[3:0], 3'd0};
          ent_used_reg[s] <= 1'b0;
        end
        if (skip[s]) begin
          nowait_reg[s]   <= 1'b1;
          dst_live_reg[s] <= 1'b0;
        end

        // release
        if (job_end[s]) begin
          gate_reg[s]   <= release_open ? exp_gate : `RPK_GATE_SHUT;
          gate_n_reg[s] <= release_open ? exp_gate_n : ~`RPK_GATE_SHUT;
          code_reg[s]   <= release_code;
        end
        if ((state_reg[s] == S_VAL) && val_done && !drop_reg) begin
          val_err_reg[s] <= val_err;
        end

        // drain results
        if ((state_reg[s] == S_DRAIN) || (state_reg[s] == S_ZERO)) begin
          if (wrc_valid && (drain_slot == s[0]) && wrc_ready) begin
            wr_issued_reg[s] <= 1'b1;
          end else if (wrr_valid && !wrr_tag[2] && (wr_rsp_slot == s[0])) begin
            wr_issued_reg[s] <= 1'b0;
            if (code_reg[s] == `RPK_ERR_OK) begin
              if (wrr_err == `RPK_DERR_INTEGRITY) begin
                code_reg[s] <= `RPK_ERR_INTEGRITY;
              end else if (wrr_err != `RPK_DERR_OK) begin
                code_reg[s] <= `RPK_ERR_WRITE_BUS;
              end
            end
            if (drain_end[s]) begin
              dst_live_reg[s] <= 1'b0;
            end
          end
        end else begin
          wr_issued_reg[s] <= 1'b0;
        end
      end
    end
  end

  // Addresses and record fields are left without reset. Every use is qualified by the slot's
  // state, and they are written at claim and at the descriptor's load before that state is
  // entered.
  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (claim && (claim_ptr_reg == s[0])) begin
        seq_reg[s] <= claim_seq;
        cpl_reg[s] <= claim_addr + CPL_OFFSET;
        tag_reg[s] <= 32'd0;
      end
      if (load && (claim_ptr_reg != s[0]) && (state_reg[s] == S_FETCH)) begin
        tag_reg[s] <= load_tag;
        src0_reg[s] <= load_src0;
        src1_reg[s] <= load_src1;
        dst_reg[s] <= load_dst;
        src0_end_reg[s] <= {1'b0, load_src0} + {{(AW - 9) {1'b0}}, load_class[3:0], 6'd0};
        src1_end_reg[s]   <= {1'b0, load_src1} + {{(AW - 9) {1'b0}}, load_class[3:0], 6'd0} +
            {{(AW + 1 - BW) {1'b0}}, E_BYTES};
        dst_end_reg[s] <= {1'b0, load_dst} + {{(AW - 9) {1'b0}}, load_class[3:0], 6'd0};
        vec_bytes_reg[s] <= {3'b000, load_class[3:0], 6'd0};
      end
    end
  end

  // fill progress, errors and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        fill_cmd_reg[s] <= 2'd0;
        fill_rsp_reg[s] <= 2'd0;
        rd_err_reg[s]   <= 1'b0;
        has_bank_reg[s] <= 1'b0;
        bank_reg[s]     <= 1'b0;
        aborted_reg[s]  <= 1'b0;
        faulted_reg[s]  <= 1'b0;
        poison_reg[s]   <= 1'b0;
        ent_err_reg[s]  <= 1'b0;
        ent_fail_reg[s] <= 1'b0;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (state_reg[s] == S_FETCH) begin
          fill_cmd_reg[s] <= 2'd0;
          fill_rsp_reg[s] <= 2'd0;
          rd_err_reg[s]   <= 1'b0;
          has_bank_reg[s] <= 1'b0;
          aborted_reg[s]  <= 1'b0;
          faulted_reg[s]  <= 1'b0;
          poison_reg[s]   <= 1'b0;
          ent_err_reg[s]  <= 1'b0;
          ent_fail_reg[s] <= 1'b0;
        end
        if (alloc_go[s]) begin
          has_bank_reg[s] <= 1'b1;
          bank_reg[s]     <= alloc_bank;
        end
        if (fill_go && (fill_slot == s[0]) && rdc_ready) begin
          fill_cmd_reg[s] <= fill_cmd_reg[s] + 2'd1;
        end
        if (rd_rsp_fill && (rd_rsp_slot == s[0]) && valid[s]) begin
          fill_rsp_reg[s] <= fill_rsp_reg[s] + 2'd1;
          if (rdr_err != `RPK_DERR_OK) begin
            rd_err_reg[s] <= 1'b1;
          end
        end
        if (ring_abort[ring_reg[s]] && ((state_reg[s] == S_FETCH) || (state_reg[s] == S_FILL) ||
            (state_reg[s] == S_READY) || (state_reg[s] == S_VAL) || (state_reg[s] == S_SEQ) ||
            ((state_reg[s] == S_WAITREC) && early_reg[s]))) begin
          aborted_reg[s] <= 1'b1;
        end
        if (valid[s] && (state_reg[s] != S_REC) && fault) begin
          faulted_reg[s] <= 1'b1;
        end
        if (((state_reg[s] == S_VAL) || (state_reg[s] == S_SEQ)) && ent_used_reg[s]) begin
          ent_err_reg[s]  <= ent_err_reg[s] || ent_stall;
          ent_fail_reg[s] <= ent_fail_reg[s] || ent_fail;
        end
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
          age_reg[s] <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        end else if (job_end[s]) begin
          age_reg[s] <= {{(AGE_W - 1) {1'b0}}, 1'b1};
        end else if (age_reg[s] != AGE_MAX) begin
          age_reg[s] <= age_reg[s] + 1'b1;
        end
      end
    end
  end

  // held commands
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_hold_reg      <= 1'b0;
      rd_hold_slot_reg <= 1'b0;
      wr_hold_reg      <= 1'b0;
      wr_hold_slot_reg <= 1'b0;
    end else begin
      rd_hold_reg      <= rdc_valid && !rdc_ready;
      rd_hold_slot_reg <= fill_slot;
      wr_hold_reg      <= wrc_valid && !wrc_ready;
      wr_hold_slot_reg <= drain_slot;
    end
  end

  // order pointers
  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      claim_ptr_reg   <= 1'b0;
      head_reg        <= 1'b0;
      turn_reg        <= 1'b0;
      exec_reg        <= 1'b0;
      active_bank_reg <= 1'b0;
    end else begin
      if (claim) begin
        claim_ptr_reg <= !claim_ptr_reg;
      end
      if (rec_ack) begin
        head_reg <= !head_reg;
      end
      if (rec_valid && rec_ready) begin
        turn_reg <= !turn_reg;
      end
      if (start_go) begin
        exec_reg        <= start_slot;
        active_bank_reg <= bank_reg[start_slot];
      end
    end
  end

  // bank roles and scrub
  assign scrub_pick = bank_dirty_reg[0] ? 1'b0 : 1'b1;
  assign scrub_go   = !scrub_active_reg && (|bank_dirty_reg) && !zeroize_busy;
  assign scrub_req  = scrub_go;
  assign scrub_bank = scrub_pick;

  // every job writes inside its layout, so the scrub stops at the layout's end
  assign scrub_last = `RPK_LAY_PUB_LAST;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_busy_reg    <= 2'b00;
      bank_dirty_reg   <= 2'b00;
      scrub_active_reg <= 1'b0;
      scrub_bank_reg   <= 1'b0;
    end else if (abort_clear) begin
      bank_busy_reg  <= 2'b00;
      bank_dirty_reg <= bank_dirty_reg | bank_busy_reg;
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (alloc_go[s]) begin
          bank_busy_reg[alloc_bank] <= 1'b1;
        end
        if (drain_end[s] || skip[s]) begin
          bank_busy_reg[bank_reg[s]]  <= 1'b0;
          bank_dirty_reg[bank_reg[s]] <= 1'b1;
        end
      end
      if (scrub_go) begin
        scrub_active_reg <= 1'b1;
        scrub_bank_reg   <= scrub_pick;
      end else if (scrub_done) begin
        scrub_active_reg <= 1'b0;
        bank_dirty_reg[scrub_bank_reg] <= 1'b0;
      end
    end
  end

  // A validator or sequencer that drops its job on a broken state pair sends no done. The job
  // keeps the arithmetic for the longest command latency, so a command still running cannot
  // meet the next job's first one, and then drains zeros as FAULT.
  assign drop_hit = ((state_reg[exec_reg] == S_VAL) && val_drop) ||
                    ((state_reg[exec_reg] == S_SEQ) && exp_drop);
  assign drop_end = drop_reg && (quiet_reg == {QUIET_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      drop_reg  <= 1'b0;
      quiet_reg <= {QUIET_W{1'b0}};
    end else if (drop_end) begin
      drop_reg <= 1'b0;
    end else if (drop_reg) begin
      quiet_reg <= quiet_reg - 1'b1;
    end else if (drop_hit) begin
      drop_reg  <= 1'b1;
      quiet_reg <= QUIET_COUNT;
    end
  end

  // engine abort: drop both slots once the bus and the arithmetic are quiet, and report the
  // abort done only after both banks are clear, so a job run after it sees free banks
  assign abort_quiet = engine_abort && dma_idle && !arith_busy && !rdc_valid && !wrc_valid;
  assign abort_clear = abort_quiet && !abort_cleared_reg;
  assign engine_abort_done = abort_cleared_reg && !(|bank_dirty_reg) && !scrub_active_reg;

  always @(posedge clk) begin
    if (!rst_n || !engine_abort) begin
      abort_cleared_reg <= 1'b0;
    end else if (abort_clear) begin
      abort_cleared_reg <= 1'b1;
    end
  end
  assign dma_flush = engine_abort;

  assign ent_reserve = 1'b0;
  assign ent_reserve_words = 6'd0;

  genvar rr;
  generate
    for (rr = 0; rr < `RPK_RINGS; rr = rr + 1) begin : gen_busy
      assign ring_busy[rr] = (valid[0] && (ring_reg[0] == rr)) || (valid[1] && (ring_reg[1] == rr));
    end
  endgenerate

  assign fault_state = |mismatch;

  wire unused_bits = ^{load_flags, rd_ar_tag[0], rdr_tag[0], wrr_tag[0]};

endmodule
