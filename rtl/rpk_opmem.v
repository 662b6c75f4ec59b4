`include "rpk_defs.vh"

module rpk_opmem (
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
    output wire                   fault_conflict
);

  localparam BANKS = 2;
  localparam integer LAST_INDEX = `RPK_OPM_DEPTH - 1;
  localparam [`RPK_OPM_AW-1:0] LAST_ADDR = LAST_INDEX[`RPK_OPM_AW-1:0];

  reg                    zeroize_busy_reg;
  reg                    zeroize_read_reg;
  reg                    zeroize_seen_reg;
  reg  [`RPK_OPM_AW-1:0] zeroize_addr_reg;
  reg  [`RPK_OPM_AW-1:0] zeroize_stop_reg;
  reg                    scrub_busy_reg;
  reg                    scrub_bank_reg;
  reg  [`RPK_OPM_AW-1:0] scrub_addr_reg;
  reg  [`RPK_OPM_AW-1:0] scrub_last_reg;
  reg                    scrub_done_reg;

  reg                    a_read_reg;
  reg                    a_read_bank_reg;
  reg                    k_read_reg;
  reg                    k_read_bank_reg;
  reg                    d_read_reg;
  reg                    d_read_bank_reg;
  reg  [`RPK_WORD_W-1:0] a_rdata_reg;
  reg  [`RPK_WORD_W-1:0] k_rdata_reg;
  reg  [`RPK_CODE_W-1:0] d_rcode_reg;
  reg  [      BANKS-1:0] sec_reg;
  reg                    ded_reg;
  reg                    conflict_reg;
  reg  [      BANKS-1:0] sec_bank;

  wire                   clearing;
  wire                   zeroize_rise;
  wire [`RPK_OPM_AW-1:0] zeroize_addr_next;
  wire                   a_go;
  wire                   k_go;
  wire [      BANKS-1:0] arith_hit;
  wire [      BANKS-1:0] dma_hit;
  wire [      BANKS-1:0] dma_go;
  wire                   scrub_blocked;
  wire                   scrub_go;
  wire                   conflict;

  reg  [ `RPK_ECC_W-1:0] a_fold_reg;
  reg  [ `RPK_ECC_W-1:0] k_fold_reg;
  reg  [ `RPK_ECC_W-1:0] d_fold_reg;

  wire [      BANKS-1:0] unused_bank_valid;
  wire [`RPK_CODE_W-1:0] bank_code         [0:BANKS-1];
  wire [ `RPK_ECC_W-1:0] a_fold;
  wire [ `RPK_ECC_W-1:0] k_fold;
  wire [ `RPK_ECC_W-1:0] d_fold;
  wire [`RPK_CODE_W-1:0] a_code;
  wire [`RPK_CODE_W-1:0] k_code;
  wire [`RPK_CODE_W-1:0] d_code;
  wire [`RPK_WORD_W-1:0] a_data;
  wire [`RPK_WORD_W-1:0] k_data;
  wire [`RPK_WORD_W-1:0] unused_d_data;
  wire [`RPK_CODE_W-1:0] unused_a_fixed;
  wire [`RPK_CODE_W-1:0] unused_k_fixed;
  wire [`RPK_CODE_W-1:0] d_fixed;
  wire                   a_single;
  wire                   a_double;
  wire                   k_single;
  wire                   k_double;
  wire                   d_single;
  wire                   d_double;
  wire                   a_live;
  wire                   k_live;
  wire                   d_live;

  // port arbitration
  assign clearing = zeroize || zeroize_busy_reg;
  assign a_go = a_en && !clearing;
  assign k_go = k_en && !a_en && !clearing;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_hit
      assign arith_hit[b] = (a_en || k_en) && (active_bank == b);
      assign dma_hit[b]   = d_en && (d_bank == b);
      assign dma_go[b]    = dma_hit[b] && !arith_hit[b] && !clearing;
    end
  endgenerate

  assign scrub_blocked = arith_hit[scrub_bank_reg] || dma_hit[scrub_bank_reg];
  assign scrub_go = scrub_busy_reg && !clearing && !scrub_blocked;

  assign conflict = !clearing && ((a_en && k_en) ||
                                  (|(arith_hit & dma_hit)) ||
                                  (scrub_busy_reg && scrub_blocked));

  // zeroization of both banks, started by reset or a rising zeroize; a last
  // read of a zeroed word leaves zeros in the macros' output latches
  assign zeroize_rise = zeroize && !zeroize_seen_reg;
  assign zeroize_addr_next = (zeroize_addr_reg == LAST_ADDR) ? {`RPK_OPM_AW{1'b0}} :
      zeroize_addr_reg + 1'b1;

  // A zeroize that rises again during the pass moves its end to the word before the present
  // one, so the pass goes once round from here and keeps the earlier request's order.
  always @(posedge clk) begin
    if (!rst_n) begin
      zeroize_busy_reg <= 1'b1;
      zeroize_read_reg <= 1'b0;
      zeroize_seen_reg <= 1'b0;
      zeroize_addr_reg <= {`RPK_OPM_AW{1'b0}};
      zeroize_stop_reg <= LAST_ADDR;
    end else begin
      zeroize_seen_reg <= zeroize;
      if (zeroize_busy_reg) begin
        if (zeroize_rise) begin
          zeroize_read_reg <= 1'b0;
          zeroize_stop_reg <= (zeroize_addr_reg == {`RPK_OPM_AW{1'b0}}) ? LAST_ADDR :
              zeroize_addr_reg - 1'b1;
          if (!zeroize_read_reg) begin
            zeroize_addr_reg <= zeroize_addr_next;
          end
        end else if (zeroize_read_reg) begin
          zeroize_busy_reg <= 1'b0;
          zeroize_read_reg <= 1'b0;
        end else begin
          zeroize_addr_reg <= zeroize_addr_next;
          if (zeroize_addr_reg == zeroize_stop_reg) begin
            zeroize_read_reg <= 1'b1;
          end
        end
      end else if (zeroize_rise) begin
        zeroize_busy_reg <= 1'b1;
        zeroize_addr_reg <= {`RPK_OPM_AW{1'b0}};
        zeroize_stop_reg <= LAST_ADDR;
      end
    end
  end

  // scrub of one bank
  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_busy_reg <= 1'b0;
      scrub_bank_reg <= 1'b0;
      scrub_addr_reg <= {`RPK_OPM_AW{1'b0}};
      scrub_last_reg <= LAST_ADDR;
      scrub_done_reg <= 1'b0;
    end else begin
      scrub_done_reg <= 1'b0;
      if (!scrub_busy_reg) begin
        if (scrub_req) begin
          scrub_busy_reg <= 1'b1;
          scrub_bank_reg <= scrub_bank;
          scrub_addr_reg <= {`RPK_OPM_AW{1'b0}};
          scrub_last_reg <= scrub_last;
        end
      end else if (scrub_go) begin
        scrub_addr_reg <= scrub_addr_reg + 1'b1;
        if (scrub_addr_reg == scrub_last_reg) begin
          scrub_busy_reg <= 1'b0;
          scrub_done_reg <= 1'b1;
        end
      end
    end
  end

  // banks
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : gen_bank
      reg                    en;
      reg                    we;
      reg  [`RPK_OPM_AW-1:0] addr;
      reg  [`RPK_WORD_W-1:0] wdata;
      wire [`RPK_CODE_W-1:0] dcode;
      wire [`RPK_CODE_W-1:0] wcode;
      wire [ `RPK_ECC_W-1:0] wfold;

      always @(*) begin
        en    = 1'b0;
        we    = 1'b0;
        addr  = a_addr;
        wdata = {`RPK_WORD_W{1'b0}};
        if (zeroize_busy_reg) begin
          en   = 1'b1;
          we   = !zeroize_read_reg;
          addr = zeroize_addr_reg;
        end else if (a_go && (active_bank == b)) begin
          en    = 1'b1;
          we    = a_we;
          addr  = a_addr;
          wdata = a_wdata;
        end else if (k_go && (active_bank == b)) begin
          en    = 1'b1;
          we    = k_we;
          addr  = k_addr;
          wdata = k_wdata;
        end else if (dma_go[b]) begin
          en    = 1'b1;
          we    = d_we;
          addr  = d_addr;
          wdata = d_wdata;
        end else if (scrub_go && (scrub_bank_reg == b)) begin
          en   = 1'b1;
          we   = 1'b1;
          addr = scrub_addr_reg;
        end
      end

      // every write, scrub and zeroize included, carries the fold of its place
      rpk_secded_enc u_enc (
          .data(wdata),
          .code(dcode)
      );

      rpk_opm_fold u_wfold (
          .bank(b[0]),
          .addr(addr),
          .fold(wfold)
      );

      assign wcode = dcode ^ {wfold, {`RPK_WORD_W{1'b0}}};

      rpk_ram_sp #(
          .WIDTH(`RPK_CODE_W),
          .DEPTH(`RPK_OPM_DEPTH)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .zeroize(clearing),
          .en     (en),
          .we     (we),
          .addr   (addr),
          .wdata  (wcode),
          .rdata  (bank_code[b]),
          .valid  (unused_bank_valid[b])
      );
    end
  endgenerate

  // place of each port's read as it was issued
  rpk_opm_fold u_afold (
      .bank(active_bank),
      .addr(a_addr),
      .fold(a_fold)
  );

  rpk_opm_fold u_kfold (
      .bank(active_bank),
      .addr(k_addr),
      .fold(k_fold)
  );

  rpk_opm_fold u_dfold (
      .bank(d_bank),
      .addr(d_addr),
      .fold(d_fold)
  );

  always @(posedge clk) begin
    a_fold_reg <= a_fold;
    k_fold_reg <= k_fold;
    d_fold_reg <= d_fold;
  end

  // check of each read against the place it was issued for, so that a word
  // from another place is uncorrectable
  assign a_code = bank_code[a_read_bank_reg] ^ {a_fold_reg, {`RPK_WORD_W{1'b0}}};
  assign k_code = bank_code[k_read_bank_reg] ^ {k_fold_reg, {`RPK_WORD_W{1'b0}}};
  assign d_code = bank_code[d_read_bank_reg] ^ {d_fold_reg, {`RPK_WORD_W{1'b0}}};

  rpk_secded_dec u_adec (
      .code      (a_code),
      .data      (a_data),
      .code_fixed(unused_a_fixed),
      .single_err(a_single),
      .double_err(a_double)
  );

  rpk_secded_dec u_kdec (
      .code      (k_code),
      .data      (k_data),
      .code_fixed(unused_k_fixed),
      .single_err(k_single),
      .double_err(k_double)
  );

  rpk_secded_dec u_ddec (
      .code      (d_code),
      .data      (unused_d_data),
      .code_fixed(d_fixed),
      .single_err(d_single),
      .double_err(d_double)
  );

  assign a_live = a_read_reg && !clearing;
  assign k_live = k_read_reg && !clearing;
  assign d_live = d_read_reg && !clearing;

  // read return, second cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      a_read_reg      <= 1'b0;
      a_read_bank_reg <= 1'b0;
      k_read_reg      <= 1'b0;
      k_read_bank_reg <= 1'b0;
      d_read_reg      <= 1'b0;
      d_read_bank_reg <= 1'b0;
    end else begin
      a_read_reg      <= a_go && !a_we;
      a_read_bank_reg <= active_bank;
      k_read_reg      <= k_go && !k_we;
      k_read_bank_reg <= active_bank;
      d_read_reg      <= (|dma_go) && !d_we;
      d_read_bank_reg <= d_bank;
    end
  end

  // corrected single errors by bank
  always @(*) begin
    sec_bank = {BANKS{1'b0}};
    sec_bank[a_read_bank_reg] = a_live && a_single;
    sec_bank[k_read_bank_reg] = sec_bank[k_read_bank_reg] || (k_live && k_single);
    sec_bank[d_read_bank_reg] = sec_bank[d_read_bank_reg] || (d_live && d_single);
  end

  // a read still in flight when zeroization starts returns zero, and the dma
  // codeword keeps the fold of its place for the check before the bus
  always @(posedge clk) begin
    if (!rst_n) begin
      a_rdata_reg  <= {`RPK_WORD_W{1'b0}};
      k_rdata_reg  <= {`RPK_WORD_W{1'b0}};
      d_rcode_reg  <= {`RPK_CODE_W{1'b0}};
      sec_reg      <= {BANKS{1'b0}};
      ded_reg      <= 1'b0;
      conflict_reg <= 1'b0;
    end else begin
      a_rdata_reg  <= a_live ? a_data : {`RPK_WORD_W{1'b0}};
      k_rdata_reg  <= k_live ? k_data : {`RPK_WORD_W{1'b0}};
      d_rcode_reg  <= d_live ? (d_fixed ^ {d_fold_reg, {`RPK_WORD_W{1'b0}}}) : {`RPK_CODE_W{1'b0}};
      sec_reg      <= sec_bank;
      ded_reg      <= (a_live && a_double) || (k_live && k_double) || (d_live && d_double);
      conflict_reg <= conflict;
    end
  end

  assign a_rdata        = a_rdata_reg;
  assign k_rdata        = k_rdata_reg;
  assign d_rcode        = d_rcode_reg;
  assign sec_corrected  = sec_reg;
  assign ded_fault      = ded_reg;
  assign fault_conflict = conflict_reg;
  assign scrub_busy     = scrub_busy_reg;
  assign scrub_done     = scrub_done_reg;
  assign zeroize_busy   = zeroize_busy_reg;

endmodule
