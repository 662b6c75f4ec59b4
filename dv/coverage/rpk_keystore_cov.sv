`include "rpk_defs.vh"

module rpk_keystore_cov (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_key_valid,
    input logic                  s_key_ready,
    input logic                  s_key_last,
    input logic [`RPK_SLOTS-1:0] zeroize_slots,
    input logic                  zeroize_all,
    input logic                  key_err,
    input logic                  pair_commit,
    input logic                  pair_drop
);

  // loads, zeroization and the blinding pair
  c_key_load_done :
  cover property (@(posedge clk) disable iff (!rst_n) s_key_valid && s_key_ready && s_key_last);
  c_key_load_stall :
  cover property (@(posedge clk) disable iff (!rst_n) s_key_valid && !s_key_ready);
  c_key_zeroize_slot :
  cover property (@(posedge clk) disable iff (!rst_n) zeroize_slots != {`RPK_SLOTS{1'b0}});
  c_key_zeroize_all :
  cover property (@(posedge clk) disable iff (!rst_n) zeroize_all);
  c_key_error :
  cover property (@(posedge clk) disable iff (!rst_n) key_err);
  c_pair_commit :
  cover property (@(posedge clk) disable iff (!rst_n) pair_commit);
  c_pair_drop :
  cover property (@(posedge clk) disable iff (!rst_n) pair_drop);

endmodule

bind rpk_keystore rpk_keystore_cov u_keystore_cov (.*);
