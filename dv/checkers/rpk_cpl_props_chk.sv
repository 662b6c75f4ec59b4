`include "rpk_defs.vh"

module rpk_cpl_props_chk (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   abort_clear,
    input logic                   rec_valid,
    input logic                   wrc_ready,
    input logic                   rec_slot,
    input logic [`RPK_RING_W-1:0] rec_ring,
    input logic                   wrr_valid,
    input logic [`RPK_SLOT_W-1:0] wrr_tag,
    input logic                   cpl_valid,
    input logic [`RPK_RING_W-1:0] cpl_ring
);

  logic                   out_reg       [0:1];
  logic [`RPK_RING_W-1:0] out_ring_reg  [0:1];
  logic                   out_first_reg;
  logic                   rec_take;
  logic                   rec_resp;
  logic                   resp_slot;
  logic [`RPK_RING_W-1:0] resp_ring;

  assign rec_take  = rec_valid && wrc_ready;
  assign rec_resp  = wrr_valid && wrr_tag[2];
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
                   rec_resp |=> cpl_valid && (cpl_ring == $past(
      resp_ring
  )))
  else $error("record response without its completion, or of another ring");

  a_completion_has_response :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid |-> $past(rec_resp))
  else $error("completion without a record response");

endmodule

bind rpk_cpl rpk_cpl_props_chk u_cpl_props_chk (.*);
