`include "rpk_defs.vh"

module rpk_ring_sched_cov (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   grant_valid,
    input logic [`RPK_RING_W-1:0] grant_ring
);

  // a grant to every ring
  c_grant_ring0 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid && grant_ring == 2'd0);
  c_grant_ring1 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid && grant_ring == 2'd1);
  c_grant_ring2 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid && grant_ring == 2'd2);
  c_grant_ring3 :
  cover property (@(posedge clk) disable iff (!rst_n) grant_valid && grant_ring == 2'd3);

endmodule

bind rpk_ring_sched rpk_ring_sched_cov u_ring_sched_cov (.*);
