`include "rpk_defs.vh"

module rpk_job_table (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     abort_clear,
    input  wire                     engine_abort,
    input  wire [   `RPK_RINGS-1:0] ring_abort,
    input  wire                     alarm,
    // claim and load
    input  wire                     claim,
    input  wire                     claim_sweep,
    input  wire                     claim_slot,
    input  wire                     load,
    input  wire [   `RPK_ERR_W-1:0] load_err,
    input  wire [2*`RPK_RING_W-1:0] ring,
    input  wire [ 2*`RPK_AGE_W-1:0] age,
    input  wire                     head,
    output wire [              1:0] valid,
    output wire [              1:0] live,
    output wire [              1:0] fetching,
    // fill
    input  wire                     bank_avail,
    input  wire                     alloc_bank,
    output wire [              1:0] alloc_go,
    output wire [              1:0] bank,
    output wire [              1:0] bank_n,
    input  wire [              1:0] fill_hazard,
    output wire [              1:0] fill_open,
    input  wire [              1:0] fill_issued,
    input  wire [              1:0] fill_done,
    input  wire [              1:0] fill_held,
    input  wire [              1:0] fill_quiet,
    input  wire [ 2*`RPK_AGE_W-1:0] fill_time,
    input  wire [              1:0] read_err,
    // arithmetic
    output wire                     arith_busy,
    output wire [              1:0] can_start,
    input  wire                     start_go,
    input  wire                     start_slot,
    input  wire                     start_entropy,
    input  wire                     exec_slot,
    output wire [              1:0] validating,
    output wire [              1:0] sequencing,
    output wire [              1:0] job_end,
    input  wire                     val_done,
    input  wire [   `RPK_ERR_W-1:0] val_err,
    input  wire                     val_poison,
    input  wire                     seq_done,
    input  wire [  `RPK_GATE_W-1:0] seq_gate,
    input  wire [  `RPK_GATE_W-1:0] seq_gate_n,
    input  wire [   `RPK_ERR_W-1:0] seq_err,
    input  wire                     key_err,
    output wire                     release_open,
    // entropy
    output wire [              1:0] ent_used,
    input  wire                     ent_reserved,
    input  wire                     ent_stall,
    input  wire                     ent_fail,
    // drain
    input  wire                     write_hold,
    output wire [              1:0] draining,
    output wire [              1:0] zero,
    output wire [              1:0] released,
    output wire [              1:0] failed,
    output wire [2*`RPK_GATE_W-1:0] gate,
    output wire [2*`RPK_GATE_W-1:0] gate_n,
    input  wire [              1:0] drain_rsp,
    input  wire [              1:0] drain_last,
    input  wire [              1:0] drain_end,
    input  wire [ 2*`RPK_AGE_W-1:0] drain_time,
    input  wire [              1:0] wrr_err,
    output wire [              1:0] release_banks,
    // completion
    input  wire                     turn,
    output wire                     rec_valid,
    input  wire                     rec_ready,
    output wire [   `RPK_ERR_W-1:0] rec_code,
    input  wire                     rec_ack,
    input  wire                     rec_ack_slot,
    output wire                     fault_state,
    output wire                     fault_gate
);

  localparam SLOTS = 2;
  localparam AGE_W = `RPK_AGE_W;
  localparam GW = `RPK_GATE_W;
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
  localparam [AGE_W-1:0] DECFAIL_ISSUE = `RPK_T_DECFAIL - `RPK_WR_AW_DELAY;

  // slot context
  reg     [         SW-1:0] state_reg       [0:SLOTS-1];
  reg     [         SW-1:0] state_n_reg     [0:SLOTS-1];
  reg     [ `RPK_ERR_W-1:0] code_reg        [0:SLOTS-1];
  reg                       nowait_reg      [0:SLOTS-1];
  reg                       early_reg       [0:SLOTS-1];
  reg                       has_bank_reg    [0:SLOTS-1];
  reg                       bank_reg        [0:SLOTS-1];
  reg                       bank_n_reg       [0:SLOTS-1];
  reg                       aborted_reg     [0:SLOTS-1];
  reg                       faulted_reg     [0:SLOTS-1];
  reg                       poison_reg      [0:SLOTS-1];
  reg                       key_err_reg     [0:SLOTS-1];
  reg                       ent_used_reg    [0:SLOTS-1];
  reg                       ent_err_reg     [0:SLOTS-1];
  reg                       ent_fail_reg    [0:SLOTS-1];
  reg     [ `RPK_ERR_W-1:0] val_err_reg     [0:SLOTS-1];
  reg     [         GW-1:0] gate_reg        [0:SLOTS-1];
  reg     [         GW-1:0] gate_n_reg      [0:SLOTS-1];
  reg                       dst_live_reg    [0:SLOTS-1];
  reg                       ent_waiting_reg;

  // complements of the slot fields
  reg     [ `RPK_ERR_W-1:0] code_n_reg       [0:SLOTS-1];
  reg                       has_bank_n_reg   [0:SLOTS-1];
  reg                       aborted_n_reg    [0:SLOTS-1];
  reg                       poison_n_reg     [0:SLOTS-1];
  reg                       key_err_n_reg    [0:SLOTS-1];
  reg                       ent_used_n_reg   [0:SLOTS-1];
  reg                       ent_err_n_reg    [0:SLOTS-1];
  reg                       ent_fail_n_reg   [0:SLOTS-1];
  reg     [ `RPK_ERR_W-1:0] val_err_n_reg    [0:SLOTS-1];
  reg                       dst_live_n_reg   [0:SLOTS-1];
  reg                       fault_field_reg;

  // per-slot decisions
  wire    [      SLOTS-1:0] in_order;
  wire    [      SLOTS-1:0] fill_order;
  wire    [      SLOTS-1:0] halted;
  wire    [      SLOTS-1:0] rec_ready_slot;
  wire    [      SLOTS-1:0] skip;
  wire    [      SLOTS-1:0] mismatch;
  wire    [      SLOTS-1:0] field_bad;
  wire    [ `RPK_ERR_W-1:0] release_code;
  wire                      release_protocol;
  reg                       fault_gate_reg;
  wire    [         GW-1:0] release_gate;
  wire    [         GW-1:0] release_gate_n;
  wire    [`RPK_RING_W-1:0] ring_of         [0:SLOTS-1];

  integer                   s;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      localparam OTHER = 1 - g;

      assign valid[g] = state_reg[g] != S_EMPTY;
      assign live[g] = dst_live_reg[g];
      assign fetching[g] = state_reg[g] == S_FETCH;
      assign validating[g] = state_reg[g] == S_VAL;
      assign sequencing[g] = state_reg[g] == S_SEQ;
      assign zero[g] = state_reg[g] == S_ZERO;
      assign bank[g] = bank_reg[g];
      assign bank_n[g] = bank_n_reg[g];
      assign gate[g*GW+:GW] = gate_reg[g];
      assign gate_n[g*GW+:GW] = gate_n_reg[g];
      assign ent_used[g] = ent_used_reg[g];
      assign in_order[g] = (head == g) ||
          ((state_reg[OTHER] != S_FETCH) && (state_reg[OTHER] != S_FILL) &&
           (state_reg[OTHER] != S_READY));
      assign fill_order[g] = (head == g) ||
          ((state_reg[OTHER] != S_FETCH) && (state_reg[OTHER] != S_FILL));
      assign alloc_go[g] = (state_reg[g] == S_FILL) && !has_bank_reg[g] && bank_avail &&
          fill_order[g] && !faulted_reg[g];
      assign fill_open[g] = (state_reg[g] == S_FILL) && has_bank_reg[g] && fill_order[g] &&
          !fill_hazard[g] && !faulted_reg[g];
      assign can_start[g] = (state_reg[g] == S_READY) && fill_done[g] &&
          (age[g*AGE_W+:AGE_W] >= fill_time[g*AGE_W+:AGE_W]) && in_order[g] && !arith_busy &&
          !engine_abort && !aborted_reg[g] && !faulted_reg[g] && !alarm;
      assign skip[g] = (state_reg[g] == S_READY) && fill_done[g] && aborted_reg[g] && !engine_abort &&
          !faulted_reg[g];
      // after the alarm a job stops its fill and sends zeros over its destination from its bank
      assign halted[g] = (state_reg[g] == S_READY) && fill_quiet[g] && faulted_reg[g];
      assign rec_ready_slot[g] = (state_reg[g] == S_WAITREC) && (turn == g) && !engine_abort &&
          !write_hold &&
          (nowait_reg[g] || faulted_reg[g] || (early_reg[g] ? (age[g*AGE_W+:AGE_W] >= DECFAIL_ISSUE) :
                             (age[g*AGE_W+:AGE_W] >= drain_time[g*AGE_W+:AGE_W])));
      assign mismatch[g] = state_reg[g] != ~state_n_reg[g];
      assign field_bad[g] = (code_reg[g] != ~code_n_reg[g]) ||
          (val_err_reg[g] != ~val_err_n_reg[g]) || (bank_reg[g] == bank_n_reg[g]) ||
          (has_bank_reg[g] == has_bank_n_reg[g]) || (aborted_reg[g] == aborted_n_reg[g]) ||
          (poison_reg[g] == poison_n_reg[g]) || (key_err_reg[g] == key_err_n_reg[g]) ||
          (ent_used_reg[g] == ent_used_n_reg[g]) || (ent_err_reg[g] == ent_err_n_reg[g]) ||
          (ent_fail_reg[g] == ent_fail_n_reg[g]) || (dst_live_reg[g] == dst_live_n_reg[g]);
      assign job_end[g] = ((state_reg[g] == S_SEQ) && seq_done) ||
          (((state_reg[g] == S_VAL) || (state_reg[g] == S_SEQ)) && alarm);
      assign draining[g] = (state_reg[g] == S_DRAIN) || (state_reg[g] == S_ZERO);
      assign released[g] = state_reg[g] == S_DRAIN;
      assign failed[g] = faulted_reg[g] || alarm;
      assign release_banks[g] = (drain_end[0] && (bank_reg[0] == g)) ||
          (drain_end[1] && (bank_reg[1] == g)) || (skip[0] && (bank_reg[0] == g)) ||
          (skip[1] && (bank_reg[1] == g));
    end
  endgenerate

  assign ring_of[0] = ring[0+:`RPK_RING_W];
  assign ring_of[1] = ring[`RPK_RING_W+:`RPK_RING_W];

  // the sequencer's done frees the arithmetic for the next validator
  assign arith_busy = (((state_reg[0] == S_VAL) || (state_reg[0] == S_SEQ)) && !job_end[0]) ||
                      (((state_reg[1] == S_VAL) || (state_reg[1] == S_SEQ)) && !job_end[1]);

  // release decision
  rpk_job_release u_release (
      .fault     (faulted_reg[exec_slot] || alarm),
      .aborted   (aborted_reg[exec_slot] || ring_abort[ring_of[exec_slot]]),
      .read_err  (read_err[exec_slot]),
      .val_err   (val_err_reg[exec_slot]),
      .key_err   (key_err_reg[exec_slot] || key_err),
      .ent_stall (ent_err_reg[exec_slot]),
      .ent_fail  (ent_fail_reg[exec_slot]),
      .poison    (poison_reg[exec_slot]),
      .seq_gate  (seq_gate),
      .seq_gate_n(seq_gate_n),
      .seq_err   (seq_err),
      .code      (release_code),
      .gate      (release_gate),
      .gate_n    (release_gate_n),
      .protocol  (release_protocol)
  );
  assign release_open = release_code == `RPK_ERR_OK;

  // a sequencer pair that is no code at the job's end is a gate fault
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_gate_reg <= 1'b0;
    end else begin
      fault_gate_reg <= seq_done && (state_reg[exec_slot] == S_SEQ) && release_protocol;
    end
  end

  assign fault_gate = fault_gate_reg;

  // completion request
  assign rec_valid = rec_ready_slot[turn];
  assign rec_code = faulted_reg[turn] ? `RPK_ERR_FAULT :
                    aborted_reg[turn] ? `RPK_ERR_ABORTED : code_reg[turn];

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
            if (claim && (claim_slot == s[0])) begin
              state_reg[s]   <= S_FETCH;
              state_n_reg[s] <= ~S_FETCH;
            end
          end
          S_FETCH: begin
            if (load && (claim_slot != s[0])) begin
              state_reg[s]   <= (load_err == `RPK_ERR_OK) ? S_FILL : S_WAITREC;
              state_n_reg[s] <= (load_err == `RPK_ERR_OK) ? ~S_FILL : ~S_WAITREC;
            end
          end
          S_FILL: begin
            if (fill_issued[s] || (faulted_reg[s] && !fill_held[s])) begin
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
            end else if (halted[s]) begin
              state_reg[s]   <= has_bank_reg[s] ? S_DRAIN : S_WAITREC;
              state_n_reg[s] <= has_bank_reg[s] ? ~S_DRAIN : ~S_WAITREC;
            end
          end
          S_VAL: begin
            if (job_end[s]) begin
              state_reg[s]   <= engine_abort ? S_DEAD : S_DRAIN;
              state_n_reg[s] <= engine_abort ? ~S_DEAD : ~S_DRAIN;
            end else if (val_done) begin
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
            if (drain_end[s]) begin
              state_reg[s]   <= S_WAITREC;
              state_n_reg[s] <= ~S_WAITREC;
            end else if (drain_last[s]) begin
              state_reg[s]   <= S_ZERO;
              state_n_reg[s] <= ~S_ZERO;
            end
          end
          S_WAITREC: begin
            if (rec_valid && rec_ready && (turn == s[0])) begin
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

  // slot control fields, the ones that decide a result held with their complements
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        nowait_reg[s]     <= 1'b0;
        dst_live_reg[s]   <= 1'b0;
        dst_live_n_reg[s] <= 1'b1;
        code_reg[s]       <= `RPK_ERR_OK;
        code_n_reg[s]     <= ~`RPK_ERR_OK;
        early_reg[s]      <= 1'b0;
        ent_used_reg[s]   <= 1'b0;
        ent_used_n_reg[s] <= 1'b1;
        gate_reg[s]       <= `RPK_GATE_SHUT;
        gate_n_reg[s]     <= ~`RPK_GATE_SHUT;
        val_err_reg[s]    <= `RPK_ERR_OK;
        val_err_n_reg[s]  <= ~`RPK_ERR_OK;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (claim && (claim_slot == s[0])) begin
          nowait_reg[s]     <= claim_sweep;
          dst_live_reg[s]   <= 1'b0;
          dst_live_n_reg[s] <= 1'b1;
          code_reg[s]       <= `RPK_ERR_OK;
          code_n_reg[s]     <= ~`RPK_ERR_OK;
        end
        if (load && (claim_slot != s[0]) && (state_reg[s] == S_FETCH)) begin
          code_reg[s] <= load_err;
          code_n_reg[s] <= ~load_err;
          early_reg[s] <= load_err != `RPK_ERR_OK;
          dst_live_reg[s] <= load_err == `RPK_ERR_OK;
          dst_live_n_reg[s] <= load_err != `RPK_ERR_OK;
          ent_used_reg[s] <= 1'b0;
          ent_used_n_reg[s] <= 1'b1;
          gate_reg[s] <= `RPK_GATE_SHUT;
          gate_n_reg[s] <= ~`RPK_GATE_SHUT;
        end
        if (skip[s]) begin
          nowait_reg[s]     <= 1'b1;
          dst_live_reg[s]   <= 1'b0;
          dst_live_n_reg[s] <= 1'b1;
        end
        if (start_go && (start_slot == s[0])) begin
          ent_used_reg[s]   <= start_entropy;
          ent_used_n_reg[s] <= !start_entropy;
        end

        // release
        if (job_end[s]) begin
          gate_reg[s]   <= release_gate;
          gate_n_reg[s] <= release_gate_n;
          code_reg[s]   <= release_code;
          code_n_reg[s] <= ~release_code;
        end
        if ((state_reg[s] == S_VAL) && val_done) begin
          val_err_reg[s]   <= val_err;
          val_err_n_reg[s] <= ~val_err;
        end

        // write errors
        if (drain_rsp[s] && (code_reg[s] == `RPK_ERR_OK)) begin
          if (wrr_err == `RPK_DERR_INTEGRITY) begin
            code_reg[s]   <= `RPK_ERR_INTEGRITY;
            code_n_reg[s] <= ~`RPK_ERR_INTEGRITY;
          end else if (wrr_err != `RPK_DERR_OK) begin
            code_reg[s]   <= `RPK_ERR_WRITE_BUS;
            code_n_reg[s] <= ~`RPK_ERR_WRITE_BUS;
          end
        end
        if (drain_end[s]) begin
          dst_live_reg[s]   <= 1'b0;
          dst_live_n_reg[s] <= 1'b1;
        end
      end
    end
  end

  // errors and flags
  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        has_bank_reg[s]   <= 1'b0;
        has_bank_n_reg[s] <= 1'b1;
        bank_reg[s]       <= 1'b0;
        bank_n_reg[s]     <= 1'b1;
        aborted_reg[s]    <= 1'b0;
        aborted_n_reg[s]  <= 1'b1;
        faulted_reg[s]    <= 1'b0;
        poison_reg[s]     <= 1'b0;
        poison_n_reg[s]   <= 1'b1;
        key_err_reg[s]    <= 1'b0;
        key_err_n_reg[s]  <= 1'b1;
        ent_err_reg[s]    <= 1'b0;
        ent_err_n_reg[s]  <= 1'b1;
        ent_fail_reg[s]   <= 1'b0;
        ent_fail_n_reg[s] <= 1'b1;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (state_reg[s] == S_FETCH) begin
          has_bank_reg[s]   <= 1'b0;
          has_bank_n_reg[s] <= 1'b1;
          aborted_reg[s]    <= 1'b0;
          aborted_n_reg[s]  <= 1'b1;
          faulted_reg[s]    <= 1'b0;
          poison_reg[s]     <= 1'b0;
          poison_n_reg[s]   <= 1'b1;
          key_err_reg[s]    <= 1'b0;
          key_err_n_reg[s]  <= 1'b1;
          ent_err_reg[s]    <= 1'b0;
          ent_err_n_reg[s]  <= 1'b1;
          ent_fail_reg[s]   <= 1'b0;
          ent_fail_n_reg[s] <= 1'b1;
        end
        if (alloc_go[s]) begin
          has_bank_reg[s]   <= 1'b1;
          has_bank_n_reg[s] <= 1'b0;
          bank_reg[s]       <= alloc_bank;
          bank_n_reg[s]     <= !alloc_bank;
        end
        if (ring_abort[ring_of[s]] && ((state_reg[s] == S_FETCH) || (state_reg[s] == S_FILL) ||
            (state_reg[s] == S_READY) || (state_reg[s] == S_VAL) || (state_reg[s] == S_SEQ) ||
            ((state_reg[s] == S_WAITREC) && early_reg[s]))) begin
          aborted_reg[s]   <= 1'b1;
          aborted_n_reg[s] <= 1'b0;
        end
        if (valid[s] && (state_reg[s] != S_REC) && alarm) begin
          faulted_reg[s] <= 1'b1;
        end
        if ((state_reg[s] == S_VAL) && val_done && val_poison) begin
          poison_reg[s]   <= 1'b1;
          poison_n_reg[s] <= 1'b0;
        end
        if (((state_reg[s] == S_VAL) || (state_reg[s] == S_SEQ)) && (exec_slot == s[0]) &&
            key_err) begin
          key_err_reg[s]   <= 1'b1;
          key_err_n_reg[s] <= 1'b0;
        end
        if (((state_reg[s] == S_VAL) || (state_reg[s] == S_SEQ)) && ent_used_reg[s]) begin
          ent_err_reg[s]    <= ent_err_reg[s] || ent_stall;
          ent_err_n_reg[s]  <= ent_err_n_reg[s] && !ent_stall;
          ent_fail_reg[s]   <= ent_fail_reg[s] || (ent_fail && ent_waiting_reg);
          ent_fail_n_reg[s] <= ent_fail_n_reg[s] && !(ent_fail && ent_waiting_reg);
        end
      end
    end
  end

  // a field equal to its complement is a state fault, flagged a cycle later
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_field_reg <= 1'b0;
    end else begin
      fault_field_reg <= |field_bad;
    end
  end

  // a repeated word fails the job only while it waits for words
  always @(posedge clk) begin
    if (!rst_n) begin
      ent_waiting_reg <= 1'b0;
    end else begin
      ent_waiting_reg <= ent_reserved;
    end
  end

  assign fault_state = (|mismatch) || fault_field_reg;

endmodule
