`include "rpk_defs.vh"

module tb_opmem (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   active_bank,
    input  wire                   a_en,
    input  wire                   a_we,
    input  wire [`RPK_OPM_AW-1:0] a_addr,
    input  wire [`RPK_WORD_W-1:0] a_wdata,
    output wire [`RPK_WORD_W-1:0] a_rdata,
    input  wire                   d_en,
    input  wire                   d_we,
    input  wire                   d_bank,
    input  wire [`RPK_OPM_AW-1:0] d_addr,
    input  wire [`RPK_WORD_W-1:0] d_wdata,
    output wire [`RPK_CODE_W-1:0] d_rcode,
    input  wire                   k_en,
    input  wire                   k_we,
    input  wire [`RPK_OPM_AW-1:0] k_addr,
    input  wire [`RPK_WORD_W-1:0] k_wdata,
    output wire [`RPK_WORD_W-1:0] k_rdata,
    input  wire                   scrub_req,
    input  wire                   scrub_bank,
    input  wire [`RPK_OPM_AW-1:0] scrub_last,
    output wire                   scrub_busy,
    output wire                   scrub_done,
    input  wire                   zeroize,
    output wire                   zeroize_busy,
    output wire [            1:0] sec_corrected,
    output wire                   ded_fault,
    output wire                   fault_conflict,
    input  wire                   inject_en,
    input  wire                   inject_bank,
    input  wire [`RPK_OPM_AW-1:0] inject_addr,
    input  wire [`RPK_CODE_W-1:0] inject_mask,
    output wire [2*`RPK_WORD_W-1:0] macro_latch
);

  // data bits only, the check bits of a zeroed word hold the fold of its place
  assign macro_latch = {
    u_dut.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.rd_out[24:0],
    u_dut.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.rd_out,
    u_dut.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.rd_out[24:0],
    u_dut.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.rd_out
  };

  rpk_opmem u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .active_bank   (active_bank),
      .a_en          (a_en),
      .a_we          (a_we),
      .a_addr        (a_addr),
      .a_wdata       (a_wdata),
      .a_rdata       (a_rdata),
      .d_en          (d_en),
      .d_we          (d_we),
      .d_bank        (d_bank),
      .d_addr        (d_addr),
      .d_wdata       (d_wdata),
      .d_rcode       (d_rcode),
      .k_en          (k_en),
      .k_we          (k_we),
      .k_addr        (k_addr),
      .k_wdata       (k_wdata),
      .k_rdata       (k_rdata),
      .scrub_req     (scrub_req),
      .scrub_bank    (scrub_bank),
      .scrub_last    (scrub_last),
      .scrub_busy    (scrub_busy),
      .scrub_done    (scrub_done),
      .zeroize       (zeroize),
      .zeroize_busy  (zeroize_busy),
      .sec_corrected (sec_corrected),
      .ded_fault     (ded_fault),
      .fault_conflict(fault_conflict)
  );

  // bit errors go straight into the macro models, low 39 bits in column 0
  always @(posedge clk) begin
    if (inject_en) begin
      if (inject_bank) begin
        u_dut.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[inject_addr] <=
            u_dut.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[inject_addr] ^ inject_mask[38:0];
        u_dut.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem[inject_addr] <=
            u_dut.gen_bank[1].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem[inject_addr] ^ {6'd0, inject_mask[71:39]};
      end else begin
        u_dut.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[inject_addr] <=
            u_dut.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_col[0].u_macro.mem[inject_addr] ^ inject_mask[38:0];
        u_dut.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem[inject_addr] <=
            u_dut.gen_bank[0].u_ram.gen_macro.gen_row[0].gen_col[1].u_macro.mem[inject_addr] ^ {6'd0, inject_mask[71:39]};
      end
    end
  end

endmodule
