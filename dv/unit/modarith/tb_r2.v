`include "rpk_defs.vh"

module tb_r2 (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    cmd_valid,
    input  wire [ `RPK_UNIT_W-1:0] cmd_unit,
    input  wire [`RPK_CMDOP_W-1:0] cmd_op,
    input  wire [    `RPK_M_W-1:0] cmd_m,
    input  wire [ `RPK_OPM_AW-1:0] cmd_a,
    input  wire [ `RPK_OPM_AW-1:0] cmd_b,
    input  wire [ `RPK_OPM_AW-1:0] cmd_n,
    input  wire [ `RPK_OPM_AW-1:0] cmd_d,
    input  wire [  `RPK_SEL_W-1:0] cmd_sel,
    input  wire                    cmd_swap_t,
    input  wire                    cmd_swap_f,
    input  wire [             1:0] cmd_yone,
    input  wire                    cmd_imm,
    output wire                    done_lane0,
    output wire                    done_lane1,
    output wire                    done_const,
    output wire                    done_mm,
    output wire                    mmc_valid,
    output wire                    mem_en,
    output wire                    mem_we,
    output wire [ `RPK_OPM_AW-1:0] mem_addr,
    output wire [ `RPK_WORD_W-1:0] mem_wdata,
    input  wire [ `RPK_WORD_W-1:0] mem_rdata,
    output wire                    port_clash,
    input  wire                    ent_valid,
    input  wire [ `RPK_WORD_W-1:0] ent_data,
    output wire                    ent_pop,
    output wire                    fault_swap,
    output wire                    fault_cmd,
    input  wire                    zeroize,
    output wire                    zeroize_busy
);

  wire [`RPK_LFLAG_W-1:0] rsp0_flags;
  wire [`RPK_WORD_W-1:0] rsp0_w0;
  wire [`RPK_WORD_W-1:0] rsp0_wtop;
  wire [`RPK_LFLAG_W-1:0] rsp1_flags;
  wire [`RPK_WORD_W-1:0] rsp1_w0;
  wire [`RPK_WORD_W-1:0] rsp1_wtop;
  wire arith_en;
  wire arith_we;
  wire [`RPK_OPM_AW-1:0] arith_addr;
  wire [`RPK_WORD_W-1:0] arith_wdata;
  wire mmc_mm;
  wire [`RPK_CMDOP_W-1:0] mmc_op;
  wire [`RPK_M_W-1:0] mmc_m;
  wire [`RPK_OPM_AW-1:0] mmc_a;
  wire [`RPK_SEL_W-1:0] mmc_sel;
  wire [1:0] mmc_yone;
  wire arith_fault_swap;
  wire arith_fault_cmd;
  wire arith_zeroize_busy;

  rpk_modarith u_modarith (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (cmd_valid),
      .cmd_unit    (cmd_unit),
      .cmd_op      (cmd_op),
      .cmd_m       (cmd_m),
      .cmd_a       (cmd_a),
      .cmd_b       (cmd_b),
      .cmd_n       (cmd_n),
      .cmd_d       (cmd_d),
      .cmd_sel     (cmd_sel),
      .cmd_swap_t  (cmd_swap_t),
      .cmd_swap_f  (cmd_swap_f),
      .cmd_imm     (cmd_imm),
      .done_lane0  (done_lane0),
      .done_lane1  (done_lane1),
      .done_const  (done_const),
      .rsp0_flags  (rsp0_flags),
      .rsp0_w0     (rsp0_w0),
      .rsp0_wtop   (rsp0_wtop),
      .rsp1_flags  (rsp1_flags),
      .rsp1_w0     (rsp1_w0),
      .rsp1_wtop   (rsp1_wtop),
      .mem_en      (arith_en),
      .mem_we      (arith_we),
      .mem_addr    (arith_addr),
      .mem_wdata   (arith_wdata),
      .mem_rdata   (mem_rdata),
      .mmc_valid   (mmc_valid),
      .mmc_mm      (mmc_mm),
      .mmc_op      (mmc_op),
      .mmc_m       (mmc_m),
      .mmc_a       (mmc_a),
      .mmc_sel     (mmc_sel),
      .mmc_yone    (mmc_yone),
      .mmc_done    (done_mm),
      .ent_valid   (ent_valid),
      .ent_data    (ent_data),
      .ent_pop     (ent_pop),
      .fault_swap  (arith_fault_swap),
      .fault_cmd   (arith_fault_cmd),
      .zeroize     (zeroize),
      .zeroize_busy(arith_zeroize_busy)
  );

  // the bus reaches MM0 directly, the constant unit through mmc
  wire                    mm_valid;
  wire [`RPK_CMDOP_W-1:0] mm_op;
  wire [    `RPK_M_W-1:0] mm_m;
  wire [ `RPK_OPM_AW-1:0] mm_a;
  wire [  `RPK_SEL_W-1:0] mm_sel;
  wire [             1:0] mm_yone;
  wire                    mm_swap_t;
  wire                    mm_swap_f;
  wire                    bus_mm;
  wire                    mm_busy;
  wire                    mm_en;
  wire                    mm_we;
  wire [ `RPK_OPM_AW-1:0] mm_addr;
  wire [ `RPK_WORD_W-1:0] mm_wdata;
  wire                    res_valid;
  wire                    res_ctx;
  wire [             3:0] res_quad;
  wire [ `RPK_WIDE_W-1:0] res_data;
  wire                    mm_fault_swap;
  wire                    mm_fault_cmd;
  wire                    mm_zeroize_busy;
  reg                     wrong_mm_reg;

  assign bus_mm = cmd_valid && (cmd_unit == `RPK_UNIT_MM0);
  assign mm_valid = bus_mm || (mmc_valid && !mmc_mm);
  assign mm_op = mmc_valid ? mmc_op : cmd_op;
  assign mm_m = mmc_valid ? mmc_m : cmd_m;
  assign mm_a = mmc_valid ? mmc_a : cmd_a;
  assign mm_sel = mmc_valid ? mmc_sel : cmd_sel;
  assign mm_yone = mmc_valid ? mmc_yone : cmd_yone;
  assign mm_swap_t = mmc_valid ? 1'b0 : cmd_swap_t;
  assign mm_swap_f = mmc_valid ? 1'b1 : cmd_swap_f;

  rpk_mm u_mm (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (mm_valid),
      .cmd_op      (mm_op),
      .cmd_m       (mm_m),
      .cmd_a       (mm_a),
      .cmd_b       (cmd_b),
      .cmd_d       (cmd_d),
      .cmd_sel     (mm_sel),
      .cmd_swap_t  (mm_swap_t),
      .cmd_swap_f  (mm_swap_f),
      .cmd_yone    (mm_yone),
      .done        (done_mm),
      .busy        (mm_busy),
      .mem_en      (mm_en),
      .mem_we      (mm_we),
      .mem_addr    (mm_addr),
      .mem_wdata   (mm_wdata),
      .mem_rdata   (mem_rdata),
      .res_valid   (res_valid),
      .res_ctx     (res_ctx),
      .res_quad    (res_quad),
      .res_data    (res_data),
      .xin_valid   (1'b0),
      .xin_sel     ({`RPK_SEL_W{1'b0}}),
      .xin_quad    (4'd0),
      .xin_data    ({`RPK_WIDE_W{1'b0}}),
      .fault_swap  (mm_fault_swap),
      .fault_cmd   (mm_fault_cmd),
      .zeroize     (zeroize),
      .zeroize_busy(mm_zeroize_busy)
  );

  // only MM0 exists here, and the bus must not collide with the constant unit
  always @(posedge clk) begin
    if (!rst_n) begin
      wrong_mm_reg <= 1'b0;
    end else begin
      wrong_mm_reg <= (mmc_valid && mmc_mm) || (mmc_valid && bus_mm);
    end
  end

  assign mem_en = arith_en || mm_en;
  assign mem_we = arith_en ? arith_we : mm_we;
  assign mem_addr = arith_en ? arith_addr : mm_addr;
  assign mem_wdata = arith_en ? arith_wdata : mm_wdata;
  assign port_clash = arith_en && mm_en;
  assign fault_swap = arith_fault_swap || mm_fault_swap;
  assign fault_cmd = arith_fault_cmd || mm_fault_cmd || wrong_mm_reg;
  assign zeroize_busy = arith_zeroize_busy || mm_zeroize_busy;

endmodule
