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

  localparam int CYCLE_W = 16;

  logic [        `RPK_SLOTS-1:0] counting;
  logic [        `RPK_SLOTS-1:0] unused_by_all;
  logic [`RPK_SLOTS*CYCLE_W-1:0] waited;

  // each slot is timed from reset and from every forced request until the request is met
  rpk_keystore_wait #(
      .CYCLE_W(CYCLE_W)
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .requested  (zeroize_req),
      .request_all(1'b0),
      .clearing   (clearing),
      .active     ({gen_ram[1].active_reg, gen_ram[0].active_reg}),
      .restart    ({gen_ram[1].restart, gen_ram[0].restart}),
      .advance    ({gen_ram[1].advance, gen_ram[0].advance}),
      .tail       ({gen_ram[1].tail_reg, gen_ram[0].tail_reg}),
      .cur        ({gen_ram[1].cur_reg, gen_ram[0].cur_reg}),
      .tail_slot  ({gen_ram[1].tail_slot_reg, gen_ram[0].tail_slot_reg}),
      .word       ({gen_ram[1].word_reg, gen_ram[0].word_reg}),
      .last       ({gen_ram[1].last_reg, gen_ram[0].last_reg}),
      .tail_len   ({gen_ram[1].tail_len_reg, gen_ram[0].tail_len_reg}),
      .counting   (counting),
      .by_all     (unused_by_all),
      .waited     (waited)
  );

  a_no_write_while_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) acc_en && acc_we |->
                   !clearing[acc_addr[`RPK_KS_AW-1:`RPK_KS_SLOT_AW]])
  else $error("key store write into a slot that is being cleared");

  generate
    for (genvar s = 0; s < `RPK_SLOTS; s++) begin : gen_slot
      a_zeroize_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
                       counting[s] |-> waited[s*CYCLE_W+:CYCLE_W] < `RPK_SLOT_ZEROIZE_BOUND)
      else $error("key slot %0d zeroization past its bound", s);
    end
  endgenerate

endmodule

bind rpk_keystore_mem rpk_keystore_zeroize_chk u_keystore_zeroize_chk (.*);
