`include "rpk_defs.vh"

module rpk_keystore_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    s_key_valid,
    input logic                    s_key_ready,
    input logic [ `RPK_SLOT_W-1:0] s_key_slot,
    input logic [  `RPK_KEY_W-1:0] s_key_data,
    input logic                    s_key_last,
    input logic [  `RPK_SLOTS-1:0] zeroize_slots,
    input logic                    zeroize_all,
    input logic                    zeroize_busy,
    input logic                    zeroized,
    input logic [  `RPK_SLOTS-1:0] clearing,
    input logic [  `RPK_SLOTS-1:0] valid_reg,
    input logic                    load_reg,
    input logic [ `RPK_SLOT_W-1:0] load_slot_reg,
    input logic                    lock_reg,
    input logic [ `RPK_SLOT_W-1:0] lock_slot_reg,
    input logic                    cmd_valid,
    input logic [ `RPK_UNIT_W-1:0] cmd_unit,
    input logic [`RPK_CMDOP_W-1:0] cmd_op,
    input logic [ `RPK_OPM_AW-1:0] cmd_d,
    input logic [`RPK_CLASS_W-1:0] job_type,
    input logic [`RPK_CLASS_W-1:0] job_class,
    input logic                    done,
    input logic                    key_err,
    input logic                    key_mem_en,
    input logic                    key_mem_we,
    input logic [ `RPK_OPM_AW-1:0] key_mem_addr,
    input logic                    acc_en,
    input logic                    acc_we,
    input logic [  `RPK_KS_AW-1:0] acc_addr
);

  localparam CYCLE_W = 16;
  localparam [CYCLE_W-1:0] BOUND = `RPK_ZEROIZE_BOUND;
  localparam [CYCLE_W-1:0] SLOT_BOUND = `RPK_SLOT_ZEROIZE_BOUND;

  logic [    CYCLE_W-1:0] remain;
  logic [    CYCLE_W-1:0] words;
  logic [    CYCLE_W-1:0] since_reset;
  logic [`RPK_SLOTS*CYCLE_W-1:0] waited;
  logic [ `RPK_SLOTS-1:0] counting;
  logic [ `RPK_SLOTS-1:0] by_all;
  logic                   zeroize_all_last;
  logic [ `RPK_SLOTS-1:0] requested;
  logic                   ecc_pub;
  logic                   ecc_sec;
  logic [`RPK_OPM_AW-1:0] ecc_first;
  logic [`RPK_OPM_AW-1:0] ecc_last;
  wire                    key_cmd = cmd_valid && (cmd_unit == `RPK_UNIT_KEY);
  wire                    job_ecc = (job_type == `RPK_KEY_TYPE_ECC);
  wire  [`RPK_OPM_AW-1:0] job_m = `RPK_OPM_AW'(`RPK_ECC_M(job_class));

  always_comb begin
    case (cmd_op)
      `RPK_KEY_PUB:  words = job_ecc ? CYCLE_W'(1) : CYCLE_W'(`RPK_KEY_PUB_WORDS(job_class));
      `RPK_KEY_SEC:  words = job_ecc ? CYCLE_W'(job_m) : CYCLE_W'(`RPK_KEY_SEC_WORDS(job_class));
      `RPK_KEY_PAIR: words = CYCLE_W'(`RPK_KEY_PAIR_WORDS(job_class));
      default:       words = '0;
    endcase
  end

  // cycles to the expected done of the command in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain <= '0;
    end else if (key_cmd && (remain == '0)) begin
      remain <= CYCLE_W'(`RPK_T_KEY(words));
    end else if (remain != '0) begin
      remain <= remain - 1'b1;
    end
  end

  a_done_exact :
  assert property (@(posedge clk) disable iff (!rst_n) done == (remain == CYCLE_W'(1)));
  a_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) key_err |-> done);
  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) key_cmd |-> (remain == '0));
  a_mem_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) key_mem_en |-> (remain != '0));

  // ecc commands write only the scalar's m words from cmd_d
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_pub   <= 1'b0;
      ecc_sec   <= 1'b0;
      ecc_first <= '0;
      ecc_last  <= '0;
    end else if (key_cmd && (remain == '0)) begin
      ecc_pub   <= job_ecc && (cmd_op == `RPK_KEY_PUB);
      ecc_sec   <= job_ecc && (cmd_op == `RPK_KEY_SEC);
      ecc_first <= cmd_d;
      ecc_last  <= cmd_d + job_m - 1'b1;
    end
  end

  a_ecc_pub_silent :
  assert property (@(posedge clk) disable iff (!rst_n) key_mem_en |-> !ecc_pub);
  a_ecc_sec_field :
  assert property (@(posedge clk) disable iff (!rst_n)
                   key_mem_en && ecc_sec |->
                   key_mem_we && (key_mem_addr >= ecc_first) && (key_mem_addr <= ecc_last));

  // key port
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_key_ready);
  a_ready_zeroize :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (zeroize_busy || zeroize_all || !zeroized) |-> !s_key_ready);
  a_ready_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_key_valid && !load_reg && lock_reg && (s_key_slot == lock_slot_reg)) |->
                   !s_key_ready);
  a_source_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_key_valid && !s_key_ready |=> s_key_valid && $stable(
      s_key_slot
  ) && $stable(
      s_key_data
  ) && $stable(
      s_key_last
  ));

  // slot state
  a_loading_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) load_reg |-> !valid_reg[load_slot_reg]);
  a_clearing_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) (valid_reg & clearing) == '0);
  a_no_write_while_valid_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   acc_en && acc_we |-> !clearing[acc_addr[`RPK_KS_AW-1:`RPK_KS_SLOT_AW]]);

  // zeroization bound, from reset and from each request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (!zeroized && (since_reset != '1)) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  a_zeroized_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !zeroized |-> (since_reset < BOUND));

  assign requested = zeroize_slots | {`RPK_SLOTS{zeroize_all && !zeroize_all_last}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zeroize_all_last <= 1'b0;
    end else begin
      zeroize_all_last <= zeroize_all;
    end
  end

  rpk_keystore_wait #(
      .CYCLE_W(CYCLE_W)
  ) u_wait (
      .clk        (clk),
      .rst_n      (rst_n),
      .requested  (requested),
      .request_all(zeroize_all),
      .clearing   (clearing),
      .active     ({u_mem.gen_ram[1].active_reg, u_mem.gen_ram[0].active_reg}),
      .restart    ({u_mem.gen_ram[1].restart, u_mem.gen_ram[0].restart}),
      .advance    ({u_mem.gen_ram[1].advance, u_mem.gen_ram[0].advance}),
      .tail       ({u_mem.gen_ram[1].tail_reg, u_mem.gen_ram[0].tail_reg}),
      .cur        ({u_mem.gen_ram[1].cur_reg, u_mem.gen_ram[0].cur_reg}),
      .tail_slot  ({u_mem.gen_ram[1].tail_slot_reg, u_mem.gen_ram[0].tail_slot_reg}),
      .word       ({u_mem.gen_ram[1].word_reg, u_mem.gen_ram[0].word_reg}),
      .last       ({u_mem.gen_ram[1].last_reg, u_mem.gen_ram[0].last_reg}),
      .tail_len   ({u_mem.gen_ram[1].tail_len_reg, u_mem.gen_ram[0].tail_len_reg}),
      .counting   (counting),
      .by_all     (by_all),
      .waited     (waited)
  );

  for (genvar g = 0; g < `RPK_SLOTS; g++) begin : gen_bound
    a_zeroize_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
                     waited[g*CYCLE_W+:CYCLE_W] <= (by_all[g] ? BOUND : SLOT_BOUND));
    a_zeroize_empty :
    assert property (@(posedge clk) disable iff (!rst_n) requested[g] |=> !valid_reg[g]);
  end

  c_waiting_load :
  cover property (@(posedge clk) s_key_valid && !s_key_ready && lock_reg);
  c_key_err :
  cover property (@(posedge clk) key_err);
  c_ecc_copy :
  cover property (@(posedge clk) key_mem_en && ecc_sec);

endmodule

bind rpk_keystore rpk_keystore_chk u_keystore_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_key_valid  (s_key_valid),
    .s_key_ready  (s_key_ready),
    .s_key_slot   (s_key_slot),
    .s_key_data   (s_key_data),
    .s_key_last   (s_key_last),
    .zeroize_slots(zeroize_slots),
    .zeroize_all  (zeroize_all),
    .zeroize_busy (zeroize_busy),
    .zeroized     (zeroized),
    .clearing     (clearing),
    .valid_reg    (valid_reg),
    .load_reg     (load_reg),
    .load_slot_reg(load_slot_reg),
    .lock_reg     (lock_reg),
    .lock_slot_reg(lock_slot_reg),
    .cmd_valid    (cmd_valid),
    .cmd_unit     (cmd_unit),
    .cmd_op       (cmd_op),
    .cmd_d        (cmd_d),
    .job_type     (job_type),
    .job_class    (job_class),
    .done         (done),
    .key_err      (key_err),
    .key_mem_en   (key_mem_en),
    .key_mem_we   (key_mem_we),
    .key_mem_addr (key_mem_addr),
    .acc_en       (acc_en),
    .acc_we       (acc_we),
    .acc_addr     (acc_addr)
);
