`include "rpk_defs.vh"

module rpk_keystore (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_key_valid,
    output wire                     s_key_ready,
    input  wire [  `RPK_SLOT_W-1:0] s_key_slot,
    input  wire [   `RPK_KEY_W-1:0] s_key_data,
    input  wire                     s_key_last,
    output wire [`RPK_SLOTS*32-1:0] slot_status,
    input  wire [   `RPK_SLOTS-1:0] zeroize_slots,
    input  wire                     zeroize_all,
    output wire                     zeroize_busy,
    output wire                     zeroized,
    input  wire [  `RPK_SLOT_W-1:0] job_slot,
    input  wire                     job_inline,
    input  wire [ `RPK_CLASS_W-1:0] job_type,
    input  wire [ `RPK_CLASS_W-1:0] job_class,
    input  wire [   `RPK_GEN_W-1:0] job_gen,
    input  wire                     job_end,
    input  wire                     pair_commit,
    input  wire                     pair_drop,
    input  wire                     cmd_valid,
    input  wire [  `RPK_UNIT_W-1:0] cmd_unit,
    input  wire [ `RPK_CMDOP_W-1:0] cmd_op,
    input  wire [  `RPK_OPM_AW-1:0] cmd_d,
    input  wire                     cmd_imm,
    output wire                     done,
    output wire                     key_err,
    output wire                     key_mem_en,
    output wire                     key_mem_we,
    output wire [  `RPK_OPM_AW-1:0] key_mem_addr,
    output wire [  `RPK_WORD_W-1:0] key_mem_wdata,
    input  wire [  `RPK_WORD_W-1:0] mem_rdata,
    output wire                     fault_ecc,
    output wire                     fault_state
);

  localparam SLOTS = `RPK_SLOTS;
  localparam SW = `RPK_SLOT_W;
  localparam GW = `RPK_GEN_W;
  localparam AW = `RPK_OPM_AW;
  localparam KAW = `RPK_KS_AW;
  localparam SAW = `RPK_KS_SLOT_AW;
  localparam CNT_W = 16;
  localparam LOAD_W = 10;
  localparam FW = 7;

  function class_fits;
    input [`RPK_CLASS_W-1:0] key_type;
    input [`RPK_CLASS_W-1:0] cls;
    begin
      class_fits = ((key_type == `RPK_KEY_TYPE_RSA) && (cls >= `RPK_CLASS_MIN) &&
                    (cls <= `RPK_CLASS_MAX)) ||
                   ((key_type == `RPK_KEY_TYPE_ECC) && (cls >= `RPK_CURVE_P256) &&
                    (cls <= `RPK_CURVE_X25519));
    end
  endfunction

  // slots, with complements of the control bits
  reg     [       SLOTS-1:0] valid_reg;
  reg     [       SLOTS-1:0] valid_n_reg;
  reg     [       SLOTS-1:0] error_reg;
  reg     [       SLOTS-1:0] sel_reg;
  reg     [       SLOTS-1:0] sel_n_reg;
  reg     [             3:0] type_reg             [0:SLOTS-1];
  reg     [`RPK_CLASS_W-1:0] class_reg            [0:SLOTS-1];
  reg     [          GW-1:0] gen_reg              [0:SLOTS-1];
  reg     [       SLOTS-1:0] valid_next;
  reg     [       SLOTS-1:0] sel_next;

  // key port load
  reg                        load_reg;
  reg     [          SW-1:0] load_slot_reg;
  reg                        load_ecc_reg;
  reg     [`RPK_CLASS_W-1:0] load_class_reg;
  reg                        load_bad_reg;
  reg     [      LOAD_W-1:0] load_count_reg;
  reg     [      LOAD_W-1:0] load_expect_reg;
  reg     [             3:0] load_index_reg;
  reg     [          FW-1:0] load_word_reg;

  // zeroization
  reg                        zeroize_all_last_reg;
  reg                        zeroized_reg;

  // lock and shadow pair
  reg                        lock_reg;
  reg                        lock_n_reg;
  reg     [          SW-1:0] lock_slot_reg;
  reg     [          GW-1:0] lock_gen_reg;
  reg                        pair_pend_reg;
  reg                        pair_bad_reg;
  reg                        pair_bad_n_reg;
  reg                        pair_bad_next;

  // command
  reg                        busy_reg;
  reg                        busy_n_reg;
  reg     [`RPK_CMDOP_W-1:0] op_reg;
  reg     [          SW-1:0] slot_reg;
  reg     [          GW-1:0] cmd_gen_reg;
  reg                        ecc_reg;
  reg     [`RPK_CLASS_W-1:0] cmd_class_reg;
  reg                        inline_reg;
  reg                        fits_reg;
  reg     [          AW-1:0] d_reg;
  reg                        ok_reg;
  reg                        src_reg;
  reg                        pair_ok_reg;
  reg                        bank_reg;
  reg                        lost_reg;
  reg                        lost_n_reg;
  reg                        lost_next;
  reg     [       CNT_W-1:0] remain_reg;
  reg     [       CNT_W-1:0] left_reg;
  reg     [             3:0] index_reg;
  reg     [          FW-1:0] word_reg;
  reg                        done_reg;
  reg                        key_err_reg;

  // copy out, two cycles behind the key read
  reg                        out_valid_reg;
  reg                        out_ones_reg;
  reg                        out_low_reg;
  reg     [          AW-1:0] out_addr_reg;
  reg                        km_en_reg;
  reg                        km_we_reg;
  reg                        km_ones_reg;
  reg                        km_low_reg;
  reg     [          AW-1:0] km_addr_reg;

  // pair write-back, four cycles behind the operand read
  reg     [             2:0] pw_pipe_reg;
  reg     [         KAW-1:0] pw_addr_pipe_reg     [      0:2];
  reg                        pw_valid_reg;
  reg     [         KAW-1:0] pw_addr_reg;
  reg     [ `RPK_WORD_W-1:0] pw_data_reg;

  reg                        fault_ecc_reg;
  reg                        fault_state_reg;

  wire                       mem_busy;
  wire    [       SLOTS-1:0] clearing;
  wire    [             1:0] ram_held;
  wire    [ `RPK_WORD_W-1:0] rd_data;
  wire                       rd_valid;
  wire                       rd_double;

  integer                    s;
  integer                    j;

  // zeroize requests
  wire    [       SLOTS-1:0] zeroize_req;
  reg     [       SLOTS-1:0] erase_req;

  assign zeroize_req = zeroize_slots | {SLOTS{zeroize_all && !zeroize_all_last_reg}};

  // key port
  wire                    key_fire;
  wire                    head_fire;
  wire                    body_fire;
  wire                    head_free;
  wire [`RPK_CLASS_W-1:0] head_type;
  wire [`RPK_CLASS_W-1:0] head_class;
  wire                    head_ok;
  wire                    head_ecc;
  wire [      LOAD_W-1:0] head_l;
  wire [      LOAD_W-1:0] head_expect;
  wire                    load_present;
  wire [         SAW-1:0] load_offset;
  wire [          AW-1:0] load_vector;
  wire [          FW-1:0] load_len;
  wire                    load_over;
  wire                    load_write;
  wire                    load_good;
  wire [         KAW-1:0] load_addr;

  assign head_free = !(lock_reg && (lock_slot_reg == s_key_slot));
  // the alarm's zeroize drops for a cycle when it starts again, which must not open the port
  assign s_key_ready = rst_n && zeroized_reg && !mem_busy && !zeroize_all &&
      !zeroize_all_last_reg && (load_reg ? !busy_reg : head_free);
  assign key_fire = s_key_valid && s_key_ready;
  assign head_fire = key_fire && !load_reg;
  assign body_fire = key_fire && load_reg;

  assign head_type = s_key_data[`RPK_KEY_HDR_TYPE];
  assign head_class = s_key_data[`RPK_KEY_HDR_CLASS];
  assign head_ok = class_fits(head_type, head_class);
  assign head_ecc = (head_type == `RPK_KEY_TYPE_ECC);
  assign head_l = {{(LOAD_W - 4) {1'b0}}, head_class[3:0]};
  assign head_expect = head_ecc ?
      `RPK_KEY_ECC_WORDS(head_class)
      : ((head_l << 5) + (head_l << 3) + (head_l << 2) + 1'b1);

  rpk_keystore_field u_load_field (
      .load   (1'b1),
      .op     (`RPK_KEY_PUB),
      .ecc    (load_ecc_reg),
      .index  (load_index_reg),
      .cls    (load_class_reg),
      .bank   (1'b0),
      .d      ({AW{1'b0}}),
      .present(load_present),
      .words  (load_len),
      .offset (load_offset),
      .vector (load_vector)
  );

  assign load_over  = (load_count_reg == load_expect_reg);
  assign load_write = body_fire && !load_bad_reg && !load_over && load_present;
  assign load_good  = !load_bad_reg && !load_over && ((load_count_reg + 1'b1) == load_expect_reg);
  assign load_addr  = {load_slot_reg, load_offset + {2'b00, load_word_reg}};

  // command issue
  wire             issue;
  wire             job_ecc;
  wire             job_fits;
  wire             slot_match;
  wire             load_waiting;
  wire             sec_ok;
  wire             issue_ok;
  wire             issue_pair_ok;
  wire [CNT_W-1:0] issue_words;
  wire [CNT_W-1:0] job_l;
  wire [CNT_W-1:0] job_m;

  assign issue = cmd_valid && (cmd_unit == `RPK_UNIT_KEY) && !busy_reg;
  assign job_ecc = (job_type == `RPK_KEY_TYPE_ECC);
  assign job_fits = class_fits(job_type, job_class);
  assign slot_match = valid_reg[job_slot] && job_fits && (type_reg[job_slot] == job_type[3:0]) &&
      (class_reg[job_slot] == job_class) && (gen_reg[job_slot] == job_gen) && !clearing[job_slot];
  assign load_waiting = s_key_valid && !load_reg && (s_key_slot == job_slot);
  assign sec_ok = slot_match && !lock_reg && !load_waiting;
  assign issue_ok = !job_inline &&
      (((cmd_op == `RPK_KEY_PUB) && slot_match) || ((cmd_op == `RPK_KEY_SEC) && sec_ok));
  assign issue_pair_ok = !job_inline && (cmd_op == `RPK_KEY_PAIR) && slot_match && !job_ecc &&
      lock_reg && (lock_slot_reg == job_slot) && (lock_gen_reg == job_gen);
  assign job_l = {{(CNT_W - `RPK_CLASS_W) {1'b0}}, job_class};
  assign job_m = {{(CNT_W - 7) {1'b0}}, `RPK_ECC_M(job_class)};

  // words walked; an ecc KEY_PUB walks one empty position
  assign issue_words = (cmd_op == `RPK_KEY_PUB) ? (job_ecc ? 16'd1 : ((job_l << 3) + 1'b1)) :
      (cmd_op == `RPK_KEY_SEC) ? (job_ecc ? job_m : ((job_l << 5) + (job_l << 2))) :
      (cmd_op == `RPK_KEY_PAIR) ? (job_l << 4) : {CNT_W{1'b0}};

  // copy walk, one word a cycle
  wire           walk;
  wire           walk_present;
  wire [SAW-1:0] walk_offset;
  wire [ AW-1:0] walk_vector;
  wire [ FW-1:0] walk_len;
  wire           walk_move;
  wire           walk_refused;
  wire           walk_read;
  wire           walk_pair;
  wire [KAW-1:0] walk_key_addr;
  wire [ AW-1:0] walk_opm_addr;
  wire           pw_refused;
  wire           pw_go;
  wire           slot_stale;

  assign walk = busy_reg && (left_reg != {CNT_W{1'b0}});

  rpk_keystore_field u_walk_field (
      .load   (1'b0),
      .op     (op_reg),
      .ecc    (ecc_reg),
      .index  (index_reg),
      .cls    (cmd_class_reg),
      .bank   (bank_reg),
      .d      (d_reg),
      .present(walk_present),
      .words  (walk_len),
      .offset (walk_offset),
      .vector (walk_vector)
  );

  assign walk_move = walk && fits_reg && !inline_reg && walk_present;
  assign walk_key_addr = {slot_reg, walk_offset + {2'b00, word_reg}};
  assign walk_opm_addr = walk_vector + {{(AW - FW) {1'b0}}, word_reg};

  // a reload or zeroize of the slot since issue turns every later access away
  assign slot_stale = (gen_reg[slot_reg] != cmd_gen_reg) || !valid_reg[slot_reg] ||
      clearing[slot_reg];
  assign walk_refused = ram_held[slot_reg[SW-1]] || slot_stale;
  assign walk_read = walk_move && src_reg && (op_reg != `RPK_KEY_PAIR) && !walk_refused;
  assign walk_pair = walk_move && pair_ok_reg && (op_reg == `RPK_KEY_PAIR);
  assign pw_refused = ram_held[slot_reg[SW-1]] || slot_stale;
  assign pw_go = pw_valid_reg && !pw_refused;

  // refusals on two rails
  // A refusal counts when either rail holds it, so one upset can neither release a result nor
  // select a half-written pair. The rails' mismatch raises fault_state.
  wire lost;
  wire pair_bad;

  assign lost = lost_reg || !lost_n_reg;
  assign pair_bad = pair_bad_reg || !pair_bad_n_reg;

  always @(*) begin
    lost_next = lost_reg;
    if (issue) begin
      lost_next = 1'b0;
    end else if (busy_reg && ((walk_move && src_reg && (op_reg != `RPK_KEY_PAIR) && walk_refused) ||
                              (pw_valid_reg && pw_refused))) begin
      lost_next = 1'b1;
    end

    pair_bad_next = pair_bad_reg;
    if (issue && issue_pair_ok) begin
      pair_bad_next = 1'b0;
    end
    if (pw_valid_reg && pw_refused) begin
      pair_bad_next = 1'b1;
    end
  end

  // key ram port, commands first
  wire                   acc_en;
  wire                   acc_we;
  wire [        KAW-1:0] acc_addr;
  wire [`RPK_WORD_W-1:0] acc_wdata;

  assign acc_en = walk_read || pw_go || load_write;
  assign acc_we = !walk_read;
  assign acc_addr = walk_read ? walk_key_addr : (pw_valid_reg ? pw_addr_reg : load_addr);
  assign acc_wdata = pw_valid_reg ? pw_data_reg : s_key_data;

  rpk_keystore_mem u_mem (
      .clk        (clk),
      .rst_n      (rst_n),
      .acc_en     (acc_en),
      .acc_we     (acc_we),
      .acc_addr   (acc_addr),
      .acc_wdata  (acc_wdata),
      .rd_data    (rd_data),
      .rd_valid   (rd_valid),
      .rd_double  (rd_double),
      .zeroize_req(zeroize_req),
      .erase_req  (erase_req),
      .ram_held   (ram_held),
      .clearing   (clearing),
      .busy       (mem_busy)
  );

  // erase the old key before a body is written, and a failed body after it
  always @(*) begin
    erase_req = {SLOTS{1'b0}};
    if (head_fire || (body_fire && s_key_last && !load_good)) begin
      erase_req[head_fire?s_key_slot : load_slot_reg] = 1'b1;
    end
  end

  // load sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      load_reg        <= 1'b0;
      load_slot_reg   <= {SW{1'b0}};
      load_ecc_reg    <= 1'b0;
      load_class_reg  <= {`RPK_CLASS_W{1'b0}};
      load_bad_reg    <= 1'b0;
      load_count_reg  <= {LOAD_W{1'b0}};
      load_expect_reg <= {LOAD_W{1'b0}};
      load_index_reg  <= 4'd0;
      load_word_reg   <= {FW{1'b0}};
    end else begin
      if (head_fire && !s_key_last) begin
        load_reg        <= 1'b1;
        load_slot_reg   <= s_key_slot;
        load_ecc_reg    <= head_ecc;
        load_class_reg  <= head_class;
        load_bad_reg    <= !head_ok || zeroize_req[s_key_slot];
        load_count_reg  <= {LOAD_W{1'b0}};
        load_expect_reg <= head_expect;
        load_index_reg  <= 4'd0;
        load_word_reg   <= {FW{1'b0}};
      end else if (body_fire) begin
        if (s_key_last) begin
          load_reg <= 1'b0;
        end
        if (load_over) begin
          load_bad_reg <= 1'b1;
        end else begin
          load_count_reg <= load_count_reg + 1'b1;
        end
        if (!load_bad_reg && load_present) begin
          if (load_word_reg == load_len - 1'b1) begin
            load_index_reg <= load_index_reg + 1'b1;
            load_word_reg  <= {FW{1'b0}};
          end else begin
            load_word_reg <= load_word_reg + 1'b1;
          end
        end
      end
      // a zeroize in the middle of a load discards the rest of it
      if (load_reg && zeroize_req[load_slot_reg]) begin
        load_bad_reg <= 1'b1;
      end
    end
  end

  // slot state
  always @(*) begin
    valid_next = valid_reg;
    sel_next   = sel_reg;
    if (head_fire) begin
      valid_next[s_key_slot] = 1'b0;
    end
    if (body_fire && s_key_last) begin
      valid_next[load_slot_reg] = load_good;
      sel_next[load_slot_reg]   = 1'b0;
    end
    if (pair_commit && pair_pend_reg && !pair_bad && lock_reg && !busy_reg &&
        valid_reg[lock_slot_reg] && (gen_reg[lock_slot_reg] == lock_gen_reg)) begin
      sel_next[lock_slot_reg] = !sel_reg[lock_slot_reg];
    end
    valid_next = valid_next & ~zeroize_req;
    sel_next   = sel_next & ~zeroize_req;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {SLOTS{1'b0}};
      valid_n_reg <= {SLOTS{1'b1}};
      sel_reg     <= {SLOTS{1'b0}};
      sel_n_reg   <= {SLOTS{1'b1}};
      error_reg   <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        type_reg[s]  <= 4'd0;
        class_reg[s] <= {`RPK_CLASS_W{1'b0}};
        gen_reg[s]   <= {GW{1'b0}};
      end
    end else begin
      // complements move only by the change, so an upset stays a mismatch
      valid_reg   <= valid_next;
      valid_n_reg <= valid_n_reg ^ valid_next ^ valid_reg;
      sel_reg     <= sel_next;
      sel_n_reg   <= sel_n_reg ^ sel_next ^ sel_reg;

      if (head_fire) begin
        error_reg[s_key_slot] <= s_key_last;
        type_reg[s_key_slot]  <= s_key_last ? 4'd0 : head_type[3:0];
        class_reg[s_key_slot] <= s_key_last ? {`RPK_CLASS_W{1'b0}} : head_class;
        gen_reg[s_key_slot]   <= gen_reg[s_key_slot] + 1'b1;
      end
      if (body_fire && s_key_last && !load_good) begin
        error_reg[load_slot_reg] <= 1'b1;
        type_reg[load_slot_reg]  <= 4'd0;
        class_reg[load_slot_reg] <= {`RPK_CLASS_W{1'b0}};
      end

      for (s = 0; s < SLOTS; s = s + 1) begin
        if (zeroize_req[s]) begin
          error_reg[s] <= 1'b0;
          type_reg[s]  <= 4'd0;
          class_reg[s] <= {`RPK_CLASS_W{1'b0}};
          if (!(head_fire && (s_key_slot == s[SW-1:0]))) begin
            gen_reg[s] <= gen_reg[s] + 1'b1;
          end
        end
      end
    end
  end

  // zeroization status
  always @(posedge clk) begin
    if (!rst_n) begin
      zeroize_all_last_reg <= 1'b0;
      zeroized_reg         <= 1'b0;
    end else begin
      zeroize_all_last_reg <= zeroize_all;
      if (!mem_busy) begin
        zeroized_reg <= 1'b1;
      end
    end
  end

  // lock from a passing KEY_SEC to the end of the job
  always @(posedge clk) begin
    if (!rst_n) begin
      lock_reg      <= 1'b0;
      lock_n_reg    <= 1'b1;
      lock_slot_reg <= {SW{1'b0}};
      lock_gen_reg  <= {GW{1'b0}};
      pair_pend_reg <= 1'b0;
      pair_bad_reg  <= 1'b0;
      pair_bad_n_reg <= 1'b1;
    end else begin
      if (issue && issue_ok && (cmd_op == `RPK_KEY_SEC)) begin
        lock_reg      <= 1'b1;
        lock_n_reg    <= 1'b0;
        lock_slot_reg <= job_slot;
        lock_gen_reg  <= job_gen;
      end else if (job_end) begin
        lock_reg   <= 1'b0;
        lock_n_reg <= 1'b1;
      end

      if (issue && issue_pair_ok) begin
        pair_pend_reg <= 1'b1;
      end else if (pair_commit || pair_drop || job_end) begin
        pair_pend_reg <= 1'b0;
      end
      pair_bad_reg   <= pair_bad_next;
      pair_bad_n_reg <= pair_bad_n_reg ^ pair_bad_next ^ pair_bad_reg;
    end
  end

  // command sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg      <= 1'b0;
      busy_n_reg    <= 1'b1;
      op_reg        <= `RPK_KEY_PUB;
      slot_reg      <= {SW{1'b0}};
      cmd_gen_reg   <= {GW{1'b0}};
      ecc_reg       <= 1'b0;
      cmd_class_reg <= {`RPK_CLASS_W{1'b0}};
      inline_reg    <= 1'b0;
      fits_reg      <= 1'b0;
      d_reg         <= {AW{1'b0}};
      ok_reg        <= 1'b0;
      src_reg       <= 1'b0;
      pair_ok_reg   <= 1'b0;
      bank_reg      <= 1'b0;
      lost_reg      <= 1'b0;
      lost_n_reg    <= 1'b1;
      remain_reg    <= {CNT_W{1'b0}};
      left_reg      <= {CNT_W{1'b0}};
      index_reg     <= 4'd0;
      word_reg      <= {FW{1'b0}};
      done_reg      <= 1'b0;
      key_err_reg   <= 1'b0;
    end else begin
      done_reg    <= 1'b0;
      key_err_reg <= 1'b0;
      lost_reg    <= lost_next;
      lost_n_reg  <= lost_n_reg ^ lost_next ^ lost_reg;
      if (issue) begin
        busy_reg      <= 1'b1;
        busy_n_reg    <= 1'b0;
        op_reg        <= cmd_op;
        slot_reg      <= job_slot;
        cmd_gen_reg   <= job_gen;
        ecc_reg       <= job_ecc;
        cmd_class_reg <= job_class;
        inline_reg    <= job_inline;
        fits_reg      <= job_fits;
        d_reg         <= cmd_d;
        ok_reg        <= issue_ok;
        src_reg       <= issue_ok && ((cmd_op == `RPK_KEY_PUB) || cmd_imm);
        pair_ok_reg   <= issue_pair_ok;
        bank_reg      <= (cmd_op == `RPK_KEY_PAIR) ? !sel_reg[job_slot] : sel_reg[job_slot];
        remain_reg    <= issue_words + 16'd5;
        left_reg      <= issue_words;
        index_reg     <= 4'd0;
        word_reg      <= {FW{1'b0}};
      end else if (busy_reg) begin
        remain_reg <= remain_reg - 1'b1;
        if (walk) begin
          left_reg <= left_reg - 1'b1;
          if (walk_move) begin
            if (word_reg == walk_len - 1'b1) begin
              index_reg <= index_reg + 1'b1;
              word_reg  <= {FW{1'b0}};
            end else begin
              word_reg <= word_reg + 1'b1;
            end
          end
        end
        // A write-back word turned away by a held ram fails the job, so no result leaves
        // without its pair. A zeroize of the job's own slot erases the pair anyway and does not.
        if (remain_reg == 16'd1) begin
          busy_reg <= 1'b0;
          busy_n_reg <= 1'b1;
          done_reg <= 1'b1;
          key_err_reg <= !inline_reg &&
              (((op_reg == `RPK_KEY_PUB) || (op_reg == `RPK_KEY_SEC)) ?
               (!ok_reg || lost || slot_stale) :
               (op_reg == `RPK_KEY_PAIR) ? (lost && !slot_stale) : 1'b1);
        end
      end
    end
  end

  // operand memory port
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_ones_reg  <= 1'b0;
      out_low_reg   <= 1'b0;
      out_addr_reg  <= {AW{1'b0}};
      km_en_reg     <= 1'b0;
      km_we_reg     <= 1'b0;
      km_ones_reg   <= 1'b0;
      km_low_reg    <= 1'b0;
      km_addr_reg   <= {AW{1'b0}};
    end else begin
      out_valid_reg <= walk_move && (op_reg != `RPK_KEY_PAIR);
      out_ones_reg  <= !walk_read;
      // the rsa fill puts 1 in every word, the ecc fill is the scalar 1
      out_low_reg   <= !ecc_reg || ((index_reg == 4'd0) && (word_reg == {FW{1'b0}}));
      out_addr_reg  <= walk_opm_addr;
      if (op_reg == `RPK_KEY_PAIR) begin
        km_en_reg   <= walk_pair;
        km_we_reg   <= 1'b0;
        km_ones_reg <= 1'b0;
        km_low_reg  <= 1'b0;
        km_addr_reg <= walk_opm_addr;
      end else begin
        km_en_reg   <= out_valid_reg;
        km_we_reg   <= out_valid_reg;
        km_ones_reg <= out_ones_reg;
        km_low_reg  <= out_low_reg;
        km_addr_reg <= out_addr_reg;
      end
    end
  end

  // pair write-back pipe
  always @(posedge clk) begin
    if (!rst_n) begin
      pw_pipe_reg  <= 3'b000;
      pw_valid_reg <= 1'b0;
    end else begin
      pw_pipe_reg  <= {pw_pipe_reg[1:0], walk_pair};
      pw_valid_reg <= pw_pipe_reg[2];
    end
  end

  always @(posedge clk) begin
    pw_addr_pipe_reg[0] <= walk_key_addr;
    for (j = 1; j < 3; j = j + 1) begin
      pw_addr_pipe_reg[j] <= pw_addr_pipe_reg[j-1];
    end
    pw_addr_reg <= pw_addr_pipe_reg[2];
    pw_data_reg <= pw_pipe_reg[2] ? mem_rdata : {`RPK_WORD_W{1'b0}};
  end

  // faults
  always @(posedge clk) begin
    if (!rst_n) begin
      fault_ecc_reg   <= 1'b0;
      fault_state_reg <= 1'b0;
    end else begin
      fault_ecc_reg <= rd_valid && rd_double;
      fault_state_reg <= (valid_reg != ~valid_n_reg) || (sel_reg != ~sel_n_reg) ||
          (lock_reg == lock_n_reg) || (busy_reg == busy_n_reg) || (lost_reg == lost_n_reg) ||
          (pair_bad_reg == pair_bad_n_reg);
    end
  end

  // The lock holds the key port from the KEY_SEC issue, but LOCKED reads 1 only once the copy
  // has ended. A zeroize seen before that still fails the job, so the bit must not promise more.
  wire sec_walk;

  assign sec_walk = busy_reg && (op_reg == `RPK_KEY_SEC);

  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : gen_status
      assign slot_status[g*32+`RPK_SS_VALID] = valid_reg[g];
      assign slot_status[g*32+`RPK_SS_ERROR] = error_reg[g];
      assign slot_status[g*32+`RPK_SS_LOADING] = load_reg && (load_slot_reg == g);
      assign slot_status[g*32+`RPK_SS_LOCKED] = lock_reg && (lock_slot_reg == g) && !sec_walk;
      assign slot_status[g*32+4+:4] = type_reg[g];
      assign slot_status[g*32+8+:8] = class_reg[g];
      assign slot_status[g*32+16+:16] = gen_reg[g];
    end
  endgenerate

  assign zeroize_busy = mem_busy;
  assign zeroized = zeroized_reg;
  assign done = done_reg;
  assign key_err = key_err_reg;
  assign key_mem_en = km_en_reg;
  assign key_mem_we = km_we_reg;
  assign key_mem_addr = km_addr_reg;
  assign key_mem_wdata = km_ones_reg ? {{(`RPK_WORD_W - 1) {1'b0}}, km_low_reg} : rd_data;
  assign fault_ecc = fault_ecc_reg;
  assign fault_state = fault_state_reg;

  wire unused_bits = ^{s_key_data[`RPK_KEY_W-1:16], job_type[7:4], ok_reg, load_vector};

endmodule
