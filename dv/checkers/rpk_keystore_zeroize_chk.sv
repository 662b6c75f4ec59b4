`include "rpk_defs.vh"

module rpk_keystore_zeroize_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  acc_en,
    input logic                  acc_we,
    input logic [`RPK_KS_AW-1:0] acc_addr,
    input logic [`RPK_SLOTS-1:0] zeroize_req,
    input logic [`RPK_SLOTS-1:0] clearing
);

  logic [`RPK_SLOTS-1:0] watch_reg;
  int                    count_reg [`RPK_SLOTS];

  // each slot is timed from reset and from every forced request until its sweep ends
  always_ff @(posedge clk) begin
    for (int s = 0; s < `RPK_SLOTS; s++) begin
      if (!rst_n) begin
        watch_reg[s] <= 1'b1;
        count_reg[s] <= 0;
      end else if (zeroize_req[s] && !watch_reg[s]) begin
        watch_reg[s] <= 1'b1;
        count_reg[s] <= 1;
      end else if (watch_reg[s] && !clearing[s]) begin
        watch_reg[s] <= 1'b0;
      end else if (watch_reg[s]) begin
        count_reg[s] <= count_reg[s] + 1;
      end
    end
  end

  a_no_write_while_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) acc_en && acc_we |->
                   !clearing[acc_addr[`RPK_KS_AW-1:`RPK_KS_SLOT_AW]])
  else $error("key store write into a slot that is being cleared");

  generate
    for (genvar s = 0; s < `RPK_SLOTS; s++) begin : gen_slot
      a_zeroize_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
                       watch_reg[s] |-> count_reg[s] <= `RPK_SLOT_ZEROIZE_BOUND)
      else $error("key slot %0d zeroization past its bound", s);
    end
  endgenerate

endmodule

bind rpk_keystore_mem rpk_keystore_zeroize_chk u_keystore_zeroize_chk (.*);
