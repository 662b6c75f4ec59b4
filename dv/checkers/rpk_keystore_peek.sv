`include "rpk_defs.vh"

// testbench read of the key store RAM model, for tests that follow a slot's stored pair
module rpk_keystore_peek (
    input logic                  clk,
    input logic [`RPK_SLOTS-1:0] sel_reg
);

  localparam int PER_RAM = `RPK_SLOTS / 2;
  localparam int TILE_W = 39;

  export "DPI-C" function rpk_keystore_peek_word;
  export "DPI-C" function rpk_keystore_peek_bank;

  // data bits of one stored word, check bits dropped
  function automatic longint unsigned rpk_keystore_peek_word(input int slot, input int word);
    logic [10:0] addr;
    logic [2*TILE_W-1:0] code;
    addr = {slot[1:0], word[8:0]};
    if (slot < PER_RAM) begin
      code = {u_mem.gen_ram[0].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem[addr],
              u_mem.gen_ram[0].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[addr]};
    end else begin
      code = {u_mem.gen_ram[1].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem[addr],
              u_mem.gen_ram[1].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[addr]};
    end
    return code[`RPK_WORD_W-1:0];
  endfunction

  // the pair bank a slot's next job reads
  function automatic int rpk_keystore_peek_bank(input int slot);
    return int'(sel_reg[slot[2:0]]);
  endfunction

endmodule

bind rpk_keystore rpk_keystore_peek u_pair_peek (
    .clk    (clk),
    .sel_reg(sel_reg)
);
