`ifndef RPK_DEFS_VH
`define RPK_DEFS_VH

// datapath widths
`define RPK_WORD_W          64
`define RPK_ECC_W           8
`define RPK_CODE_W          72
`define RPK_MAX_M           64
`define RPK_M_W             7
`define RPK_WIDE_W          256
`define RPK_OPM_AW          11
`define RPK_OPM_DEPTH       2048
`define RPK_RD_LAT          2

// operand memory secded, check column of data bit i in bits 8i+7:8i
`define RPK_SECDED_H        512'h8fc7e3f1f87c3e1fe0d0b070c8a868985838c4a4649454348c4c2c1cc2a2629252328a4a2a1a864626160ec1a16191513189492919854525150d834323130b07
`define RPK_OPM_CLEAR_BOUND (`RPK_OPM_DEPTH + 8)

// operand memory place fold, column of word address bit i in bits 8i+7:8i and
// of the bank in bits 95:88, all of even weight
`define RPK_OPM_FOLD_COLUMNS 96'he2ff1d6a5f508b56870f7727
`define RPK_OPM_FOLD_BASE    8'h7f

// bus widths
`define RPK_AXI_AW          48
`define RPK_AXI_DW          128
`define RPK_AXI_SW          16
`define RPK_AXI_IDW         1
`define RPK_AXI_MAX_BURST   16
`define RPK_AXI_MAX_OUTST   8
`define RPK_AXIL_AW         16
`define RPK_AXIL_DW         32
`define RPK_ENT_W           64
`define RPK_KEY_W           64

// rings and slots
`define RPK_RINGS           4
`define RPK_RING_W          2
`define RPK_SLOTS           8
`define RPK_SLOT_W          3
`define RPK_SEQ_W           16

// opcodes
`define RPK_OP_W            8
`define RPK_OP_RSA_PUBLIC   8'h01
`define RPK_OP_RSA_CRT      8'h02
`define RPK_OP_DH_MODEXP    8'h03
`define RPK_OP_ECDSA_SIGN   8'h10
`define RPK_OP_ECDSA_VERIFY 8'h11
`define RPK_OP_ECDH         8'h12
`define RPK_OP_X25519       8'h13

// length classes and curves
`define RPK_CLASS_W         8
`define RPK_CLASS_MIN       8'd1
`define RPK_CLASS_MAX       8'd8
`define RPK_CURVE_P256      8'd1
`define RPK_CURVE_P384      8'd2
`define RPK_CURVE_P521      8'd3
`define RPK_CURVE_X25519    8'd4

// descriptor beat 0
`define RPK_D0_OPCODE       7:0
`define RPK_D0_CLASS        15:8
`define RPK_D0_FLAGS        23:16
`define RPK_D0_SLOT         31:24
`define RPK_D0_TAG          63:32
`define RPK_D0_KEYPTR       127:64
// descriptor beat 1 and 2
`define RPK_D1_SRC0         63:0
`define RPK_D1_SRC1         127:64
`define RPK_D2_SRC2         63:0
`define RPK_D2_DST          127:64
// descriptor flags
`define RPK_FLAG_KEY_INLINE 0
`define RPK_FLAG_IRQ        1
`define RPK_FLAGS_DEFINED   8'h03
`define RPK_DESC_BYTES      64
`define RPK_DESC_BEATS      4
`define RPK_CPL_OFFSET      48
`define RPK_BYTES_W         13
`define RPK_TAG_W           32

// completion record
`define RPK_CPL_DONE        0
`define RPK_CPL_ERR         15:8
`define RPK_CPL_SEQ         31:16
`define RPK_CPL_TAG         63:32

// error codes
`define RPK_ERR_W               8
`define RPK_ERR_OK              8'h00
`define RPK_ERR_BAD_OPCODE      8'h01
`define RPK_ERR_BAD_CLASS       8'h02
`define RPK_ERR_BAD_FLAGS       8'h03
`define RPK_ERR_BAD_POINTER     8'h04
`define RPK_ERR_DESC_BUS        8'h05
`define RPK_ERR_READ_BUS        8'h06
`define RPK_ERR_WRITE_BUS       8'h07
`define RPK_ERR_BAD_MODULUS     8'h08
`define RPK_ERR_BAD_OPERAND     8'h09
`define RPK_ERR_BAD_EXPONENT    8'h0a
`define RPK_ERR_BAD_POINT       8'h0b
`define RPK_ERR_BAD_SCALAR      8'h0c
`define RPK_ERR_BAD_SIGNATURE   8'h0d
`define RPK_ERR_KEY_SLOT        8'h0e
`define RPK_ERR_CHECK           8'h0f
`define RPK_ERR_ENTROPY_STALL   8'h10
`define RPK_ERR_ENTROPY_FAIL    8'h11
`define RPK_ERR_ABORTED         8'h12
`define RPK_ERR_FAULT           8'h13
`define RPK_ERR_INTEGRITY       8'h14
`define RPK_ERR_UNSUPPORTED     8'h15
`define RPK_ERR_CPL_BUS         8'h16
`define RPK_ERR_BAD_NONCE       8'h17
`define RPK_ERR_LAST            8'h17

// register map, control page
`define RPK_REG_ID              16'h0000
`define RPK_REG_VERSION         16'h0004
`define RPK_REG_CTRL            16'h0008
`define RPK_REG_STATUS          16'h000c
`define RPK_REG_SLOT_ZEROIZE    16'h0010
`define RPK_REG_ALARM           16'h0014
`define RPK_REG_SLOT_STATUS     16'h0040
`define RPK_REG_ERRCNT          16'h0080
`define RPK_ID_VALUE            32'h52504b41
`define RPK_VERSION_VALUE       32'h00010000
`define RPK_CTRL_ENGINE_ABORT   0
`define RPK_STATUS_ZEROIZED     0
`define RPK_STATUS_ALARM        1
`define RPK_STATUS_ABORTING     2
`define RPK_STATUS_DMA_IDLE     3
`define RPK_STATUS_CAUSE        15:8
`define RPK_ZEROIZE_ALL         8
`define RPK_ALARM_ON            0
`define RPK_ALARM_CAUSE         15:8

// register map, ring pages
`define RPK_RING_PAGE           16'h0100
`define RPK_RING_PAGE_SHIFT     8
`define RPK_RREG_BASE_LO        8'h00
`define RPK_RREG_BASE_HI        8'h04
`define RPK_RREG_SIZE           8'h08
`define RPK_RREG_DOORBELL       8'h0c
`define RPK_RREG_HEAD           8'h10
`define RPK_RREG_TAIL           8'h14
`define RPK_RREG_WIN_BASE_LO    8'h18
`define RPK_RREG_WIN_BASE_HI    8'h1c
`define RPK_RREG_WIN_LIMIT_LO   8'h20
`define RPK_RREG_WIN_LIMIT_HI   8'h24
`define RPK_RREG_WEIGHT         8'h28
`define RPK_RREG_CTRL           8'h2c
`define RPK_RREG_STATUS         8'h30
`define RPK_RREG_IRQ_STATUS     8'h34
`define RPK_RREG_IRQ_ENABLE     8'h38
`define RPK_RCTRL_ENABLE        0
`define RPK_RCTRL_ABORT         1
`define RPK_RSTAT_ENABLED       0
`define RPK_RSTAT_BUSY          1
`define RPK_RSTAT_ABORTING      2
`define RPK_RSTAT_PENDING       31:16
`define RPK_IRQ_DONE            0
`define RPK_IRQ_ERROR           1
`define RPK_RING_LOG2_MIN       1
`define RPK_RING_LOG2_MAX       10
`define RPK_WEIGHT_MAX          16
`define RPK_WIN_SHIFT           12

// arithmetic command port
`define RPK_UNIT_W          3
`define RPK_UNIT_MM0        3'd0
`define RPK_UNIT_MM1        3'd1
`define RPK_UNIT_LANE0      3'd2
`define RPK_UNIT_LANE1      3'd3
`define RPK_UNIT_CONST      3'd4
`define RPK_UNIT_KEY        3'd5
`define RPK_UNITS           6
`define RPK_CMDOP_W         4

// command bus grant
`define RPK_GRANT_W         2
`define RPK_GRANT_NONE      2'd0
`define RPK_GRANT_VAL       2'd1
`define RPK_GRANT_EXP       2'd2
`define RPK_GRANT_ECC       2'd3

// multiplier operations
`define RPK_MM_LOAD         4'd0
`define RPK_MM_LOADW        4'd1
`define RPK_MM_MUL          4'd2
`define RPK_MM_LADDER       4'd3
`define RPK_MM_MUL_OUT      4'd4
// load target mask bits
`define RPK_SEL_W           5
`define RPK_SEL_N           0
`define RPK_SEL_XA          1
`define RPK_SEL_YA          2
`define RPK_SEL_XB          3
`define RPK_SEL_YB          4

// add/subtract lane operations
`define RPK_LANE_MODADD     4'd0
`define RPK_LANE_MODSUB     4'd1
`define RPK_LANE_ADD        4'd2
`define RPK_LANE_SUB        4'd3
`define RPK_LANE_CMP        4'd4
`define RPK_LANE_COPY       4'd5
`define RPK_LANE_SEL        4'd6
`define RPK_LANE_DBL        4'd7
`define RPK_LANE_PROBE      4'd8
`define RPK_LANE_CONST      4'd9
`define RPK_LANE_ENT        4'd10

// constant unit operations
`define RPK_CONST_W         4'd0
`define RPK_CONST_RMODN     4'd1
`define RPK_CONST_R2        4'd2
`define RPK_CONST_WMAC      4'd3
`define RPK_CONST_R2PREP    4'd4

// lane flags
`define RPK_LFLAG_W         4
`define RPK_LFLAG_LT        0
`define RPK_LFLAG_EQ        1
`define RPK_LFLAG_CARRY     2
`define RPK_LFLAG_REST_NZ   3

// command latencies, issue cycle to done cycle
`define RPK_CEIL4(m)        (((m) + 3) / 4)
`define RPK_MM_ROW(m)       ((2 * `RPK_CEIL4(m)) > 6 ? (2 * `RPK_CEIL4(m)) : 6)
`define RPK_T_MM_LOAD(m)    ((m) + 4)
`define RPK_T_MM_LOADW      5
`define RPK_T_MM_MUL(m)     ((m) * `RPK_MM_ROW(m) + 2 * `RPK_CEIL4(m) + 14 - `RPK_MM_ROW(m))
`define RPK_T_MM_OUT(m)     (`RPK_T_MM_MUL(m) + 2 * (m) + 2)
// multiplier issue rule, a product after a MUL_OUT: its row schedule and the
// cycle of the first slot of its last row, both from the issue
`define RPK_MM_ROWS(m)      ((m) * `RPK_MM_ROW(m))
`define RPK_MM_LAST_ROW(m)  (5 + ((m) - 1) * `RPK_MM_ROW(m))
`define RPK_T_LANE_3(m)     (4 * (m) + 6)
`define RPK_T_LANE_2(m)     (3 * (m) + 6)
`define RPK_T_LANE_1(m)     (2 * (m) + 6)
`define RPK_T_LANE_0(m)     ((m) + 6)
`define RPK_T_CONST_W       64
`define RPK_T_RMODN(m)      (67 * (m) + 6)
`define RPK_T_CONST_WMAC(m) (3 * (m) + 13)
`define RPK_R2_SQUARINGS    6
`define RPK_T_R2PREP(m)     ((m) * (m) + 5 * (m) + 6)
`define RPK_T_R2(m)         ((m) * (m) + 4 * (m) + 6 + 2 * (`RPK_T_MM_LOAD(m) + 1) + (`RPK_R2_SQUARINGS + 1) * (`RPK_T_MM_MUL(m) + 1))
// operand memory layout, word addresses in a bank
`define RPK_VEC_WORDS       64
`define RPK_LAY_PUB_MSG     11'd0
`define RPK_LAY_PUB_N       11'd64
`define RPK_LAY_PUB_E       11'd128
`define RPK_LAY_PUB_SCR     11'd192
`define RPK_LAY_PUB_W       11'd256
`define RPK_LAY_PUB_RES     11'd320
`define RPK_LAY_PUB_LAST    11'd383
`define RPK_PUB_E_WORDS     2
`define RPK_PUB_E_BITS      17

// job timeline
`define RPK_T_FILL_BASE     160
`define RPK_T_DRAIN_BASE    96
`define RPK_T_DECFAIL       128
`define RPK_AGE_W           12
`define RPK_STEP_W          4
// cycles from a validator start to its job's sequencer done, DH_MODEXP class 8 the longest
`define RPK_SPAN_W          24
// operand read beats after the descriptor, and result write beats, per unit of class
`define RPK_READ_L_PUB      8
`define RPK_READ_L_CRT      26
`define RPK_READ_L_DH       20
`define RPK_WRITE_L_PUB     4
`define RPK_WRITE_L_PRV     12

// release gate codes, carried with their complement
`define RPK_GATE_W          8
`define RPK_GATE_OPEN       8'h96
`define RPK_GATE_SHUT       8'h69

// dma timing, write command taken to first write address valid
`define RPK_WR_AW_DELAY     2

// dma response codes
`define RPK_DERR_OK         2'd0
`define RPK_DERR_BUS        2'd1
`define RPK_DERR_WINDOW     2'd2
`define RPK_DERR_INTEGRITY  2'd3

// entropy
`define RPK_ENT_DEPTH       32
`define RPK_ENT_STALL_BOUND 2048

// zeroization after reset or alarm, and of a slot by SLOT_ZEROIZE, whose
// sweep gives way to the key commands of its group for RPK_KS_YIELD cycles
`define RPK_ZEROIZE_BOUND   2100
`define RPK_KS_YIELD        512
`define RPK_SLOT_ZEROIZE_BOUND (`RPK_ZEROIZE_BOUND + `RPK_KS_YIELD)

// fault causes
`define RPK_CAUSE_W         8
`define RPK_CAUSE_NONE      8'h00
`define RPK_CAUSE_STATE     8'h01
`define RPK_CAUSE_COUNTER   8'h02
`define RPK_CAUSE_SWAP      8'h03
`define RPK_CAUSE_ECC       8'h04
`define RPK_CAUSE_GATE      8'h05
`define RPK_CAUSE_PARITY    8'h06
`define RPK_CAUSE_CMD       8'h07
`define RPK_CAUSE_SPAN      8'h08

// private operation layout, word addresses in a bank
// inputs are filled by the dma, outputs drained by it, the rest is scratch
`define RPK_LAY_PRV_MSG     11'd0
`define RPK_LAY_PRV_N       11'd64
`define RPK_LAY_PRV_E       11'd128
`define RPK_LAY_PRV_P       11'd192
`define RPK_LAY_PRV_Q       11'd256
`define RPK_LAY_PRV_DP      11'd320
`define RPK_LAY_PRV_DQ      11'd384
`define RPK_LAY_PRV_QINV    11'd448
`define RPK_LAY_PRV_AM      11'd512
`define RPK_LAY_PRV_BM      11'd576
`define RPK_LAY_PRV_RES     11'd640
`define RPK_LAY_PRV_AM_NEW  11'd704
`define RPK_LAY_PRV_BM_NEW  11'd768
`define RPK_LAY_PRV_ENT     11'd832
`define RPK_LAY_PRV_SCR     11'd896
`define RPK_LAY_PRV_LAST    11'd2047
// dh reuses the crt slots: P in N, x in E, r_M in AM, s_M in BM
`define RPK_ENT_WORDS_CRT   6'd2
`define RPK_ENT_WORDS_DH    6'd1

// result moves between the multipliers and the field register port
// a product with cmd_sel set sends its result to the other multiplier's
// stores in cmd_sel, or with bit RPK_MV_FR to the field register port, and
// cmd_n bit s set gives store s context B's result instead of A's
`define RPK_MV_FR           0
`define RPK_T_MM_MOVE(m)    (`RPK_T_MM_MUL(m) + 2 * `RPK_CEIL4(m) + 1)

// key store unit on the command port; w is the number of words moved
`define RPK_KEY_PUB         4'd0
`define RPK_KEY_SEC         4'd1
`define RPK_KEY_PAIR        4'd2
`define RPK_T_KEY(w)        ((w) + 6)
`define RPK_KEY_PUB_WORDS(l)  (8 * (l) + 1)
`define RPK_KEY_SEC_WORDS(l)  (36 * (l))
`define RPK_KEY_PAIR_WORDS(l) (16 * (l))
`define RPK_KEY_TYPE_RSA    8'd1
`define RPK_KEY_TYPE_ECC    8'd2
`define RPK_KEY_HDR_TYPE    7:0
`define RPK_KEY_HDR_CLASS   15:8
// body words of a load after its header
`define RPK_KEY_RSA_WORDS(l) (44 * (l) + 1)
`define RPK_KEY_ECC_WORDS(c) ((c) == 8'd3 ? 9 : ((c) == 8'd2 ? 6 : 4))
// slot storage, two rams of four slots, words from the slot base
`define RPK_KS_AW           12
`define RPK_KS_SLOT_AW      9
`define RPK_KS_OFF_P        9'd0
`define RPK_KS_OFF_Q        9'd32
`define RPK_KS_OFF_DP       9'd64
`define RPK_KS_OFF_DQ       9'd96
`define RPK_KS_OFF_QINV     9'd128
`define RPK_KS_OFF_N        9'd160
`define RPK_KS_OFF_E        9'd224
`define RPK_KS_OFF_AM       9'd256
`define RPK_KS_OFF_BM       9'd320
`define RPK_KS_OFF_D        9'd0
`define RPK_KS_PAIR_STRIDE  9'd128
// slot status word
`define RPK_SS_VALID        0
`define RPK_SS_ERROR        1
`define RPK_SS_LOADING      2
`define RPK_SS_LOCKED       3
`define RPK_SS_TYPE         7:4
`define RPK_SS_CLASS        15:8
`define RPK_SS_GEN          31:16
`define RPK_GEN_W           16

// fault monitor, zeroize held at least this many cycles, then until no store is busy
`define RPK_FM_HOLD_MIN     2

// exponentiation sequencer
// check results reach the gate as codes, one per compare of the private schedule
`define RPK_XCHK_W          8
`define RPK_XCHK_PASS       8'hc3
`define RPK_XCHK_FAIL       8'h3c
`define RPK_XCHK_SLOTS      7
// private check ladders run over the low bits of e
`define RPK_XSEQ_E_BITS     17
// private program fields; unit 6 is the sequencer's own delay timer
`define RPK_XU_TIMER        3'd6
`define RPK_XU_NONE         3'd7
`define RPK_XU_MASK_W       7
`define RPK_XPC_W           8
`define RPK_XMK_W           3
`define RPK_XMK_M           3'd0
`define RPK_XMK_K           3'd1
`define RPK_XMK_K1          3'd2
`define RPK_XMK_K2          3'd3
`define RPK_XMK_ONE         3'd4
`define RPK_XMK_TWO         3'd5
// k + 1 words split at the lane limit, the high part skipped where nothing is left
`define RPK_XMK_K1_LOW      3'd6
`define RPK_XMK_K1_HIGH     3'd7
`define RPK_XOFF_W          2
`define RPK_XOFF_NONE       2'd0
`define RPK_XOFF_K          2'd1
`define RPK_XOFF_I          2'd2
`define RPK_XOFF_WORD       2'd3
`define RPK_XSW_W           2
`define RPK_XSW_NONE        2'd0
`define RPK_XSW_P           2'd1
`define RPK_XSW_Q           2'd2
`define RPK_XCAP_W          3
`define RPK_XCAP_NONE       3'd0
`define RPK_XCAP_NEXT       3'd1
`define RPK_XCAP_CMP        3'd2
`define RPK_XCAP_CHK        3'd3
`define RPK_XCAP_EXP        3'd4
`define RPK_XCAP_TWICE      3'd5
`define RPK_XCOND_W         2
`define RPK_XCOND_NONE      2'd0
`define RPK_XCOND_PREF      2'd1
`define RPK_XCOND_CMP       2'd2
`define RPK_XCOND_ONCE      2'd3
`define RPK_XLK_W           3
`define RPK_XLK_MAIN        3'd0
`define RPK_XLK_CHECK       3'd1
`define RPK_XLK_WORDS       3'd2
`define RPK_XLK_SQR         3'd3
`define RPK_XENT_W          2
`define RPK_XENT_NONE       2'd0
`define RPK_XENT_PLAIN      2'd1
`define RPK_XENT_NEXT       2'd2
`define RPK_XENT_EXP        2'd3
// squarings of each multiplier inside the joint loop, one more runs before it
`define RPK_XSQUARINGS      (`RPK_R2_SQUARINGS - 1)
`define RPK_XCNT_W          13

// ecc complex
// job layout, word addresses in a bank; a point is x at the address, y 16 words above
`define RPK_LAY_ECC_IN0     11'd0
`define RPK_LAY_ECC_IN1     11'd32
`define RPK_LAY_ECC_IN2     11'd64
`define RPK_LAY_ECC_KEY     11'd96
`define RPK_LAY_ECC_RES     11'd112
`define RPK_LAY_ECC_ENT     11'd144
`define RPK_LAY_ECC_SCR     11'd176
`define RPK_LAY_ECC_LAST    11'd383
`define RPK_LAY_ECC_Y       11'd16
// field words and quads per curve: 4, 6, 9 and 4 words
`define RPK_ECC_M(c)        ((c) == 8'd3 ? 7'd9 : ((c) == 8'd2 ? 7'd6 : 7'd4))
`define RPK_ECC_Q(c)        ((c) == 8'd3 ? 2'd3 : ((c) == 8'd2 ? 2'd2 : 2'd1))
`define RPK_ECC_FIELD_BEATS(c) ((c) == 8'd3 ? 5 : ((c) == 8'd2 ? 3 : 2))
// entropy words of an ecdh or x25519 job: the blinding word, then a random z
`define RPK_ENT_WORDS_ECC(c) (6'd1 + {2'b00, (c) == 8'd3 ? 4'd9 : ((c) == 8'd2 ? 4'd6 : 4'd4)})

// field register file
`define RPK_FRF_REGS        32
`define RPK_FRF_RW          5
`define RPK_FRF_QUADS       3
`define RPK_QUAD_WORDS      4
// units on the file's command port
`define RPK_FU_W            2
`define RPK_FU_LANE0        2'd0
`define RPK_FU_LANE1        2'd1
`define RPK_FU_XFER         2'd2
`define RPK_FU_LOAD         2'd3
`define RPK_FUNITS          4
`define RPK_FOP_W           4
// lane operations, modulo the p or n register chosen by cmd_modn
`define RPK_FOP_ADD         4'd0
`define RPK_FOP_SUB         4'd1
`define RPK_FOP_CMP         4'd2
`define RPK_FOP_COPY        4'd3
`define RPK_FOP_SEL         4'd4
`define RPK_FOP_CSWAP       4'd5
`define RPK_FOP_ADDI        4'd6
`define RPK_FOP_SUBI        4'd7
// transfer operations
`define RPK_FOP_LDM         4'd8
`define RPK_FOP_STM         4'd9
`define RPK_FOP_LDC         4'd10
`define RPK_FOP_SETMOD      4'd11
// multiplier load
`define RPK_FOP_LOAD        4'd12
// lane flags from CMP, returned with done
`define RPK_FFLAG_W         2
`define RPK_FFLAG_LT        0
`define RPK_FFLAG_EQ        1
// latencies, issue cycle to done cycle; a unit takes its next command in the done cycle
`define RPK_T_FRF_LANE(q)   (2 * (q) + 4)
`define RPK_T_FRF_LDM(m)    ((m) + 4)
`define RPK_T_FRF_STM(m)    ((m) + 3)
`define RPK_T_FRF_LDC(q)    ((q) + 3)
`define RPK_T_FRF_LOAD(q)   ((q) + 1)

// curve constants, up to twelve words each, index on the constant port
`define RPK_EK_W            4
`define RPK_EK_P            4'd0
`define RPK_EK_N            4'd1
`define RPK_EK_B_M          4'd2
`define RPK_EK_GX           4'd3
`define RPK_EK_PAD          4'd4
`define RPK_EK_R2P          4'd5
`define RPK_EK_R2N          4'd6
`define RPK_EK_ONEP         4'd7
`define RPK_EK_ONEN         4'd8
`define RPK_EK_WP           4'd9
`define RPK_EK_WN           4'd10
`define RPK_EK_PM2          4'd11
`define RPK_EK_FOLD         4'd12
`define RPK_EK_BLIND        4'd13
`define RPK_EK_GX_M         4'd14
`define RPK_EK_GY_M         4'd15

// ecc sequencer
// units of the busy and wait masks: the command port units, then the file units
`define RPK_EU_W            4
`define RPK_EU_MM0          4'd0
`define RPK_EU_MM1          4'd1
`define RPK_EU_AL0          4'd2
`define RPK_EU_AL1          4'd3
`define RPK_EU_CONST        4'd4
`define RPK_EU_KEY          4'd5
`define RPK_EU_FL0          4'd6
`define RPK_EU_FL1          4'd7
`define RPK_EU_FX           4'd8
`define RPK_EU_FLD          4'd9
`define RPK_EU_NONE         4'd15
`define RPK_EU_FIRST_FILE   4'd6
`define RPK_EUNITS          10
// microcode word, from bit 0
`define RPK_EPC_W           10
`define RPK_EI_UNIT         3:0
`define RPK_EI_OP           7:4
`define RPK_EI_LEN          10:8
`define RPK_EI_A            21:11
`define RPK_EI_B            32:22
`define RPK_EI_N            43:33
`define RPK_EI_D            54:44
`define RPK_EI_K            58:55
`define RPK_EI_SEL          63:59
`define RPK_EI_MM           64
`define RPK_EI_MODN         65
`define RPK_EI_YONE         67:66
`define RPK_EI_IMM          69:68
`define RPK_EI_SWAP         72:70
`define RPK_EI_BIT          75:73
`define RPK_EI_SHIFT        76
`define RPK_EI_CAP          78:77
`define RPK_EI_CHK          80:79
`define RPK_EI_COND         82:81
`define RPK_EI_PCAP         85:83
`define RPK_EI_SKIP         87:86
`define RPK_EI_OFF          89:88
`define RPK_EI_CTL          92:90
`define RPK_EI_WAIT         102:93
`define RPK_EI_XSKIP        104:103
`define RPK_EI_OLDER        106:105
`define RPK_EI_W            107
// lengths: field words m, ladder scalar words, entropy words m + 1, one word, blinding
// words, and the blinding words and one, the width of d + r BLIND
`define RPK_ELEN_W          3
`define RPK_ELEN_M          3'd0
`define RPK_ELEN_K          3'd1
`define RPK_ELEN_ENT        3'd2
`define RPK_ELEN_ONE        3'd3
`define RPK_ELEN_BLIND      3'd4
`define RPK_ELEN_BLINDED    3'd5
// immediate of LANE_CONST and KEY_SEC
`define RPK_EIMM_W          2
`define RPK_EIMM_ZERO       2'd0
`define RPK_EIMM_ONE        2'd1
`define RPK_EIMM_POINT      2'd2
// swap bit sources
`define RPK_ESW_W           3
`define RPK_ESW_NONE        3'd0
`define RPK_ESW_LADDER      3'd1
`define RPK_ESW_POINT       3'd2
`define RPK_ESW_REJECT      3'd3
`define RPK_ESW_KBIT        3'd4
`define RPK_ESW_UBIT        3'd5
`define RPK_ESW_SCALAR      3'd6
// key bits of the x25519 clamp, index of RPK_EI_BIT
`define RPK_EKB_0           3'd0
`define RPK_EKB_1           3'd1
`define RPK_EKB_2           3'd2
`define RPK_EKB_254         3'd3
`define RPK_EKB_255         3'd4
// check groups and the flag each compare must show
`define RPK_ECHK_W          2
`define RPK_ECHK_NONE       2'd0
`define RPK_ECHK_POINT      2'd1
`define RPK_ECHK_SCALAR     2'd2
`define RPK_ECHK_RESULT     2'd3
`define RPK_ECOND_W         2
`define RPK_ECOND_LT        2'd0
`define RPK_ECOND_EQ        2'd1
`define RPK_ECOND_NE        2'd2
// equal, or a counter fault
`define RPK_ECOND_SAME      2'd3
// check codes, held with their complement
`define RPK_ECODE_W         8
`define RPK_ECODE_PASS      8'ha5
`define RPK_ECODE_FAIL      8'h5a
// probe results: next scalar word, second read, key words, u word
`define RPK_EPCAP_W         3
`define RPK_EPCAP_NONE      3'd0
`define RPK_EPCAP_NEXT      3'd1
`define RPK_EPCAP_CMP       3'd2
`define RPK_EPCAP_KEY       3'd3
`define RPK_EPCAP_U         3'd4
// skips inside a loop
`define RPK_ESKIP_W         2
`define RPK_ESKIP_NONE      2'd0
`define RPK_ESKIP_PREF      2'd1
`define RPK_ESKIP_CMP       2'd2
`define RPK_ESKIP_PCHAIN    2'd3
// address offsets by the scalar word of the ladder
`define RPK_EOFF_W          2
`define RPK_EOFF_NONE       2'd0
`define RPK_EOFF_NEXT       2'd1
`define RPK_EOFF_PREV       2'd2
`define RPK_EOFF_TOP        2'd3
// control
`define RPK_ECTL_W          3
`define RPK_ECTL_NONE       3'd0
`define RPK_ECTL_LADDER     3'd1
`define RPK_ECTL_FERMAT     3'd2
`define RPK_ECTL_NEXT       3'd3
`define RPK_ECTL_END        3'd4
`define RPK_ECTL_CALL       3'd5
`define RPK_ECTL_LOOP       3'd6
`define RPK_ECNT_W          10
// counted loops of ECTL_LOOP, named by the K field
`define RPK_ELOOP_SHIFT     4'd0
`define RPK_ELOOP_FOLD      4'd1
// chains of an inversion loop, by its K field
`define RPK_ECHAIN_P        4'd0
`define RPK_ECHAIN_N        4'd1
`define RPK_ECHAIN_PN       4'd2
// a round of both inversion chains from the curve table, p in the low op
`define RPK_ECH_W           26
`define RPK_ECH_OP_W        13
`define RPK_ECH_MODE        1:0
`define RPK_ECH_SRC         6:2
`define RPK_ECH_CAP         7
`define RPK_ECH_DST         12:8
`define RPK_ECH_IDLE        2'd0
`define RPK_ECH_SQUARE      2'd1
`define RPK_ECH_MUL         2'd2
`define RPK_ECH_START       2'd3
// skips of the second skip field: the last pass of a word, a bit of n - 2
`define RPK_EXSKIP_W        2
`define RPK_EXSKIP_NONE     2'd0
`define RPK_EXSKIP_NCHAIN   2'd2
// entry points
`define RPK_EPC_ECDH        10'd0
`define RPK_EPC_X25519      10'd256
`define RPK_EPC_SIGN        10'd512
`define RPK_EPC_VERIFY      10'd768
// scratch of the sequencer
`define RPK_LAY_ECC_SCR_W     11'd176
`define RPK_LAY_ECC_SCR_ONE   11'd180
`define RPK_LAY_ECC_SCR_D     11'd192
`define RPK_LAY_ECC_SCR_BLIND 11'd208
`define RPK_LAY_ECC_SCR_K     11'd224
`define RPK_LAY_ECC_ENT_C     11'd160
`define RPK_LAY_ECC_SCR_WN    11'd177
`define RPK_LAY_ECC_SCR_NM1   11'd240
`define RPK_LAY_ECC_SCR_ACC   11'd256
`define RPK_LAY_ECC_SCR_CW    11'd272
`define RPK_LAY_ECC_SCR_T     11'd288
`define RPK_LAY_ECC_SCR_E     11'd304
`define RPK_LAY_ECC_SCR_KN    11'd320
`define RPK_LAY_ECC_SCR_P1    11'd336
`define RPK_LAY_ECC_SCR_NEG   11'd336
`define RPK_LAY_ECC_SCR_K2    11'd352

`endif
