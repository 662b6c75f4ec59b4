`include "rpk_defs.vh"

module rpk_modarith (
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
    // only bit 0 is used, the multiplier index of CONST_R2
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `RPK_SEL_W-1:0] cmd_sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    cmd_swap_t,
    input  wire                    cmd_swap_f,
    input  wire                    cmd_imm,
    output wire                    done_lane0,
    output wire                    done_lane1,
    output wire                    done_const,
    output wire [`RPK_LFLAG_W-1:0] rsp0_flags,
    output wire [            63:0] rsp0_w0,
    output wire [            63:0] rsp0_wtop,
    output wire [`RPK_LFLAG_W-1:0] rsp1_flags,
    output wire [            63:0] rsp1_w0,
    output wire [            63:0] rsp1_wtop,
    output wire                    mem_en,
    output wire                    mem_we,
    output wire [ `RPK_OPM_AW-1:0] mem_addr,
    output wire [            63:0] mem_wdata,
    input  wire [            63:0] mem_rdata,
    output wire                    mmc_valid,
    output wire                    mmc_mm,
    output wire [`RPK_CMDOP_W-1:0] mmc_op,
    output wire [    `RPK_M_W-1:0] mmc_m,
    output wire [ `RPK_OPM_AW-1:0] mmc_a,
    output wire [  `RPK_SEL_W-1:0] mmc_sel,
    output wire [             1:0] mmc_yone,
    input  wire                    mmc_done,
    input  wire                    ent_valid,
    input  wire [            63:0] ent_data,
    output wire                    ent_pop,
    output wire                    fault_swap,
    output wire                    fault_cmd,
    input  wire                    zeroize,
    output wire                    zeroize_busy
);

  localparam AW = `RPK_OPM_AW;
  localparam WORD_W = `RPK_WORD_W;

  // unit decode
  wire cmd_lane0;
  wire cmd_lane1;
  wire cmd_const;

  assign cmd_lane0 = cmd_valid && (cmd_unit == `RPK_UNIT_LANE0);
  assign cmd_lane1 = cmd_valid && (cmd_unit == `RPK_UNIT_LANE1);
  assign cmd_const = cmd_valid && (cmd_unit == `RPK_UNIT_CONST);

  // constant unit
  wire              const_mem_en;
  wire              const_mem_we;
  wire [    AW-1:0] const_mem_addr;
  wire [WORD_W-1:0] const_mem_wdata;
  wire              const_fault_cmd;

  rpk_const u_const (
      .clk      (clk),
      .rst_n    (rst_n),
      .cmd_valid(cmd_const),
      .cmd_op   (cmd_op),
      .cmd_m    (cmd_m),
      .cmd_a    (cmd_a),
      .cmd_b    (cmd_b),
      .cmd_n    (cmd_n),
      .cmd_d    (cmd_d),
      .cmd_mm   (cmd_sel[0]),
      .done     (done_const),
      .mem_en   (const_mem_en),
      .mem_we   (const_mem_we),
      .mem_addr (const_mem_addr),
      .mem_wdata(const_mem_wdata),
      .mem_rdata(mem_rdata),
      .mmc_valid(mmc_valid),
      .mmc_mm   (mmc_mm),
      .mmc_op   (mmc_op),
      .mmc_m    (mmc_m),
      .mmc_a    (mmc_a),
      .mmc_sel  (mmc_sel),
      .mmc_yone (mmc_yone),
      .mmc_done (mmc_done),
      .fault_cmd(const_fault_cmd),
      .zeroize  (zeroize)
  );

  // lanes
  wire              lane0_mem_en;
  wire              lane0_mem_we;
  wire [    AW-1:0] lane0_mem_addr;
  wire [WORD_W-1:0] lane0_mem_wdata;
  wire              lane0_fault_swap;
  wire              lane0_fault_cmd;

  rpk_addsub_lane #(
      .ENTROPY(1)
  ) u_lane0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (cmd_lane0),
      .cmd_op    (cmd_op),
      .cmd_m     (cmd_m),
      .cmd_a     (cmd_a),
      .cmd_b     (cmd_b),
      .cmd_n     (cmd_n),
      .cmd_d     (cmd_d),
      .cmd_swap_t(cmd_swap_t),
      .cmd_swap_f(cmd_swap_f),
      .cmd_imm   (cmd_imm),
      .done      (done_lane0),
      .rsp_flags (rsp0_flags),
      .rsp_w0    (rsp0_w0),
      .rsp_wtop  (rsp0_wtop),
      .mem_en    (lane0_mem_en),
      .mem_we    (lane0_mem_we),
      .mem_addr  (lane0_mem_addr),
      .mem_wdata (lane0_mem_wdata),
      .mem_rdata (mem_rdata),
      .ent_valid (ent_valid),
      .ent_data  (ent_data),
      .ent_pop   (ent_pop),
      .fault_swap(lane0_fault_swap),
      .fault_cmd (lane0_fault_cmd),
      .zeroize   (zeroize)
  );

  // lane 1 has no entropy source
  /* verilator lint_off UNUSEDSIGNAL */
  wire              lane1_ent_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire              lane1_mem_en;
  wire              lane1_mem_we;
  wire [    AW-1:0] lane1_mem_addr;
  wire [WORD_W-1:0] lane1_mem_wdata;
  wire              lane1_fault_swap;
  wire              lane1_fault_cmd;

  rpk_addsub_lane u_lane1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (cmd_lane1),
      .cmd_op    (cmd_op),
      .cmd_m     (cmd_m),
      .cmd_a     (cmd_a),
      .cmd_b     (cmd_b),
      .cmd_n     (cmd_n),
      .cmd_d     (cmd_d),
      .cmd_swap_t(cmd_swap_t),
      .cmd_swap_f(cmd_swap_f),
      .cmd_imm   (cmd_imm),
      .done      (done_lane1),
      .rsp_flags (rsp1_flags),
      .rsp_w0    (rsp1_w0),
      .rsp_wtop  (rsp1_wtop),
      .mem_en    (lane1_mem_en),
      .mem_we    (lane1_mem_we),
      .mem_addr  (lane1_mem_addr),
      .mem_wdata (lane1_mem_wdata),
      .mem_rdata (mem_rdata),
      .ent_valid (1'b0),
      .ent_data  ({WORD_W{1'b0}}),
      .ent_pop   (lane1_ent_pop),
      .fault_swap(lane1_fault_swap),
      .fault_cmd (lane1_fault_cmd),
      .zeroize   (zeroize)
  );

  // memory port, lane 0 over lane 1 over the constant unit
  wire port_collision;

  assign mem_en = lane0_mem_en || lane1_mem_en || const_mem_en;
  assign mem_we = lane0_mem_en ? lane0_mem_we : lane1_mem_en ? lane1_mem_we : const_mem_we;
  assign mem_addr = lane0_mem_en ? lane0_mem_addr : lane1_mem_en ? lane1_mem_addr : const_mem_addr;
  assign mem_wdata = lane0_mem_en ? lane0_mem_wdata :
                     lane1_mem_en ? lane1_mem_wdata : const_mem_wdata;
  assign port_collision = (lane0_mem_en && (lane1_mem_en || const_mem_en)) ||
                          (lane1_mem_en && const_mem_en);

  // faults
  reg collision_fault_reg;
  reg zeroize_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      collision_fault_reg <= 1'b0;
      zeroize_reg <= 1'b0;
    end else begin
      collision_fault_reg <= port_collision;
      zeroize_reg <= zeroize;
    end
  end

  assign fault_swap = lane0_fault_swap || lane1_fault_swap;
  assign fault_cmd = lane0_fault_cmd || lane1_fault_cmd || const_fault_cmd || collision_fault_reg;
  assign zeroize_busy = zeroize || zeroize_reg;

endmodule
