`include "rpk_defs.vh"

// Cycles each slot's oldest unmet zeroize request has waited. A request is met when the slot stops
// clearing, or earlier when a younger request added a tail. A request for the whole group during the
// slot's own sweep leaves the older one met at the last word that sweep had before, and a request of
// a slot whose tail is pending leaves it met once the new sweep has passed the tail's words.
module rpk_keystore_wait #(
    parameter CYCLE_W = 16
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic [                 `RPK_SLOTS-1:0] requested,
    input  logic                                   request_all,
    input  logic [                 `RPK_SLOTS-1:0] clearing,
    input  logic [                            1:0] active,
    input  logic [                            1:0] restart,
    input  logic [                            1:0] advance,
    input  logic [                            1:0] tail,
    input  logic [                            3:0] cur,
    input  logic [                            3:0] tail_slot,
    input  logic [    2*`RPK_KS_SLOT_AW-1:0]       word,
    input  logic [    2*`RPK_KS_SLOT_AW-1:0]       last,
    input  logic [    2*`RPK_KS_SLOT_AW-1:0]       tail_len,
    output logic [                 `RPK_SLOTS-1:0] counting,
    output logic [                 `RPK_SLOTS-1:0] by_all,
    output logic [`RPK_SLOTS*CYCLE_W-1:0]          waited
);

  localparam int SAW = `RPK_KS_SLOT_AW;

  for (genvar s = 0; s < `RPK_SLOTS; s++) begin : gen_slot
    localparam int R = s / 4;
    localparam logic [1:0] L = 2'(s % 4);

    logic               later_reg;
    logic               later_all_reg;
    logic [CYCLE_W-1:0] later_waited_reg;
    logic [CYCLE_W-1:0] waited_reg;
    logic               meet_reg;
    logic [    SAW-1:0] meet_at_reg;
    logic               current;
    logic               renew;
    logic               renew_last;
    logic               on_tail;
    logic               met;

    assign current = active[R] && (cur[2*R+:2] == L);
    assign renew = restart[R] && current;
    assign on_tail = requested[s] && tail[R] && (tail_slot[2*R+:2] == L) && !current;
    assign renew_last = renew && advance[R] && (word[SAW*R+:SAW] == last[SAW*R+:SAW]);
    assign met = meet_reg && advance[R] && current && (word[SAW*R+:SAW] == meet_at_reg);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counting[s]   <= 1'b1;
        by_all[s]     <= 1'b1;
        waited_reg    <= '0;
        later_reg     <= 1'b0;
        meet_reg      <= 1'b0;
      end else if (counting[s] && (waited_reg != '0) && !clearing[s]) begin
        // the earlier request is met; a new one in this cycle counts afresh
        counting[s]   <= requested[s];
        by_all[s]     <= request_all;
        waited_reg    <= '0;
        later_reg     <= 1'b0;
        meet_reg      <= 1'b0;
      end else if (counting[s] && met) begin
        by_all[s]  <= later_all_reg;
        waited_reg <= later_waited_reg + 1'b1;
        later_reg  <= 1'b0;
        meet_reg   <= 1'b0;
      end else if (counting[s] && !later_reg && renew_last) begin
        // the older request's last word is swept in this cycle
        by_all[s]  <= request_all;
        waited_reg <= '0;
      end else if (counting[s]) begin
        waited_reg <= waited_reg + 1'b1;
        if (later_reg) begin
          later_waited_reg <= later_waited_reg + 1'b1;
        end else if (renew || on_tail) begin
          later_reg        <= 1'b1;
          later_all_reg    <= request_all;
          later_waited_reg <= '0;
          meet_reg         <= 1'b1;
          meet_at_reg      <= renew ? last[SAW*R+:SAW] : tail_len[SAW*R+:SAW] - 1'b1;
        end
      end else if (requested[s]) begin
        counting[s] <= 1'b1;
        by_all[s]   <= request_all;
        waited_reg  <= '0;
      end
    end

    assign waited[s*CYCLE_W+:CYCLE_W] = waited_reg;
  end

endmodule
