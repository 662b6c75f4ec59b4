`include "rpk_defs.vh"

module rpk_order_props_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort_clear,
    input logic                   claim,
    input logic [`RPK_RING_W-1:0] claim_ring,
    input logic [ `RPK_SEQ_W-1:0] claim_seq,
    input logic                   slot_free,
    input logic                   slot_id,
    input logic                   rec_valid,
    input logic                   rec_ready,
    input logic                   rec_slot,
    input logic [`RPK_RING_W-1:0] rec_ring,
    input logic [ `RPK_SEQ_W-1:0] rec_seq
);

  logic                   live_reg  [0:1];
  logic [`RPK_RING_W-1:0] ring_reg  [0:1];
  logic [ `RPK_SEQ_W-1:0] seq_reg   [0:1];
  logic                   first_reg;
  logic                   rec_take;

  assign rec_take = rec_valid && rec_ready;

  // each slot's job from its claim to its record
  always_ff @(posedge clk) begin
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

  a_claim_free :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> slot_free)
  else $error("claim of a slot that is not free");

  a_claim_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> !live_reg[slot_id])
  else $error("claim over a job whose record is not written");

  a_record_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort_clear) rec_take |->
                   live_reg[rec_slot] && (rec_seq == seq_reg[rec_slot]) &&
                   (rec_ring == ring_reg[rec_slot]) &&
                   (!live_reg[!rec_slot] || (first_reg == rec_slot)))
  else $error("completion record out of claim order, repeated or with another job's sequence");

endmodule

bind rpk_job_ctrl rpk_order_props_chk u_order_props_chk (.*);
