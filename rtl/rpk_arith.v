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
    input  wire                    ecc_mem_en,
    input  wire                    ecc_mem_we,
    input  wire [ `RPK_OPM_AW-1:0] ecc_mem_addr,
    input  wire [ `RPK_WORD_W-1:0] ecc_mem_wdata,
    output wire [             1:0] fr_res_valid,
    output wire [             1:0] fr_res_ctx,
    output wire [             7:0] fr_res_quad,
    output wire [2*`RPK_WIDE_W-1:0] fr_res_data,
    input  wire                    fr_load_valid,
    input  wire                    fr_load_mm,
    input  wire [  `RPK_SEL_W-1:0] fr_load_sel,
    input  wire [             3:0] fr_load_quad,
    input  wire [ `RPK_WIDE_W-1:0] fr_load_data,
    output wire                    fault_swap,
    output wire                    fault_cmd,
    output wire                    fault_low,
    input  wire                    zeroize,
    output wire                    zeroize_busy
);

  localparam CLIENTS = 5;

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
  wire                    mm0_fault_low;
  wire                    mm1_fault_low;

  // command decode
  assign port_mm0 = cmd_valid && (cmd_unit == `RPK_UNIT_MM0);
  assign port_mm1 = cmd_valid && (cmd_unit == `RPK_UNIT_MM1);
  assign const_mm0 = mmc_valid && !mmc_mm;
  assign const_mm1 = mmc_valid && mmc_mm;

  assign mm0_valid = port_mm0 || const_mm0;
  assign mm0_op = const_mm0 ? mmc_op : cmd_op;
  assign mm0_m = const_mm0 ? mmc_m : cmd_m;
  assign mm0_a = const_mm0 ? mmc_a : cmd_a;
  // a product's move targets tell the multiplier that it moves its result
  assign mm0_sel = const_mm0 ? mmc_sel : cmd_sel;
  assign mm0_yone = const_mm0 ? mmc_yone : cmd_yone;
  assign mm0_swap_t = const_mm0 ? 1'b0 : cmd_swap_t;
  assign mm0_swap_f = const_mm0 ? 1'b1 : cmd_swap_f;

  assign mm1_valid = port_mm1 || const_mm1;
  assign mm1_op = const_mm1 ? mmc_op : cmd_op;
  assign mm1_m = const_mm1 ? mmc_m : cmd_m;
  assign mm1_a = const_mm1 ? mmc_a : cmd_a;
  assign mm1_sel = const_mm1 ? mmc_sel : cmd_sel;
  assign mm1_yone = const_mm1 ? mmc_yone : cmd_yone;
  assign mm1_swap_t = const_mm1 ? 1'b0 : cmd_swap_t;
  assign mm1_swap_f = const_mm1 ? 1'b1 : cmd_swap_f;

  // done routing and result moves, one per source multiplier
  wire                   mm0_res_valid;
  wire                   mm0_res_ctx;
  wire [            3:0] mm0_res_quad;
  wire [`RPK_WIDE_W-1:0] mm0_res_data;
  wire                   mm1_res_valid;
  wire                   mm1_res_ctx;
  wire [            3:0] mm1_res_quad;
  wire [`RPK_WIDE_W-1:0] mm1_res_data;
  wire                   port0_done;
  wire                   port1_done;
  wire                   const0_done;
  wire                   const1_done;
  wire                   move01_valid;
  wire [ `RPK_SEL_W-1:0] move01_sel;
  wire                   move10_valid;
  wire [ `RPK_SEL_W-1:0] move10_sel;
  wire                   fr0_valid;
  wire                   fr1_valid;
  wire                   route0_fault;
  wire                   route1_fault;

  rpk_arith_route u_route0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .port_issue (port_mm0),
      .const_issue(const_mm0),
      .issue_op   (mm0_op),
      .issue_m    (mm0_m),
      .issue_sel  (cmd_sel),
      .issue_pick (cmd_n[`RPK_SEL_W-1:0]),
      .mm_done    (mm0_done),
      .res_valid  (mm0_res_valid),
      .res_ctx    (mm0_res_ctx),
      .port_done  (port0_done),
      .const_done (const0_done),
      .move_valid (move01_valid),
      .move_sel   (move01_sel),
      .fr_valid   (fr0_valid),
      .fault_cmd  (route0_fault)
  );

  rpk_arith_route u_route1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .port_issue (port_mm1),
      .const_issue(const_mm1),
      .issue_op   (mm1_op),
      .issue_m    (mm1_m),
      .issue_sel  (cmd_sel),
      .issue_pick (cmd_n[`RPK_SEL_W-1:0]),
      .mm_done    (mm1_done),
      .res_valid  (mm1_res_valid),
      .res_ctx    (mm1_res_ctx),
      .port_done  (port1_done),
      .const_done (const1_done),
      .move_valid (move10_valid),
      .move_sel   (move10_sel),
      .fr_valid   (fr1_valid),
      .fault_cmd  (route1_fault)
  );

  assign mmc_done = const0_done || const1_done;

  assign unit_done[`RPK_UNIT_MM0] = port0_done;
  assign unit_done[`RPK_UNIT_MM1] = port1_done;
  assign unit_done[`RPK_UNIT_LANE0] = done_lane0;
  assign unit_done[`RPK_UNIT_LANE1] = done_lane1;
  assign unit_done[`RPK_UNIT_CONST] = done_const;
  // the key store answers its own commands outside the complex
  assign unit_done[`RPK_UNIT_KEY] = 1'b0;

  assign rsp_flags = done_lane0 ? rsp0_flags : rsp1_flags;
  assign rsp_w0 = done_lane0 ? rsp0_w0 : rsp1_w0;
  assign rsp_wtop = done_lane0 ? rsp0_wtop : rsp1_wtop;

  // store inputs, a move from the other multiplier or the field register port
  wire                   load0;
  wire                   load1;
  wire                   xin0_valid;
  wire [ `RPK_SEL_W-1:0] xin0_sel;
  wire [            3:0] xin0_quad;
  wire [`RPK_WIDE_W-1:0] xin0_data;
  wire                   xin1_valid;
  wire [ `RPK_SEL_W-1:0] xin1_sel;
  wire [            3:0] xin1_quad;
  wire [`RPK_WIDE_W-1:0] xin1_data;
  reg                    xin_clash_reg;

  assign load0 = fr_load_valid && !fr_load_mm;
  assign load1 = fr_load_valid && fr_load_mm;

  assign xin0_valid = move10_valid || load0;
  assign xin0_sel = ({`RPK_SEL_W{move10_valid}} & move10_sel) | ({`RPK_SEL_W{load0}} & fr_load_sel);
  assign xin0_quad = ({4{move10_valid}} & mm1_res_quad) | ({4{load0}} & fr_load_quad);
  assign xin0_data = ({`RPK_WIDE_W{move10_valid}} & mm1_res_data) |
                     ({`RPK_WIDE_W{load0}} & fr_load_data);

  assign xin1_valid = move01_valid || load1;
  assign xin1_sel = ({`RPK_SEL_W{move01_valid}} & move01_sel) | ({`RPK_SEL_W{load1}} & fr_load_sel);
  assign xin1_quad = ({4{move01_valid}} & mm0_res_quad) | ({4{load1}} & fr_load_quad);
  assign xin1_data = ({`RPK_WIDE_W{move01_valid}} & mm0_res_data) |
                     ({`RPK_WIDE_W{load1}} & fr_load_data);

  always @(posedge clk) begin
    if (!rst_n) begin
      xin_clash_reg <= 1'b0;
    end else begin
      xin_clash_reg <= (move10_valid && load0) || (move01_valid && load1);
    end
  end

  // field register ports, one stream per multiplier
  assign fr_res_valid = {fr1_valid, fr0_valid};
  assign fr_res_ctx = {mm1_res_ctx, mm0_res_ctx};
  assign fr_res_quad = {mm1_res_quad, mm0_res_quad};
  assign fr_res_data = {{`RPK_WIDE_W{fr1_valid}} & mm1_res_data, {`RPK_WIDE_W{fr0_valid}} & mm0_res_data};

  // multipliers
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
      .res_valid   (mm0_res_valid),
      .res_ctx     (mm0_res_ctx),
      .res_quad    (mm0_res_quad),
      .res_data    (mm0_res_data),
      .xin_valid   (xin0_valid),
      .xin_sel     (xin0_sel),
      .xin_quad    (xin0_quad),
      .xin_data    (xin0_data),
      .fault_swap  (client_fault_swap[0]),
      .fault_cmd   (client_fault_cmd[0]),
      .fault_low   (mm0_fault_low),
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
      .res_valid   (mm1_res_valid),
      .res_ctx     (mm1_res_ctx),
      .res_quad    (mm1_res_quad),
      .res_data    (mm1_res_data),
      .xin_valid   (xin1_valid),
      .xin_sel     (xin1_sel),
      .xin_quad    (xin1_quad),
      .xin_data    (xin1_data),
      .fault_swap  (client_fault_swap[1]),
      .fault_cmd   (client_fault_cmd[1]),
      .fault_low   (mm1_fault_low),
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

  // field register file transfers
  assign client_en[4] = ecc_mem_en;
  assign client_we[4] = ecc_mem_we;
  assign client_addr[4] = ecc_mem_addr;
  assign client_wdata[4] = ecc_mem_wdata;

  // memory port, one client per cycle by schedule
  assign mem_en = |client_en;
  assign mem_we = |(client_en & client_we);
  assign mem_addr = ({`RPK_OPM_AW{client_en[0]}} & client_addr[0]) |
                    ({`RPK_OPM_AW{client_en[1]}} & client_addr[1]) |
                    ({`RPK_OPM_AW{client_en[2]}} & client_addr[2]) |
                    ({`RPK_OPM_AW{client_en[3]}} & client_addr[3]) |
                    ({`RPK_OPM_AW{client_en[4]}} & client_addr[4]);
  assign mem_wdata = ({`RPK_WORD_W{client_en[0]}} & client_wdata[0]) |
                     ({`RPK_WORD_W{client_en[1]}} & client_wdata[1]) |
                     ({`RPK_WORD_W{client_en[2]}} & client_wdata[2]) |
                     ({`RPK_WORD_W{client_en[3]}} & client_wdata[3]) |
                     ({`RPK_WORD_W{client_en[4]}} & client_wdata[4]);

  assign fault_swap = |client_fault_swap;
  assign fault_low = mm0_fault_low || mm1_fault_low;
  assign fault_cmd = |client_fault_cmd || route0_fault || route1_fault || xin_clash_reg;
  assign zeroize_busy = |client_zeroize_busy;

endmodule
