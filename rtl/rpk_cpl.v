`include "rpk_defs.vh"

module rpk_cpl (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   abort_clear,
    input  wire                   engine_abort,
    input  wire                   alarm,
    input  wire                   rec_valid,
    output wire                   rec_ready,
    input  wire                   rec_slot,
    input  wire [`RPK_RING_W-1:0] rec_ring,
    input  wire [ `RPK_SEQ_W-1:0] rec_seq,
    input  wire [           31:0] rec_tag,
    input  wire [ `RPK_ERR_W-1:0] rec_code,
    input  wire [`RPK_AXI_AW-1:0] rec_addr,
    input  wire                   rec_irq,
    output wire                   rec_ack,
    output wire                   rec_ack_slot,
    output wire                   wrc_valid,
    input  wire                   wrc_ready,
    output wire [`RPK_RING_W-1:0] wrc_ring,
    output wire [`RPK_AXI_AW-1:0] wrc_addr,
    output wire [           12:0] wrc_bytes,
    output wire [`RPK_AXI_DW-1:0] wrc_record,
    output wire [`RPK_SLOT_W-1:0] wrc_tag,
    input  wire                   wrr_valid,
    input  wire [            1:0] wrr_err,
    input  wire [`RPK_SLOT_W-1:0] wrr_tag,
    input  wire                   wrr_flush,
    output wire                   cpl_valid,
    output wire [`RPK_RING_W-1:0] cpl_ring,
    output wire [ `RPK_ERR_W-1:0] cpl_code,
    output wire                   cpl_irq_done,
    output wire                   cpl_irq_error,
    output wire                   busy,
    output wire                   fault_state
);

  localparam SLOTS = 2;
  localparam [12:0] RECORD_BYTES = `RPK_AXI_SW;

  reg                       pending_reg     [0:SLOTS-1];
  reg                       pending_n_reg   [0:SLOTS-1];
  reg     [`RPK_RING_W-1:0] ring_reg        [0:SLOTS-1];
  reg     [ `RPK_ERR_W-1:0] code_reg        [0:SLOTS-1];
  reg                       irq_reg         [0:SLOTS-1];

  reg                       out_valid_reg;
  reg                       out_valid_n_reg;
  reg                       fault_state_reg;
  reg     [`RPK_RING_W-1:0] out_ring_reg;
  reg     [ `RPK_ERR_W-1:0] out_code_reg;
  reg                       out_done_reg;
  reg                       out_error_reg;

  wire                      ack;
  wire                      ack_slot;
  wire                      ack_ok;
  wire                      ack_count;
  wire                      marks_bad;
  reg     [`RPK_AXI_DW-1:0] record;

  integer                   s;

  // record layout
  always @(*) begin
    record = {`RPK_AXI_DW{1'b0}};
    record[`RPK_CPL_DONE] = 1'b1;
    record[`RPK_CPL_ERR] = rec_code;
    record[`RPK_CPL_SEQ] = rec_seq;
    record[`RPK_CPL_TAG] = rec_tag;
  end

  assign wrc_valid = rec_valid;
  assign rec_ready = wrc_ready;
  assign wrc_ring = rec_ring;
  assign wrc_addr = rec_addr;
  assign wrc_bytes = RECORD_BYTES;
  assign wrc_record = record;
  assign wrc_tag = {1'b1, rec_slot, 1'b0};

  assign ack = wrr_valid && wrr_tag[2];
  assign ack_slot = wrr_tag[1];
  assign ack_ok = wrr_err == `RPK_DERR_OK;

  // A record whose beat the engine abort's flush stopped was not written and is not counted.
  // Under the alarm every record taken counts, as CPL_BUS when it was lost, and so does one
  // flushed outside an abort, since only a fault can do that and the alarm follows.
  assign ack_count = ack && pending_reg[ack_slot] && (!wrr_flush || !engine_abort || alarm);

  // records taken and not answered, each mark with its complement
  always @(posedge clk) begin
    if (!rst_n || abort_clear) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        pending_reg[s]   <= 1'b0;
        pending_n_reg[s] <= 1'b1;
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (rec_valid && wrc_ready && (rec_slot == s[0])) begin
          pending_reg[s]   <= 1'b1;
          pending_n_reg[s] <= 1'b0;
        end else if (ack && (ack_slot == s[0])) begin
          pending_reg[s]   <= 1'b0;
          pending_n_reg[s] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (rec_valid && wrc_ready && (rec_slot == s[0])) begin
        ring_reg[s] <= rec_ring;
        code_reg[s] <= rec_code;
        irq_reg[s]  <= rec_irq;
      end
    end
  end

  // counters, TAIL and interrupts, one record a cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg   <= 1'b0;
      out_valid_n_reg <= 1'b1;
    end else begin
      out_valid_reg   <= ack_count;
      out_valid_n_reg <= !ack_count;
    end
  end

  // copies that disagree are a state fault, flagged a cycle later
  assign marks_bad = (pending_reg[0] == pending_n_reg[0]) || (pending_reg[1] == pending_n_reg[1]) ||
      (out_valid_reg == out_valid_n_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_state_reg <= 1'b0;
    end else begin
      fault_state_reg <= marks_bad;
    end
  end

  always @(posedge clk) begin
    out_ring_reg  <= ring_reg[ack_slot];
    out_code_reg  <= ack_ok ? code_reg[ack_slot] : `RPK_ERR_CPL_BUS;
    out_done_reg  <= ack_ok && irq_reg[ack_slot];
    out_error_reg <= !ack_ok || (code_reg[ack_slot] != `RPK_ERR_OK);
  end

  assign rec_ack = ack;
  assign rec_ack_slot = ack_slot;
  assign cpl_valid = out_valid_reg;
  assign cpl_ring = out_ring_reg;
  assign cpl_code = out_code_reg;
  assign cpl_irq_done = out_done_reg;
  assign cpl_irq_error = out_error_reg;
  assign fault_state = fault_state_reg;

  // a record is in flight until its count has reached TAIL, by either rail
  assign busy = pending_reg[0] || !pending_n_reg[0] || pending_reg[1] || !pending_n_reg[1] ||
      out_valid_reg || !out_valid_n_reg;

  wire unused_tag = wrr_tag[0];

endmodule
