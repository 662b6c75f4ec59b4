`include "rpk_defs.vh"

module rpk_ecc_frf_chk (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                zeroize,
    input  logic                                                zeroize_busy,
    input  logic [                              `RPK_FOP_W-1:0] frf_op,
    input  logic [                                         1:0] frf_q,
    input  logic [                                         3:0] frf_m,
    input  logic [                             `RPK_FUNITS-1:0] unit_start,
    input  logic [                             `RPK_FUNITS-1:0] unit_busy,
    input  logic [                             `RPK_FUNITS-1:0] frf_done,
    input  logic [                            `RPK_FFLAG_W-1:0] frf_flags,
    input  logic                                                fr_load_valid,
    input  logic [                             `RPK_WIDE_W-1:0] fr_load_data,
    input  logic                                                mem_en,
    input  logic                                                mem_we,
    input  logic [                             `RPK_OPM_AW-1:0] mem_addr,
    input  logic [                             `RPK_WORD_W-1:0] mem_wdata,
    input  logic [`RPK_FRF_REGS*`RPK_FRF_QUADS*`RPK_WIDE_W-1:0] file,
    input  logic [              `RPK_FRF_QUADS*`RPK_WIDE_W-1:0] mod_p,
    input  logic [              `RPK_FRF_QUADS*`RPK_WIDE_W-1:0] mod_n,
    input  logic                                                lane0_cmp,
    input  logic                                                lane1_cmp,
    input  logic                                                lane0_zero,
    input  logic                                                lane1_zero,
    input  logic [              `RPK_FRF_QUADS*`RPK_WIDE_W-1:0] xfer_buffer,
    input  logic [                             `RPK_WIDE_W-1:0] load_buffer,
    output logic                                                data_zero
);

  // every data register of the file is zero; a bench reads this after zeroize
  assign data_zero = (file == '0) && (mod_p == '0) && (mod_n == '0) && lane0_zero && lane1_zero &&
                     (xfer_buffer == '0) && (load_buffer == '0);

  a_zeroize_clears :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(zeroize) |-> data_zero)
  else $error("frf_chk: data left after zeroize");

  // issue to done, per unit, from rpk_defs.vh
  function automatic int latency(input logic [`RPK_FOP_W-1:0] op, input int q, input int m);
    case (op)
      `RPK_FOP_LDM: return `RPK_T_FRF_LDM(m);
      `RPK_FOP_STM: return `RPK_T_FRF_STM(m);
      `RPK_FOP_LDC, `RPK_FOP_SETMOD: return `RPK_T_FRF_LDC(q);
      `RPK_FOP_LOAD: return `RPK_T_FRF_LOAD(q);
      default: return `RPK_T_FRF_LANE(q);
    endcase
  endfunction

  int left[`RPK_FUNITS];
  logic [`RPK_FUNITS-1:0] due;

  always_comb begin
    for (int u = 0; u < `RPK_FUNITS; u++) due[u] = (left[u] == 1);
  end

  always @(posedge clk) begin
    if (!rst_n || zeroize) begin
      for (int u = 0; u < `RPK_FUNITS; u++) left[u] <= 0;
    end else begin
      for (int u = 0; u < `RPK_FUNITS; u++) begin
        if (unit_start[u]) left[u] <= latency(frf_op, int'(frf_q), int'(frf_m));
        else if (left[u] != 0) left[u] <= left[u] - 1;
      end
    end
  end

  generate
    for (genvar u = 0; u < `RPK_FUNITS; u++) begin : g_unit
      a_done_latency :
      assert property (@(posedge clk) disable iff (!rst_n || zeroize) frf_done[u] == due[u])
      else $error("frf_chk: unit %0d done off its latency", u);

      a_start_idle :
      assert property (@(posedge clk) disable iff (!rst_n) unit_start[u] |-> !unit_busy[u])
      else $error("frf_chk: unit %0d started while busy", u);
    end
  endgenerate

  a_no_start_in_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n) zeroize |-> (unit_start == '0))
  else $error("frf_chk: command taken during zeroize");

  a_zeroize_busy :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(zeroize) |-> zeroize_busy)
  else $error("frf_chk: zeroize without busy in its first cycle");

  a_zeroize_busy_second :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(zeroize) ##1 zeroize |-> zeroize_busy)
  else $error("frf_chk: zeroize without busy in its second cycle");

  a_zeroize_busy_falls :
  assert property (@(posedge clk) zeroize [* 3] |-> !zeroize_busy)
  else $error("frf_chk: zeroize_busy held past the clear");

  a_busy_with_zeroize :
  assert property (@(posedge clk) !zeroize |-> !zeroize_busy)
  else $error("frf_chk: zeroize_busy without zeroize");

  a_one_compare_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(frf_done[`RPK_FU_LANE0] && frf_done[`RPK_FU_LANE1] && lane0_cmp && lane1_cmp))
  else $error("frf_chk: compares of both lanes done in one cycle");

  a_flags_with_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      (frf_flags != '0) |-> (frf_done[`RPK_FU_LANE0] || frf_done[`RPK_FU_LANE1]))
  else $error("frf_chk: flags outside a lane done");

  a_load_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !fr_load_valid |-> (fr_load_data == '0))
  else $error("frf_chk: load data outside a beat");

  a_mem_write_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_en && mem_we) |-> (mem_wdata == '0))
  else $error("frf_chk: write data outside a write");

  a_mem_addr_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_en |-> (mem_addr == '0))
  else $error("frf_chk: address outside an access");

  a_mem_write_enable :
  assert property (@(posedge clk) disable iff (!rst_n) mem_we |-> mem_en)
  else $error("frf_chk: write without enable");

endmodule

module rpk_ecc_frf_lane_chk (
    input  logic [`RPK_WIDE_W-1:0] rd_a_reg,
    input  logic [`RPK_WIDE_W-1:0] rd_b_reg,
    input  logic [`RPK_WIDE_W-1:0] rd_m_reg,
    input  logic [`RPK_WIDE_W-1:0] x_sum0_reg,
    input  logic [`RPK_WIDE_W-1:0] x_sum1_reg,
    input  logic [`RPK_WIDE_W-1:0] y_sum0_reg,
    input  logic [`RPK_WIDE_W-1:0] y_sum1_reg,
    input  logic [`RPK_WIDE_W-1:0] x_buf_reg [0:`RPK_FRF_QUADS-1],
    input  logic [`RPK_WIDE_W-1:0] y_buf_reg [0:`RPK_FRF_QUADS-1],
    output logic                   data_zero
);

  logic buffers_zero;

  always_comb begin
    buffers_zero = 1'b1;
    for (int i = 0; i < `RPK_FRF_QUADS; i++) begin
      buffers_zero = buffers_zero && (x_buf_reg[i] == '0) && (y_buf_reg[i] == '0);
    end
  end

  assign data_zero = buffers_zero && (rd_a_reg == '0) && (rd_b_reg == '0) && (rd_m_reg == '0) &&
                     (x_sum0_reg == '0) && (x_sum1_reg == '0) && (y_sum0_reg == '0) &&
                     (y_sum1_reg == '0);

endmodule

module rpk_ecc_frf_cap_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       zeroize,
    input logic       arm,
    input logic       wr_en,
    input logic       fault,
    input logic       ending,
    input logic [1:0] live,
    input logic [1:0] split,
    input logic       head_reg,
    input logic       head_n_reg
);

  // the head is the older arm, so any pending arm makes the head pending
  a_cap_head :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) (live != 2'b00) |-> live[head_reg])
  else $error("frf_chk: pending arm behind an empty head");

  a_cap_write_armed :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) wr_en |-> live[head_reg])
  else $error("frf_chk: capture write without a pending arm");

  a_cap_third_arm :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize) arm && (&live) && !ending |-> fault)
  else $error("frf_chk: third arm taken");

  a_cap_split :
  assert property (@(posedge clk) disable iff (!rst_n || zeroize)
                   (split != 2'b00) || (head_reg == head_n_reg) |-> fault)
  else $error("frf_chk: split arm or head pointer not flagged");

endmodule

/* verilator lint_off PINCONNECTEMPTY */
bind rpk_ecc_frf_cap rpk_ecc_frf_cap_chk u_cap_chk (.*);

bind rpk_ecc_frf_lane rpk_ecc_frf_lane_chk u_lane_chk (
    .*,
    .data_zero()
);

bind rpk_ecc_frf rpk_ecc_frf_chk u_ecc_frf_chk (
    .*,
    .lane0_cmp  (g_lane[0].u_lane.op_cmp),
    .lane1_cmp  (g_lane[1].u_lane.op_cmp),
    .lane0_zero (g_lane[0].u_lane.u_lane_chk.data_zero),
    .lane1_zero (g_lane[1].u_lane.u_lane_chk.data_zero),
    .xfer_buffer(u_xfer.buffer),
    .load_buffer(u_load.out_data_reg),
    .data_zero  ()
);
/* verilator lint_on PINCONNECTEMPTY */
