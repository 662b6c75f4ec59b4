`include "rpk_defs.vh"

module rpk_ecc_frf (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [ `RPK_CLASS_W-1:0] curve,          // the job's curve, for LDC and SETMOD
    input  wire                     frf_valid,
    input  wire [    `RPK_FU_W-1:0] frf_unit,
    input  wire [   `RPK_FOP_W-1:0] frf_op,
    input  wire [              1:0] frf_q,
    input  wire [              3:0] frf_m,
    input  wire                     frf_modn,
    input  wire [  `RPK_FRF_RW-1:0] frf_d,
    input  wire [  `RPK_FRF_RW-1:0] frf_a,
    input  wire [  `RPK_FRF_RW-1:0] frf_b,
    input  wire [    `RPK_EK_W-1:0] frf_k,
    input  wire [  `RPK_OPM_AW-1:0] frf_addr,
    input  wire                     frf_mm,
    input  wire [   `RPK_SEL_W-1:0] frf_sel,
    input  wire                     frf_swap_t,
    input  wire                     frf_swap_f,
    output wire [  `RPK_FUNITS-1:0] frf_done,
    output wire [ `RPK_FFLAG_W-1:0] frf_flags,
    input  wire                     cap_valid,
    input  wire                     cap_mm,
    input  wire [  `RPK_FRF_RW-1:0] cap_a,
    input  wire [  `RPK_FRF_RW-1:0] cap_b,
    input  wire [              1:0] cap_en,
    input  wire [              1:0] fr_res_valid,
    input  wire [              1:0] fr_res_ctx,
    input  wire [              7:0] fr_res_quad,
    input  wire [2*`RPK_WIDE_W-1:0] fr_res_data,
    output wire                     fr_load_valid,
    output wire                     fr_load_mm,
    output wire [   `RPK_SEL_W-1:0] fr_load_sel,
    output wire [              3:0] fr_load_quad,
    output wire [  `RPK_WIDE_W-1:0] fr_load_data,
    output wire                     mem_en,
    output wire                     mem_we,
    output wire [  `RPK_OPM_AW-1:0] mem_addr,
    output wire [  `RPK_WORD_W-1:0] mem_wdata,
    input  wire [  `RPK_WORD_W-1:0] mem_rdata,
    output wire [ `RPK_CLASS_W-1:0] const_curve,    // to rpk_ecc_curves quad port
    output wire [    `RPK_EK_W-1:0] const_k,
    output wire [              1:0] const_index,
    input  wire [  `RPK_WIDE_W-1:0] const_data,
    output wire                     fault_swap,
    output wire                     fault_cmd,
    input  wire                     zeroize,
    output wire                     zeroize_busy
);

  localparam QW = `RPK_WIDE_W;
  localparam QUADS = `RPK_FRF_QUADS;
  localparam RW = QUADS * QW;
  localparam RAW = `RPK_FRF_RW;
  localparam FILE_W = `RPK_FRF_REGS * RW;
  localparam [3:0] REG_WORDS = QUADS * `RPK_QUAD_WORDS;

  // command decode
  wire [`RPK_FUNITS-1:0] unit_hit;
  wire [`RPK_FUNITS-1:0] unit_busy;
  wire [`RPK_FUNITS-1:0] unit_start;
  wire                   op_lane;
  wire                   op_xfer;
  wire                   op_load;
  wire                   q_legal;
  wire                   m_legal;
  wire                   uses_m;
  wire                   op_ok;
  wire                   legal;
  wire                   cmd_bad;

  assign op_lane = (frf_op <= `RPK_FOP_SUBI);
  assign op_xfer = (frf_op >= `RPK_FOP_LDM) && (frf_op <= `RPK_FOP_SETMOD);
  assign op_load = (frf_op == `RPK_FOP_LOAD);
  assign uses_m = (frf_op == `RPK_FOP_LDM) || (frf_op == `RPK_FOP_STM);
  assign q_legal = (frf_q != 2'd0);
  assign m_legal = (frf_m != 4'd0) && (frf_m <= REG_WORDS);

  assign op_ok = ((frf_unit == `RPK_FU_LANE0) || (frf_unit == `RPK_FU_LANE1)) ? op_lane :
                 (frf_unit == `RPK_FU_XFER) ? op_xfer : op_load;
  assign legal = op_ok && (uses_m ? m_legal : q_legal);

  genvar u;
  generate
    for (u = 0; u < `RPK_FUNITS; u = u + 1) begin : g_unit
      assign unit_hit[u]   = frf_valid && (frf_unit == u);
      assign unit_start[u] = unit_hit[u] && legal && !unit_busy[u] && !zeroize;
    end
  endgenerate

  assign cmd_bad = frf_valid && (!legal || ((unit_hit & unit_busy) != {`RPK_FUNITS{1'b0}}));

  // storage
  wire [    FILE_W-1:0] file;
  wire [        RW-1:0] mod_p;
  wire [        RW-1:0] mod_n;
  wire [           6:0] wr_en;
  wire [     7*RAW-1:0] wr_reg;
  wire [   7*QUADS-1:0] wr_quads;
  wire [7*QUADS*QW-1:0] wr_data;
  wire [           1:0] mod_en;
  wire [        RW-1:0] xfer_data;
  wire                  clash;

  rpk_ecc_frf_store u_store (
      .clk     (clk),
      .zeroize (zeroize),
      .wr_en   (wr_en),
      .wr_reg  (wr_reg),
      .wr_quads(wr_quads),
      .wr_data (wr_data),
      .mod_en  (mod_en),
      .mod_data(xfer_data),
      .file    (file),
      .mod_p   (mod_p),
      .mod_n   (mod_n),
      .clash   (clash)
  );

  // lanes
  wire [1:0] lane_done;
  wire [1:0] lane_fault_swap;
  wire [`RPK_FFLAG_W-1:0] lane_flags[0:1];

  generate
    for (u = 0; u < 2; u = u + 1) begin : g_lane
      rpk_ecc_frf_lane u_lane (
          .clk         (clk),
          .rst_n       (rst_n),
          .zeroize     (zeroize),
          .start       (unit_start[`RPK_FU_LANE0+u]),
          .start_op    (frf_op),
          .start_q     (frf_q),
          .start_modn  (frf_modn),
          .start_d     (frf_d),
          .start_a     (frf_a),
          .start_b     (frf_b),
          .start_swap_t(frf_swap_t),
          .start_swap_f(frf_swap_f),
          .file        (file),
          .mod_p       (mod_p),
          .mod_n       (mod_n),
          .busy        (unit_busy[`RPK_FU_LANE0+u]),
          .done        (lane_done[u]),
          .flags       (lane_flags[u]),
          .wr_en       (wr_en[2*u+:2]),
          .wr_reg      (wr_reg[2*u*RAW+:2*RAW]),
          .wr_data     (wr_data[2*u*RW+:2*RW]),
          .fault_swap  (lane_fault_swap[u])
      );
      assign wr_quads[2*u*QUADS+:2*QUADS] = {2 * QUADS{1'b1}};
    end
  endgenerate

  // transfer unit
  wire xfer_done;
  wire xfer_wr_en;
  wire [RAW-1:0] xfer_wr_reg;

  rpk_ecc_frf_xfer u_xfer (
      .clk        (clk),
      .rst_n      (rst_n),
      .zeroize    (zeroize),
      .start      (unit_start[`RPK_FU_XFER]),
      .start_op   (frf_op),
      .start_q    (frf_q),
      .start_m    (frf_m),
      .start_modn (frf_modn),
      .start_d    (frf_d),
      .start_a    (frf_a),
      .start_k    (frf_k),
      .start_addr (frf_addr),
      .file       (file),
      .busy       (unit_busy[`RPK_FU_XFER]),
      .done       (xfer_done),
      .wr_en      (xfer_wr_en),
      .wr_reg     (xfer_wr_reg),
      .wr_data    (xfer_data),
      .mod_en     (mod_en),
      .mem_en     (mem_en),
      .mem_we     (mem_we),
      .mem_addr   (mem_addr),
      .mem_wdata  (mem_wdata),
      .mem_rdata  (mem_rdata),
      .const_k    (const_k),
      .const_index(const_index),
      .const_data (const_data)
  );

  assign wr_en[4] = xfer_wr_en;
  assign wr_reg[4*RAW+:RAW] = xfer_wr_reg;
  assign wr_quads[4*QUADS+:QUADS] = {QUADS{1'b1}};
  assign wr_data[4*RW+:RW] = xfer_data;
  assign const_curve = curve;

  // load unit
  wire load_done;

  rpk_ecc_frf_load u_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .zeroize   (zeroize),
      .start     (unit_start[`RPK_FU_LOAD]),
      .start_q   (frf_q),
      .start_a   (frf_a),
      .start_mm  (frf_mm),
      .start_sel (frf_sel),
      .file      (file),
      .busy      (unit_busy[`RPK_FU_LOAD]),
      .done      (load_done),
      .load_valid(fr_load_valid),
      .load_mm   (fr_load_mm),
      .load_sel  (fr_load_sel),
      .load_quad (fr_load_quad),
      .load_data (fr_load_data)
  );

  // captures, one per multiplier
  wire [1:0] cap_fault;

  generate
    for (u = 0; u < 2; u = u + 1) begin : g_cap
      rpk_ecc_frf_cap u_cap (
          .clk      (clk),
          .rst_n    (rst_n),
          .zeroize  (zeroize),
          .arm      (cap_valid && (cap_mm == u)),
          .arm_a    (cap_a),
          .arm_b    (cap_b),
          .arm_en   (cap_en),
          .res_valid(fr_res_valid[u]),
          .res_ctx  (fr_res_ctx[u]),
          .res_quad (fr_res_quad[4*u+:4]),
          .res_data (fr_res_data[u*QW+:QW]),
          .wr_en    (wr_en[5+u]),
          .wr_reg   (wr_reg[(5+u)*RAW+:RAW]),
          .wr_quads (wr_quads[(5+u)*QUADS+:QUADS]),
          .wr_data  (wr_data[(5+u)*RW+:RW]),
          .fault    (cap_fault[u])
      );
    end
  endgenerate

  // responses and faults
  reg fault_cmd_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_cmd_reg <= 1'b0;
    end else begin
      fault_cmd_reg <= !zeroize && (cmd_bad || clash || (cap_fault != 2'b00));
    end
  end

  // zeroize clears every data flop at its first edge and again at each edge
  // it is held. Busy covers the first two cycles and then falls while zeroize
  // is still held, since the fault monitor holds zeroize until busy falls.
  // The count ignores rst_n so that a reset held with zeroize cannot keep
  // busy high.
  localparam [1:0] CLEAR_CYCLES = 2'd2;

  reg [1:0] clear_count_reg;

  always @(posedge clk) begin
    if (!zeroize) begin
      clear_count_reg <= 2'd0;
    end else if (clear_count_reg != CLEAR_CYCLES) begin
      clear_count_reg <= clear_count_reg + 1'b1;
    end
  end

  assign frf_done[`RPK_FU_LANE0] = lane_done[0];
  assign frf_done[`RPK_FU_LANE1] = lane_done[1];
  assign frf_done[`RPK_FU_XFER] = xfer_done;
  assign frf_done[`RPK_FU_LOAD] = load_done;
  assign frf_flags = lane_flags[0] | lane_flags[1];
  assign fault_swap = |lane_fault_swap;
  assign fault_cmd = fault_cmd_reg;
  assign zeroize_busy = zeroize && (clear_count_reg != CLEAR_CYCLES);

endmodule
