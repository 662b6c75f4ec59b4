`include "rpk_defs.vh"

module rpk_arith (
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
    output wire [  `RPK_UNITS-1:0] unit_done,
    output wire [`RPK_LFLAG_W-1:0] rsp_flags,
    output wire [ `RPK_WORD_W-1:0] rsp_w0,
    output wire [ `RPK_WORD_W-1:0] rsp_wtop,
    output wire                    mem_en,
    output wire                    mem_we,
    output wire [ `RPK_OPM_AW-1:0] mem_addr,
    output wire [ `RPK_WORD_W-1:0] mem_wdata,
    input  wire [ `RPK_WORD_W-1:0] mem_rdata,
    input  wire                    key_mem_en,
    input  wire                    key_mem_we,
    input  wire [ `RPK_OPM_AW-1:0] key_mem_addr,
    input  wire [ `RPK_WORD_W-1:0] key_mem_wdata,
    input  wire                    ent_valid,
    input  wire [ `RPK_WORD_W-1:0] ent_data,
    output wire                    ent_pop,
    output wire                    fault_swap,
    output wire                    fault_cmd,
    input  wire                    zeroize,
    output wire                    zeroize_busy
);

  localparam CLIENTS = 4;

  // constant unit commands to a multiplier
  wire                    mmc_valid;
  wire                    mmc_mm;
  wire [`RPK_CMDOP_W-1:0] mmc_op;
  wire [    `RPK_M_W-1:0] mmc_m;
  wire [ `RPK_OPM_AW-1:0] mmc_a;
  wire [  `RPK_SEL_W-1:0] mmc_sel;
  wire [             1:0] mmc_yone;
  wire                    mmc_done;

  wire                    port_mm0;
  wire                    port_mm1;
  wire                    const_mm0;
  wire                    const_mm1;
  reg                     owner0_const_reg;
  reg                     owner1_const_reg;

  wire                    mm0_valid;
  wire [`RPK_CMDOP_W-1:0] mm0_op;
  wire [    `RPK_M_W-1:0] mm0_m;
  wire [ `RPK_OPM_AW-1:0] mm0_a;
  wire [  `RPK_SEL_W-1:0] mm0_sel;
  wire                    mm0_swap_t;
  wire                    mm0_swap_f;
  wire [             1:0] mm0_yone;
  wire                    mm1_valid;
  wire [`RPK_CMDOP_W-1:0] mm1_op;
  wire [    `RPK_M_W-1:0] mm1_m;
  wire [ `RPK_OPM_AW-1:0] mm1_a;
  wire [  `RPK_SEL_W-1:0] mm1_sel;
  wire                    mm1_swap_t;
  wire                    mm1_swap_f;
  wire [             1:0] mm1_yone;

  wire                    mm0_done;
  wire                    mm1_done;
  wire                    done_lane0;
  wire                    done_lane1;
  wire                    done_const;
  wire [`RPK_LFLAG_W-1:0] rsp0_flags;
  wire [ `RPK_WORD_W-1:0] rsp0_w0;
  wire [ `RPK_WORD_W-1:0] rsp0_wtop;
  wire [`RPK_LFLAG_W-1:0] rsp1_flags;
  wire [ `RPK_WORD_W-1:0] rsp1_w0;
  wire [ `RPK_WORD_W-1:0] rsp1_wtop;

  wire [     CLIENTS-1:0] client_en;
  wire [     CLIENTS-1:0] client_we;
  wire [ `RPK_OPM_AW-1:0] client_addr         [0:CLIENTS-1];
  wire [ `RPK_WORD_W-1:0] client_wdata        [0:CLIENTS-1];

  wire [             2:0] client_fault_swap;
  wire [             2:0] client_fault_cmd;
  wire [             2:0] client_zeroize_busy;

  // command decode
  assign port_mm0   = cmd_valid && (cmd_unit == `RPK_UNIT_MM0);
  assign port_mm1   = cmd_valid && (cmd_unit == `RPK_UNIT_MM1);
  assign const_mm0  = mmc_valid && !mmc_mm;
  assign const_mm1  = mmc_valid && mmc_mm;

  assign mm0_valid  = port_mm0 || const_mm0;
  assign mm0_op     = const_mm0 ? mmc_op : cmd_op;
  assign mm0_m      = const_mm0 ? mmc_m : cmd_m;
  assign mm0_a      = const_mm0 ? mmc_a : cmd_a;
  assign mm0_sel    = const_mm0 ? mmc_sel : cmd_sel;
  assign mm0_yone   = const_mm0 ? mmc_yone : cmd_yone;
  assign mm0_swap_t = const_mm0 ? 1'b0 : cmd_swap_t;
  assign mm0_swap_f = const_mm0 ? 1'b1 : cmd_swap_f;

  assign mm1_valid  = port_mm1 || const_mm1;
  assign mm1_op     = const_mm1 ? mmc_op : cmd_op;
  assign mm1_m      = const_mm1 ? mmc_m : cmd_m;
  assign mm1_a      = const_mm1 ? mmc_a : cmd_a;
  assign mm1_sel    = const_mm1 ? mmc_sel : cmd_sel;
  assign mm1_yone   = const_mm1 ? mmc_yone : cmd_yone;
  assign mm1_swap_t = const_mm1 ? 1'b0 : cmd_swap_t;
  assign mm1_swap_f = const_mm1 ? 1'b1 : cmd_swap_f;

  // a multiplier's done goes back to whoever issued its last command
  always @(posedge clk) begin
    if (!rst_n) begin
      owner0_const_reg <= 1'b0;
      owner1_const_reg <= 1'b0;
    end else begin
      if (mm0_valid) begin
        owner0_const_reg <= const_mm0;
      end
      if (mm1_valid) begin
        owner1_const_reg <= const_mm1;
      end
    end
  end

  assign mmc_done = (mm0_done && owner0_const_reg) || (mm1_done && owner1_const_reg);

  assign unit_done[`RPK_UNIT_MM0] = mm0_done && !owner0_const_reg;
  assign unit_done[`RPK_UNIT_MM1] = mm1_done && !owner1_const_reg;
  assign unit_done[`RPK_UNIT_LANE0] = done_lane0;
  assign unit_done[`RPK_UNIT_LANE1] = done_lane1;
  assign unit_done[`RPK_UNIT_CONST] = done_const;
  // the key store answers its own commands outside the complex
  assign unit_done[`RPK_UNIT_KEY] = 1'b0;

  assign rsp_flags = done_lane0 ? rsp0_flags : rsp1_flags;
  assign rsp_w0 = done_lane0 ? rsp0_w0 : rsp1_w0;
  assign rsp_wtop = done_lane0 ? rsp0_wtop : rsp1_wtop;

  // multipliers
  // no present schedule moves a result between the multipliers, so the
  // crossbar inputs are tied off and the result streams are left open
  /* verilator lint_off PINCONNECTEMPTY */
  rpk_mm u_mm0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (mm0_valid),
      .cmd_op      (mm0_op),
      .cmd_m       (mm0_m),
      .cmd_a       (mm0_a),
      .cmd_b       (cmd_b),
      .cmd_d       (cmd_d),
      .cmd_sel     (mm0_sel),
      .cmd_swap_t  (mm0_swap_t),
      .cmd_swap_f  (mm0_swap_f),
      .cmd_yone    (mm0_yone),
      .done        (mm0_done),
      .busy        (),
      .mem_en      (client_en[0]),
      .mem_we      (client_we[0]),
      .mem_addr    (client_addr[0]),
      .mem_wdata   (client_wdata[0]),
      .mem_rdata   (mem_rdata),
      .res_valid   (),
      .res_ctx     (),
      .res_quad    (),
      .res_data    (),
      .xin_valid   (1'b0),
      .xin_sel     ({`RPK_SEL_W{1'b0}}),
      .xin_quad    (4'd0),
      .xin_data    ({`RPK_WIDE_W{1'b0}}),
      .fault_swap  (client_fault_swap[0]),
      .fault_cmd   (client_fault_cmd[0]),
      .zeroize     (zeroize),
      .zeroize_busy(client_zeroize_busy[0])
  );

  rpk_mm u_mm1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (mm1_valid),
      .cmd_op      (mm1_op),
      .cmd_m       (mm1_m),
      .cmd_a       (mm1_a),
      .cmd_b       (cmd_b),
      .cmd_d       (cmd_d),
      .cmd_sel     (mm1_sel),
      .cmd_swap_t  (mm1_swap_t),
      .cmd_swap_f  (mm1_swap_f),
      .cmd_yone    (mm1_yone),
      .done        (mm1_done),
      .busy        (),
      .mem_en      (client_en[1]),
      .mem_we      (client_we[1]),
      .mem_addr    (client_addr[1]),
      .mem_wdata   (client_wdata[1]),
      .mem_rdata   (mem_rdata),
      .res_valid   (),
      .res_ctx     (),
      .res_quad    (),
      .res_data    (),
      .xin_valid   (1'b0),
      .xin_sel     ({`RPK_SEL_W{1'b0}}),
      .xin_quad    (4'd0),
      .xin_data    ({`RPK_WIDE_W{1'b0}}),
      .fault_swap  (client_fault_swap[1]),
      .fault_cmd   (client_fault_cmd[1]),
      .zeroize     (zeroize),
      .zeroize_busy(client_zeroize_busy[1])
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // lanes and constant unit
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
      .mem_en      (client_en[2]),
      .mem_we      (client_we[2]),
      .mem_addr    (client_addr[2]),
      .mem_wdata   (client_wdata[2]),
      .mem_rdata   (mem_rdata),
      .mmc_valid   (mmc_valid),
      .mmc_mm      (mmc_mm),
      .mmc_op      (mmc_op),
      .mmc_m       (mmc_m),
      .mmc_a       (mmc_a),
      .mmc_sel     (mmc_sel),
      .mmc_yone    (mmc_yone),
      .mmc_done    (mmc_done),
      .ent_valid   (ent_valid),
      .ent_data    (ent_data),
      .ent_pop     (ent_pop),
      .fault_swap  (client_fault_swap[2]),
      .fault_cmd   (client_fault_cmd[2]),
      .zeroize     (zeroize),
      .zeroize_busy(client_zeroize_busy[2])
  );

  // key store
  assign client_en[3] = key_mem_en;
  assign client_we[3] = key_mem_we;
  assign client_addr[3] = key_mem_addr;
  assign client_wdata[3] = key_mem_wdata;

  // memory port, one client per cycle by schedule
  assign mem_en = |client_en;
  assign mem_we = |(client_en & client_we);
  assign mem_addr = ({`RPK_OPM_AW{client_en[0]}} & client_addr[0]) |
                    ({`RPK_OPM_AW{client_en[1]}} & client_addr[1]) |
                    ({`RPK_OPM_AW{client_en[2]}} & client_addr[2]) |
                    ({`RPK_OPM_AW{client_en[3]}} & client_addr[3]);
  assign mem_wdata = ({`RPK_WORD_W{client_en[0]}} & client_wdata[0]) |
                     ({`RPK_WORD_W{client_en[1]}} & client_wdata[1]) |
                     ({`RPK_WORD_W{client_en[2]}} & client_wdata[2]) |
                     ({`RPK_WORD_W{client_en[3]}} & client_wdata[3]);

  assign fault_swap = |client_fault_swap;
  assign fault_cmd = |client_fault_cmd;
  assign zeroize_busy = |client_zeroize_busy;

endmodule
