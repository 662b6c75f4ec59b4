`include "rpk_defs.vh"

module rpk_cpl_props_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort_clear,
    input logic                   engine_abort,
    input logic                   alarm,
    input logic                   rec_valid,
    input logic                   wrc_ready,
    input logic                   rec_slot,
    input logic [`RPK_RING_W-1:0] rec_ring,
    input logic                   wrr_valid,
    input logic [`RPK_SLOT_W-1:0] wrr_tag,
    input logic                   wrr_flush,
    input logic                   cpl_valid,
    input logic [`RPK_RING_W-1:0] cpl_ring,
    input logic                   busy
);

  logic                   out_reg       [0:1];
  logic [`RPK_RING_W-1:0] out_ring_reg  [0:1];
  logic                   out_first_reg;
  logic                   rec_take;
  logic                   rec_resp;
  logic                   rec_counts;
  logic                   resp_slot;
  logic [`RPK_RING_W-1:0] resp_ring;

  assign rec_take  = rec_valid && wrc_ready;
  assign rec_resp  = wrr_valid && wrr_tag[2];
  // a record that the engine abort's flush stopped was not written and counts only under the alarm
  assign rec_counts = rec_resp && (!wrr_flush || !engine_abort || alarm);
  assign resp_slot = wrr_tag[1];
  assign resp_ring = out_ring_reg[resp_slot];

  // each record write from its acceptance to its response
  always_ff @(posedge clk) begin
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

  a_response_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || abort_clear) rec_resp |->
                   out_reg[resp_slot] && (!out_reg[!resp_slot] || (out_first_reg == resp_slot)))
  else $error("record response without its write, or out of order");

  a_completion_per_response :
  assert property (@(posedge clk) disable iff (!rst_n || abort_clear)
                   rec_counts |=> cpl_valid && (cpl_ring == $past(
      resp_ring
  )))
  else $error("record response without its completion, or of another ring");

  a_completion_has_response :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> $past(rec_counts))
  else $error("completion without a record response, or of a record not written");

  // busy from a record's acceptance until its count has reached TAIL
  a_busy_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) out_reg[0] || out_reg[1] || cpl_valid |-> busy)
  else $error("completion writer idle with a record or its count in flight");

endmodule

bind rpk_cpl rpk_cpl_props_chk u_cpl_props_chk (.*);
