`include "rpk_defs.vh"

module rpk_job_drain (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     engine_abort,
    input  wire                     pause,
    input  wire                     head,
    input  wire [              1:0] draining,
    input  wire [              1:0] zero,
    input  wire [              1:0] released,
    input  wire [              1:0] failed,
    input  wire [2*`RPK_STEP_W-1:0] count,
    input  wire [2*`RPK_STEP_W-1:0] dst_count,
    input  wire [2*`RPK_RING_W-1:0] ring,
    input  wire [              1:0] bank,
    input  wire [              1:0] bank_n,
    input  wire [2*`RPK_GATE_W-1:0] gate,
    input  wire [2*`RPK_GATE_W-1:0] gate_n,
    output wire                     wrc_valid,
    input  wire                     wrc_ready,
    output wire [  `RPK_RING_W-1:0] wrc_ring,
    output wire                     wrc_bank,
    output wire                     wrc_bank_n,
    output wire [  `RPK_GATE_W-1:0] wrc_gate,
    output wire [  `RPK_GATE_W-1:0] wrc_gate_n,
    output wire [  `RPK_SLOT_W-1:0] wrc_tag,
    input  wire                     wrr_valid,
    input  wire [              1:0] wrr_err,
    input  wire [  `RPK_SLOT_W-1:0] wrr_tag,
    output wire                     slot,
    output wire [  `RPK_STEP_W-1:0] step,
    output wire                     slot_zero,
    output wire                     take,
    output wire [              1:0] response,
    output wire [              1:0] last,
    output wire [              1:0] finished,
    output wire                     fault_counter,
    output wire                     fault_state
);

  localparam SLOTS = 2;
  localparam GW = `RPK_GATE_W;
  localparam STEP_W = `RPK_STEP_W;
  localparam [STEP_W-1:0] STEP_ONE = 1;

  reg     [STEP_W-1:0] cmd_reg           [0:SLOTS-1];
  reg     [STEP_W-1:0] rsp_reg           [0:SLOTS-1];
  reg     [STEP_W-1:0] cmd_n_reg         [0:SLOTS-1];
  reg     [STEP_W-1:0] rsp_n_reg         [0:SLOTS-1];
  reg     [STEP_W-1:0] cmd_t_reg         [0:SLOTS-1];
  reg     [STEP_W-1:0] rsp_t_reg         [0:SLOTS-1];
  wire    [STEP_W-1:0] cmd_count         [0:SLOTS-1];
  wire    [STEP_W-1:0] rsp_count         [0:SLOTS-1];
  reg                  fault_counter_reg;
  reg                  issued_reg        [0:SLOTS-1];
  reg                  redo_reg          [0:SLOTS-1];
  reg                  early_reg         [0:SLOTS-1];
  reg                  bad_reg           [0:SLOTS-1];
  reg                  hold_reg;
  reg                  hold_slot_reg;
  reg                  issued_n_reg      [0:SLOTS-1];
  reg                  issued_t_reg      [0:SLOTS-1];
  reg                  redo_n_reg        [0:SLOTS-1];
  reg                  early_n_reg       [0:SLOTS-1];
  reg                  bad_n_reg         [0:SLOTS-1];
  reg                  hold_n_reg;
  reg                  hold_slot_n_reg;
  reg                  fault_state_reg;

  wire    [ SLOTS-1:0] total_last;
  wire    [ SLOTS-1:0] none;
  wire    [ SLOTS-1:0] dst_sent;
  wire                 pick;
  wire                 go;
  wire                 slot_open;
  wire    [ SLOTS-1:0] count_bad;
  wire    [ SLOTS-1:0] mark_bad;
  wire    [ SLOTS-1:0] issued;
  wire                 hold;

  integer              s;

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_slot
      // a rewrite sends the destination only
      wire [STEP_W-1:0] dst = dst_count[g*STEP_W+:STEP_W];
      wire [STEP_W-1:0] total = zero[g] ? dst : count[g*STEP_W+:STEP_W];
      wire open_gate = gate[g*GW+:GW] == `RPK_GATE_OPEN;

      assign none[g] = total == {STEP_W{1'b0}};
      assign dst_sent[g] = (cmd_count[g] < dst) || (rsp_count[g] >= dst);
      assign total_last[g] = cmd_count[g] == total - STEP_ONE;
      assign response[g] = draining[g] && wrr_valid && !wrr_tag[2] && (wrr_tag[1] == g);
      assign last[g] = response[g] && (rsp_count[g] == total - STEP_ONE);
      // each count is held true, complemented and true again, and read through a vote
      assign cmd_count[g] = (cmd_reg[g] & ~cmd_n_reg[g]) | (cmd_reg[g] & cmd_t_reg[g]) |
          (~cmd_n_reg[g] & cmd_t_reg[g]);
      assign rsp_count[g] = (rsp_reg[g] & ~rsp_n_reg[g]) | (rsp_reg[g] & rsp_t_reg[g]) |
          (~rsp_n_reg[g] & rsp_t_reg[g]);
      assign count_bad[g] = (cmd_reg[g] != ~cmd_n_reg[g]) || (cmd_reg[g] != cmd_t_reg[g]) ||
          (rsp_reg[g] != ~rsp_n_reg[g]) || (rsp_reg[g] != rsp_t_reg[g]);
      // the issued mark still ends the zero rewrite after the alarm, so it is voted
      assign issued[g] = (issued_reg[g] & ~issued_n_reg[g]) | (issued_reg[g] & issued_t_reg[g]) |
          (~issued_n_reg[g] & issued_t_reg[g]);
      assign mark_bad[g] = (issued_reg[g] == issued_n_reg[g]) ||
          (issued_reg[g] != issued_t_reg[g]) || (redo_reg[g] == redo_n_reg[g]) ||
          (early_reg[g] == early_n_reg[g]) || (bad_reg[g] == bad_n_reg[g]);
      // A fault rewrites the destination when beats went out before it, because the alarm's
      // flush may have dropped them, and a failed check on the way out rewrites an open one.
      // A job without a destination writes nothing and ends at once.
      assign finished[g] = (draining[g] && none[g]) || (last[g] && !(released[g] &&
          ((failed[g] && early_reg[g]) ||
           (open_gate && ((wrr_err == `RPK_DERR_INTEGRITY) || redo_reg[g] || failed[g])))));
    end
  endgenerate

  // the commands of one slot back to back, the older slot first
  assign pick = draining[head] ? head : !head;
  // a command is held only while both copies of the mark say so
  assign hold = hold_reg && !hold_n_reg;
  assign slot = hold ? hold_slot_reg : pick;
  // The pair waits for the responses of the destination and goes out with its strobes off when
  // a destination write failed, so memory keeps the old pair whenever the job fails.
  assign go = draining[slot] && !none[slot] && !issued[slot] && !engine_abort && !pause &&
      dst_sent[slot];
  assign slot_zero = zero[slot];
  assign step = cmd_count[slot];
  assign slot_open = released[slot] && !failed[slot] && !bad_reg[slot];

  // an engine abort flushes the dma engine, so a presented command may be withdrawn
  assign wrc_valid = hold ? !engine_abort : go;
  assign take = wrc_valid && wrc_ready;
  assign wrc_ring = slot ? ring[`RPK_RING_W+:`RPK_RING_W] : ring[0+:`RPK_RING_W];
  assign wrc_bank = bank[slot];
  assign wrc_bank_n = bank_n[slot];
  assign wrc_gate = slot_open ? (slot ? gate[GW+:GW] : gate[0+:GW]) : `RPK_GATE_SHUT;
  assign wrc_gate_n = slot_open ? (slot ? gate_n[GW+:GW] : gate_n[0+:GW]) : ~`RPK_GATE_SHUT;
  assign wrc_tag = {1'b0, slot, slot_zero};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        cmd_reg[s]    <= {STEP_W{1'b0}};
        cmd_n_reg[s] <= ~({STEP_W{1'b0}});
        cmd_t_reg[s] <= {STEP_W{1'b0}};
        rsp_reg[s]    <= {STEP_W{1'b0}};
        rsp_n_reg[s] <= ~({STEP_W{1'b0}});
        rsp_t_reg[s] <= {STEP_W{1'b0}};
        issued_reg[s] <= 1'b0;
        redo_reg[s]   <= 1'b0;
        early_reg[s]  <= 1'b0;
        bad_reg[s]    <= 1'b0;
        issued_n_reg[s] <= 1'b1;
        issued_t_reg[s] <= 1'b0;
        redo_n_reg[s]   <= 1'b1;
        early_n_reg[s]  <= 1'b1;
        bad_n_reg[s]    <= 1'b1;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (!draining[s] || last[s]) begin
          cmd_reg[s]    <= {STEP_W{1'b0}};
          cmd_n_reg[s] <= ~({STEP_W{1'b0}});
          cmd_t_reg[s] <= {STEP_W{1'b0}};
          rsp_reg[s]    <= {STEP_W{1'b0}};
          rsp_n_reg[s] <= ~({STEP_W{1'b0}});
          rsp_t_reg[s] <= {STEP_W{1'b0}};
          issued_reg[s] <= 1'b0;
          redo_reg[s]   <= 1'b0;
          early_reg[s]  <= 1'b0;
          bad_reg[s]    <= 1'b0;
          issued_n_reg[s] <= 1'b1;
          issued_t_reg[s] <= 1'b0;
          redo_n_reg[s]   <= 1'b1;
          early_n_reg[s]  <= 1'b1;
          bad_n_reg[s]    <= 1'b1;
        end else begin
          if (take && (slot == s[0]) && !failed[s]) begin
            early_reg[s]   <= 1'b1;
            early_n_reg[s] <= 1'b0;
          end
          if (take && (slot == s[0])) begin
            cmd_reg[s]   <= cmd_count[s] + STEP_ONE;
            cmd_n_reg[s] <= ~(cmd_count[s] + STEP_ONE);
            cmd_t_reg[s] <= cmd_count[s] + STEP_ONE;
            if (total_last[s]) begin
              issued_reg[s]   <= 1'b1;
              issued_n_reg[s] <= 1'b0;
              issued_t_reg[s] <= 1'b1;
            end
          end
          if (response[s]) begin
            rsp_reg[s]   <= rsp_count[s] + STEP_ONE;
            rsp_n_reg[s] <= ~(rsp_count[s] + STEP_ONE);
            rsp_t_reg[s] <= rsp_count[s] + STEP_ONE;
            if (wrr_err == `RPK_DERR_INTEGRITY) begin
              redo_reg[s]   <= 1'b1;
              redo_n_reg[s] <= 1'b0;
            end
            if (wrr_err != `RPK_DERR_OK) begin
              bad_reg[s]   <= 1'b1;
              bad_n_reg[s] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg        <= 1'b0;
      hold_n_reg      <= 1'b1;
      hold_slot_reg   <= 1'b0;
      hold_slot_n_reg <= 1'b1;
    end else begin
      hold_reg        <= wrc_valid && !wrc_ready;
      hold_n_reg      <= !(wrc_valid && !wrc_ready);
      hold_slot_reg   <= slot;
      hold_slot_n_reg <= !slot;
    end
  end

  // the slot marks and the held command agree with their complements
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_state_reg <= 1'b0;
    end else begin
      fault_state_reg <= (|mark_bad) || (hold_reg == hold_n_reg) ||
          (hold_slot_reg == hold_slot_n_reg);
    end
  end

  assign fault_state = fault_state_reg;

  // the copies of every count agree
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_counter_reg <= 1'b0;
    end else begin
      fault_counter_reg <= |count_bad;
    end
  end

  assign fault_counter = fault_counter_reg;

  wire unused_tag = wrr_tag[0];

endmodule
