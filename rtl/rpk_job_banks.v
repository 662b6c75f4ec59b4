`include "rpk_defs.vh"

module rpk_job_banks (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   abort_clear,
    input  wire                   zeroize_busy,
    output wire                   avail,
    output wire                   alloc_bank,
    input  wire                   alloc,
    input  wire [`RPK_OPM_AW-1:0] alloc_last,
    input  wire [            1:0] release_banks,
    output wire                   clean,
    output wire                   scrub_req,
    output wire                   scrub_bank,
    output wire [`RPK_OPM_AW-1:0] scrub_last,
    input  wire                   scrub_done,
    output wire                   fault_state
);

  localparam BANKS = 2;

  reg     [      BANKS-1:0] busy_reg;
  reg     [      BANKS-1:0] dirty_reg;
  reg     [`RPK_OPM_AW-1:0] last_reg          [0:BANKS-1];
  reg                       active_reg;
  reg                       active_bank_reg;
  reg     [      BANKS-1:0] busy_n_reg;
  reg     [      BANKS-1:0] dirty_n_reg;
  reg     [`RPK_OPM_AW-1:0] last_n_reg        [0:BANKS-1];
  reg                       active_n_reg;
  reg                       active_bank_n_reg;
  reg                       fault_state_reg;

  wire    [      BANKS-1:0] free;
  wire                      pick;
  wire                      go;
  wire                      bad;

  integer                   b;

  // allocation
  assign free = ~busy_reg & ~dirty_reg & {BANKS{!zeroize_busy}};
  assign avail = |free;
  assign alloc_bank = free[0] ? 1'b0 : 1'b1;

  // one scrub at a time, each up to the layout end of the job that held the bank
  assign pick = dirty_reg[0] ? 1'b0 : 1'b1;
  assign go = !active_reg && (|dirty_reg) && !zeroize_busy;
  assign scrub_req = go;
  assign scrub_bank = pick;
  assign scrub_last = last_reg[pick];
  assign clean = !(|dirty_reg) && !active_reg;

  // each mark is held with its complement
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg          <= {BANKS{1'b0}};
      busy_n_reg        <= {BANKS{1'b1}};
      dirty_reg         <= {BANKS{1'b0}};
      dirty_n_reg       <= {BANKS{1'b1}};
      active_reg        <= 1'b0;
      active_n_reg      <= 1'b1;
      active_bank_reg   <= 1'b0;
      active_bank_n_reg <= 1'b1;
    end else begin
      if (abort_clear) begin
        busy_reg    <= {BANKS{1'b0}};
        busy_n_reg  <= {BANKS{1'b1}};
        dirty_reg   <= dirty_reg | busy_reg;
        dirty_n_reg <= dirty_n_reg & busy_n_reg;
      end else begin
        if (alloc) begin
          busy_reg[alloc_bank]   <= 1'b1;
          busy_n_reg[alloc_bank] <= 1'b0;
        end
        for (b = 0; b < BANKS; b = b + 1) begin
          if (release_banks[b]) begin
            busy_reg[b]    <= 1'b0;
            busy_n_reg[b]  <= 1'b1;
            dirty_reg[b]   <= 1'b1;
            dirty_n_reg[b] <= 1'b0;
          end
        end
      end

      // The operand memory starts and ends a clear whatever abort_clear does, so both are booked
      // in that cycle too. The bank under clear is never busy, so its clean mark is written after
      // the abort's merge.
      if (go) begin
        active_reg        <= 1'b1;
        active_n_reg      <= 1'b0;
        active_bank_reg   <= pick;
        active_bank_n_reg <= !pick;
      end else if (scrub_done) begin
        active_reg                   <= 1'b0;
        active_n_reg                 <= 1'b1;
        dirty_reg[active_bank_reg]   <= 1'b0;
        dirty_n_reg[active_bank_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        last_reg[b]   <= `RPK_LAY_PRV_LAST;
        last_n_reg[b] <= ~`RPK_LAY_PRV_LAST;
      end
    end else if (alloc && !abort_clear) begin
      last_reg[alloc_bank]   <= alloc_last;
      last_n_reg[alloc_bank] <= ~alloc_last;
    end
  end

  // a mark equal to its complement is a state fault, flagged a cycle later
  assign bad = ((busy_reg ^ busy_n_reg) != {BANKS{1'b1}}) ||
      ((dirty_reg ^ dirty_n_reg) != {BANKS{1'b1}}) || (active_reg == active_n_reg) ||
      (active_bank_reg == active_bank_n_reg) || (last_reg[0] != ~last_n_reg[0]) ||
      (last_reg[1] != ~last_n_reg[1]);

  always @(posedge clk) begin
    if (!rst_n) begin
      fault_state_reg <= 1'b0;
    end else begin
      fault_state_reg <= bad;
    end
  end

  assign fault_state = fault_state_reg;

endmodule
