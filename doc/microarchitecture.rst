Microarchitecture
=================

This document describes the internal structure of the engine and the
interfaces between its units. The behaviour seen at the ports and registers is
specified in the interface specification (``interface.rst``), which takes
precedence where the two differ. Every width, opcode, field position, latency
and layout constant named here is defined once in ``rtl/rpk_defs.vh``.

Features
--------

This release runs RSA_PUBLIC, RSA_PRIVATE_CRT, DH_MODEXP, ECDSA sign and
verify and ECDH on P-256, P-384 and P-521, and X25519, with the key store and
the fault monitor. Its features are these.

- AXI4-Lite register slave with a control page and four ring pages, weighted
  round-robin over the rings, descriptor prefetch one job ahead, per-ring
  windows checked before every access, per-ring interrupts, error counters
  by cause, and parity on every configuration register.
- AXI4 master with 128-bit data, 48-bit addresses, bursts of up to 16 beats
  that never cross 4 KiB, and up to eight reads and eight writes outstanding.
  The release decision, the record kind and the keep and flush controls
  reach the last register before the write data as complementary pairs, the
  integrity and flush marks of a write travel as pairs to its response, the
  burst and beat counters are held three times and voted, and result words
  keep their SECDED bits and the fold of their place up to that register,
  which checks each word against the place it expects from the job's bank,
  the output vector and its own beat count.
- Operand memory of two banks of 2048 x 72 bits (ASAP7 fakeram7_2048x39
  macros behind a RAM wrapper) with SECDED, and each word's bank and word
  address folded into its check bits, so that a word read from another
  place is uncorrectable.
- Two Montgomery multipliers (radix-2^64 FIOS, eight 64x64 lanes of 16x16
  tiles, dedicated quotient datapath, two interleaved contexts, branch-free
  final subtraction, masked ladder swap with a dual-rail mask). A product
  overlaps the tail of the one before it under a fixed issue rule, a second
  copy of X and Y per context takes the next product's operands while one
  runs, and results move between the multipliers over a crossbar.
- Modular arithmetic unit with two word-serial lanes, entropy words into the
  operand memory, and a constant unit (Newton W, R mod N and R^2 mod N for
  every odd modulus with a non-zero top word, word multiply-accumulate).
- RSA public operation from 512 to 4,096 bits.
- RSA CRT private operation from 512 to 4,096 bits with a slot or inline
  key: pair refresh and message blinding duplicated on both multipliers,
  exponents blinded with 64 fresh bits and formed twice, both CRT ladders in parallel, Garner
  recombination, the checks s'^e = c' and A B^e = 1, duplicated unblinding.
- DH modular exponentiation with an inline key, its pair check, the ladder
  check R1 = R0 b' on the other multiplier, the blinded exponent formed twice
  and the result unblinded on both multipliers.
- ECC complex: a sequencer running hand-written microcode (one ROM of 104-bit
  words with parity per program), a field register file of 32 registers of
  three 256-bit quads with two modular add/subtract lanes, a transfer unit
  and the loads and captures of both multipliers, and a generated table of
  curve constants.
- ECDH on P-256, P-384 and P-521 with range and on-curve checks of the peer
  point, the scalar range check, the scalar blinded as d + r n with 64 fresh
  bits and formed twice, a random projective Z, a regular Montgomery ladder
  on projective points with the complete formulas for a = -3 over a scalar
  whose top set bit is at a fixed position, started from (P, 2P), Fermat
  inversion by a fixed chain of the curve table, the on-curve check of the
  result, and checks on multiplier 1 of x Z = X and of the stored x read
  back.
- X25519 with RFC 7748 clamping and little-endian fields, the scalar blinded
  by 8 r l l' so that twist and low-order inputs keep the RFC 7748 result and
  formed twice, a random Z, the x-only ladder over a scalar of fixed length
  from (P, 2P), the differential-addition relation check of the final pair,
  the all-zero check, and checks on multiplier 1 of x Z = X and of the
  stored x read back.
- ECDSA signing with a slot or inline key: the nonce from 64 extra DRBG bits
  reduced modulo n - 1 by word folds on the constant unit, k + r n formed
  twice, k G on the hardened ECDH ladder, k^-1 by a fixed chain beside the
  inversion of Z, the checks that k G lies on the curve, before and after the
  conversions that form r, and that s k = e + r d mod n with k, d and e read
  again from the operand memory, and BAD_NONCE for r or s of zero in the same
  cycles.
- ECDSA verification with range and on-curve checks of r, s and Q, u1 G +
  u2 Q on a fixed schedule with the complete formulas, and the completion
  code as its only output.
- Consumed exponent bits compared with a second read from SECDED storage,
  blinded ECC scalars formed twice and compared, up and down loop counters,
  complemented state registers.
- Key store of eight write-only slots in SECDED macros, with load
  generations, a lock from key copy to job end, atomic pair write-back and
  zeroization by command, abort, alarm and reset. A slot's zeroization gives
  way to the key commands of the other slots in its RAM.
- Fault monitor with a sticky alarm and cause, zeroization of every store
  and FAULT completions for every job in flight, and a span watchdog that
  expects each validator and sequencer done in the cycle the specification
  gives for the job's opcode and class.

Block diagram
-------------

::

              s_axil                          m_axi (128-bit)
                |                                   |
          +-----------+    +-----------+    +---------------+
          | rpk_regs  |--->| ring_sched|--->|  rpk_dma_rd   |--> pack --+
          +-----------+    +-----------+    |  rpk_dma_wr   |<- gate <-+|
                |               |           +---------------+          ||
                |          +---------+  +---------+                    ||
                +--------->| rpk_desc|->| job_ctrl|---- rpk_cpl        ||
                           +---------+  +---------+                    ||
                                         |  grant                      ||
               +-------------+   +----------------+   +-----------+    ||
  s_entropy -->| rpk_entropy |   | validator      |   | rpk_opmem |<---+|
               +-------------+   | expseq, ecc    |   |  2 banks  |-----+
                                 +----------------+   +-----------+
                                         | command port      ^
                                 +-------------------------------+
                                 | rpk_arith: MM0, MM1, modarith |
                                 +-------------------------------+

Arithmetic command port
-----------------------

The validator and the sequencers drive one command bus into ``rpk_arith``. The
job controller grants the bus to exactly one master at a time, and the other
masters hold their command valid low. A command is accepted in the cycle in
which ``cmd_valid`` is high. There is no ready signal. A master issues a
command only to an idle unit, or to a multiplier as its issue rule allows,
and any other command raises the ``fault_cmd`` flag.

=============== ====== ========================================================
Signal          Width  Meaning
=============== ====== ========================================================
cmd_valid       1      Command present this cycle
cmd_unit        3      Target unit (``RPK_UNIT_*``)
cmd_op          4      Operation of that unit
cmd_m           7      Vector length in 64-bit words, 1 to 64
cmd_a           11     Operand memory word address of source a
cmd_b           11     Source b, or the second destination of ``MM_MUL_OUT``
cmd_n           11     Address of the modulus for lane operations, or the
                       context pick of a result move (bits 4:1)
cmd_d           11     Destination address
cmd_sel         5      Multiplier load targets (``RPK_SEL_*``), the
                       multiplier index for ``CONST_R2`` (bit 0), or the
                       targets of a result move
cmd_swap_t      1      Swap bit, true rail
cmd_swap_f      1      Swap bit, false rail (the complement of the true rail)
cmd_yone        2      Context A (bit 0) or B (bit 1) multiplies by the
                       integer 1 instead of its Y store
cmd_imm         1      Constant written by ``LANE_CONST`` (0 or 1)
=============== ====== ========================================================

Each unit returns a one-cycle ``done`` pulse exactly ``T`` cycles after the
issue cycle, where ``T`` is the command's latency below. A master issues its
next command in the cycle after the previous ``done`` and raises its own done
in the cycle after its last command's ``done``. A master whose commands are
``c_1`` to ``c_n`` therefore takes ``sum(T_k + 1) + 1`` cycles from its start
pulse to its done pulse. Lane operations return flags with their ``done``:
``LT`` (a < b), ``EQ``, ``CARRY`` (carry out of add, borrow out of subtract)
and ``REST_NZ`` (any word above word 0 is non-zero), plus ``rsp_w0`` and
``rsp_wtop`` (word 0 and word m-1 of source a) for ``LANE_PROBE``.

Command latencies
~~~~~~~~~~~~~~~~~

``c(m)`` is ``ceil(m/4)`` and ``P(m)`` is ``max(2 c(m), 6)``.

=================== ============================== ===========================
Operation           Latency                        Effect
=================== ============================== ===========================
MM_LOAD             m + 4                          Stores in ``cmd_sel`` get
                                                   words a .. a+m-1
MM_LOADW            5                              W gets word a
MM_MUL              m P(m) + 2 c(m) + 14 - P(m)    A = XA YA / R, B = XB YB /
                                                   R, then XA = YA = A and
                                                   XB = YB = B
MM_LADDER           as MM_MUL                      As MM_MUL, then
                                                   U = s ? A : B,
                                                   V = s ? B : A, XA = XB =
                                                   YB = U, YA = V
MM_MUL_OUT          MM_MUL + 2m + 2                A to words d.., B to b..
LANE_MODADD/MODSUB  4m + 6                         d = (a +- b) mod N
LANE_ADD/SUB/DBL    3m + 6                         d = a +- b, d = 2a mod N
LANE_SEL            3m + 6                         d = s ? b : a
LANE_CMP/COPY       2m + 6                         flags, or d = a
LANE_PROBE/CONST    m + 6                          flags, or d = imm
LANE_ENT            m + 6                          d = m entropy words (lane 0)
CONST_W             64                             word d = -a^-1 mod 2^64
CONST_RMODN         67m + 6                        d = 2^(64m) mod N(a)
CONST_R2            see ``RPK_T_R2``               the chosen multiplier's
                                                   four X and Y stores hold
                                                   R^2 mod N
CONST_R2PREP        m^2 + 5m + 6                   d = x, d + m = 2^(64(m-1))
=================== ============================== ===========================

``R`` is ``2^(64m)``. Multiplier inputs below R give a result below N when
one input is below N (the product is then below R N, so one subtraction of N
suffices), and a defined result below R otherwise, in the same number of
cycles. ``CONST_RMODN`` and ``CONST_R2`` accept every odd modulus
whose top word is non-zero, and ``CONST_R2`` needs m of 4 or more.

The constant unit holds N, 2x and 2x - N in three word buffers and doubles a
vector in m cycles, one word a cycle, keeping both candidates and letting the
last borrow of a pass choose which one the next pass reads. ``CONST_RMODN``
starts from 2^(64(m-1)), which is below N, and doubles it 64 times.
``CONST_R2`` first shifts N up until its top bit is set (N'), starts from
R - N', which is congruent to R modulo N, and doubles it m + 1 times modulo N'.
The result is below R and congruent to 2^(m+1) R. It is written to the scratch
vector at d and loaded into XA, YA, XB and YB of the multiplier named by
``cmd_sel[0]``. Six ``MM_MUL`` squarings raise it to 2^(64(m+1)) R, still
unreduced. The scratch vector meanwhile receives 2^(64(m-1)), which is below N,
and a last ``MM_LOAD`` of it into YA and YB followed by one ``MM_MUL`` leaves
exactly R^2 mod N in all four stores, because one factor is below N. Each step
is issued in the cycle after the previous one's done, so::

    T_R2(m) = m^2 + 4m + 6 + 2 (LOAD(m) + 1) + 7 (MUL(m) + 1)

``CONST_R2PREP`` runs the same doublings and writes x to d and 2^(64(m-1)) to
d + m, and leaves the multiplier steps to the master: ``MM_LOAD`` of d into
XA, YA, XB and YB, six ``MM_MUL``, ``MM_LOAD`` of d + m into YA and YB, and
one ``MM_MUL``. The constant unit is then free for the next modulus while a
multiplier squares, which lets a sequencer overlap the constants of p, q and
N. The command needs 2m scratch words at d.

The multiplier must already hold N and W. The lanes stay free for the bus
during both commands, and the constant unit uses the memory port only while it
reads N, writes the result and writes 2^(64(m-1)).

``CONST_W`` and ``CONST_WMAC`` share a word multiply-accumulate of five
stages. The first forms the 64 products of 8-bit digits. The second sums them
and the addend in sixteen columns of 8-bit digits, at most sixteen terms to a
column, and the third adds the spill of each column to the next digit, in the
low and the high half apart. The fourth stage adds the carry word of the
previous product to the low half, and the fifth adds the carries out of the
low half to the high half, which gives the next carry word. The carry word is
thus ready two cycles after its product's low half, in time for the next
product of ``CONST_WMAC``, which comes every second cycle. Every word sum is
built of 16-bit blocks formed with and without a carry in, so no carry chain
runs past a block.

Result moves
~~~~~~~~~~~~

The 256-bit result stream of each multiplier is wired to the store inputs of
the other one, and both reach the field register port. A product command
(``MM_MUL``, ``MM_LADDER`` or ``MM_MUL_OUT``) with a non-zero ``cmd_sel``
moves its result as it streams out, one quad a cycle, context A and B
alternating, in the cycles T + 1 to T + 2c(m) after the issue, where T is
``MM_MUL(m)``.

=============== ==============================================================
Field           Meaning for a product
=============== ==============================================================
cmd_sel[4:1]    Stores of the other multiplier (``RPK_SEL_XA`` .. ``YB``)
                that take the result
cmd_sel[0]      The result goes to the field register port (``RPK_MV_FR``)
cmd_n[4:1]      Store s takes context B's result when bit s is set, else A's
=============== ==============================================================

An ``MM_MUL`` or ``MM_LADDER`` that moves its result reports done after the
last quad is written, ``RPK_T_MM_MOVE(m) = MUL(m) + 2c(m) + 1`` cycles after
the issue. ``MM_MUL_OUT`` keeps its own latency, which is longer. The other
multiplier takes the quads under the quad rule of the issue rule below. It
may run a product, whose successor then reads the moved values from the
operand copies, but it receives no command in the cycles of the stream and no
product issue in the four cycles before a quad.

Each multiplier has a queue of two moves in issue order, so it may hold two
products that move their results. The second issues under the issue rule
below, ``m P(m)`` cycles after the first at the earliest when both have the
same length (24 cycles at m = 4, 54 at m = 9, 128 at m = 16), while the
first one's quads are still due. Each product streams its quads in cycles
T + 1 to T + 2c(m) after its own issue and reports its own done
``RPK_T_MM_MOVE(m)`` cycles after its own issue, and the two streams never
overlap. At m = 4 the two dones come 37 and 61 cycles after the first
issue. An entry of the queue holds the stores to write, the context pick,
the count of cycles to its done and c(m), each with its complement. The
count's complement counts up while the count counts down, so an upset of
either stays visible until the entry is spent.

The route of a multiplier raises ``fault_cmd`` in the cycle after each of
these commands and queues no move for it:

- a product that moves its result while two moves are queued;
- a product that moves its result whose first quad, ``MUL(m) + 1`` cycles
  after its issue, would come in or before the cycle of a queued move's done;
- a LOAD or LOADW whose done falls within two cycles of the done of a queued
  MUL or LADDER move, because the master could not tell the two dones apart.

The first two also break the multiplier's issue rule, which drops the
product. A LOAD or LOADW that the multiplier's rule allows runs and reports
its own done.

A queue entry whose field differs from its complement raises ``fault_cmd``
from the next cycle for as long as it differs.

Each multiplier has its own field register result port, and the two are
packed into ``fr_res_valid``, ``fr_res_ctx``, ``fr_res_quad`` (four bits
each) and ``fr_res_data`` (256 bits each, zero outside a moved quad), with
multiplier 0 in the low part. The load port (``fr_load_valid``, ``fr_load_mm``, ``fr_load_sel``,
``fr_load_quad``, ``fr_load_data``) writes one quad a cycle into the named
stores of a multiplier under the same quad rule, and the quad is usable from
the next cycle. A
load and a move into the same multiplier in one cycle raise ``fault_cmd``.

Client ports of rpk_arith
~~~~~~~~~~~~~~~~~~~~~~~~~

=============== ===== ====== =================================================
Signal          Width Dir    Meaning
=============== ===== ====== =================================================
key_mem_en      1     in     Key store access to the operand memory port
key_mem_we      1     in     Write
key_mem_addr    11    in     Word address
key_mem_wdata   64    in     Write data, read data is the shared ``mem_rdata``
ent_valid       1     in     An entropy word is at the head of the buffer
ent_data        64    in     That word
ent_pop         1     out    ``LANE_ENT`` takes the word this cycle
ecc_mem_en      1     in     Field register file access to the port, with
ecc_mem_we,                  the same fields as the key store's
ecc_mem_addr,
ecc_mem_wdata
fr_res_*        .     out    Field register result ports, above
fr_load_*       .     in     Field register load port, above
=============== ===== ====== =================================================

The multipliers, the lanes, the constant unit and the key store share the
operand memory port, and the schedule keeps them apart. An assertion checks
that no two drive it in one cycle.

Multiplier issue rule
~~~~~~~~~~~~~~~~~~~~~

A multiplier runs products (MUL, LADDER, MUL_OUT) and loads (LOAD, LOADW and
quads at ``xin``), and counts the two apart. A product accepts its successor
in the cycle of its done, a product after a LADDER one cycle later, and a
product after a MUL_OUT, or after a MUL or LADDER that moves its result (a
non-zero ``cmd_sel``), also earlier. A LOAD or LOADW accepts its successor
in the cycle of its done. Every command keeps its latency, whatever came
before it, and dones never fall in adjacent cycles.

=================== ============ ===============================================
Previous command    Next command Earliest issue
=================== ============ ===============================================
product(m) at I     any          I + T, the cycle of the previous done
LADDER(m) at I      MUL, LADDER  I + T + 1
                    or MUL_OUT
MUL_OUT(m) at I     MUL,         the later of I + m P(m) (``RPK_MM_ROWS``) and
                    LADDER or    the first cycle in which the next product's
                    MUL_OUT(m')  last row, 5 + (m'-1) P(m') cycles after its
                                 issue (``RPK_MM_LAST_ROW``), starts after
                                 I + MUL_OUT(m)
moving MUL or       MUL,         the later of I + m P(m) and the first cycle
LADDER(m) at I      LADDER or    in which the next product's last row starts
                    MUL_OUT(m')  after I + MUL(m) + 2c(m) - 1, the last read
                                 of the stream, up to I + T - 1. From I + T
                                 the first two rows apply
MUL or LADDER(m)    LOAD(m') of  I + 4, when the load's done, I' + m' + 4,
at I                X and Y      comes at I + T - 2 or earlier
LOAD or LOADW at I  any          I + T, the cycle of the load's done
=================== ============ ===============================================

For products of one length the MUL_OUT bound and the moving bound are
implied by the rows, so MUL_OUT products, and products that move their
results, of length m can start every m P(m) cycles (24 at m = 4, 54 at
m = 9, 128 at m = 16). A product issued in the cycle of a MUL done reads the
written-back X and Y stores, and its first words are forwarded from a
register that takes word 0 of A in the cycle before, when A is final. After a
LADDER the swap needs the final borrow of B, which is registered only in the
done cycle, so the next product reads the stores a cycle later. A product
that overlaps a MUL_OUT reads the stores as that MUL_OUT left them, because
MUL_OUT writes nothing back. A LOAD inside a product must not name N, and no
MUL_OUT may be in flight, since MUL_OUT writes its words through the same
memory port. LOADW and loads of N wait for the product's done.

A quad at ``xin`` (a move from the other multiplier or a field register
load) is taken in any cycle but these:

- a cycle with a command on the port;
- from the cycle after a LOAD or LOADW issue to its done;
- the issue cycle of a product and the four cycles after it;
- a quad into N from the cycle after a product's issue to its done.

A command that breaks the rule, like an illegal one, is dropped, the
commands in flight finish unchanged, and ``fault_cmd`` pulses in the next
cycle. The dropped command never returns a done. A quad that breaks it is
dropped and flagged the same way.

The count of the cycles from a product's issue to its first row is held with
its complement, and the two are compared every cycle. A mismatch pulses
``fault_cmd`` in the next cycle, because an upset of that count starts rows
that no product asked for, or moves a product's rows, and the product's
result is then wrong without any other sign.

A MUL or LADDER whose successor product issues before its done writes
nothing back into its X and Y stores, as MUL_OUT never does, because the
successor's operand copies have moved into the stores four cycles after the
successor's issue, before that done. A product whose successor issues at or
after its done writes back, which the dependent chains need. The controller
decides it at the successor's issue, which falls in the tail stage of the
predecessor, and holds the write-back mark of the tail with its complement.
The stores that the successor's loads do not cover therefore keep the
predecessor's operands. A LADDER that writes nothing back swaps nothing, and
its rails are not checked.

A product's operation and its write-back cycle are held with their
complements in each of the three stages of the controller: from the issue to
the first row, through the rows, and from the last row to the done. Each
pair is compared every cycle, and a mismatch raises ``fault_cmd`` from the
next cycle until the zeroization. An upset of either field can keep a ladder
step from writing back, and a step that writes nothing leaves R1 = R0 b' in
place whenever its swap bit is clear, so the ladder check does not see it.
Both pairs are loaded and cleared together, by reset and by zeroization.
The write-back mark and its complement are compared in the same way.

Operand copies
~~~~~~~~~~~~~~

Each context has a second copy of its X and Y stores, so that the operands
of a context's next product are loaded while the current one runs. A LOAD or
quad load into X or Y goes to the copy when it comes while a product runs
(from the cycle after its issue to its done), or when the copy already holds
a pending value, and it marks the copy pending. Loads outside both cases
write the store itself.

The next product takes its first words (the quotient start, in its issue
cycle and the one after) from the pending copies, and the copies move into
the stores four cycles after its issue, in the cycle before its first row.
By then an overlapped MUL_OUT has issued its last row. The marks clear with
the move. A pending copy wins over the write-back of the product that ran
while it was loaded, so the stores change in issue order: a store loaded
after a MUL takes the loaded value, and the stores that were not loaded take
A or B.

A LOAD clears the copy before its words, as it clears a store. A quad load
writes its quad only, so the loads into a copy must cover every quad the next
product reads.

At m = 4 the rule gives these figures (``make mm-figures``). A dependent
product is issued at the previous done, every 34 cycles. An independent pair on new operands is
issued every 24 cycles, with the quads of XA, YA, XB and YB loaded from the
fifth cycle after each issue. A result moves into the other multiplier's
copies as it streams, in cycles T + 1 to T + 2c(m) of its product, while that
multiplier runs its own product. Products that move their results are issued
every 24 cycles as well, and each reports done 37 cycles after its issue.

Lane operands
~~~~~~~~~~~~~

Each multiplier has eight 64x64 lanes, four for x y_j and four for t n_j.
The word of X and the quotient word T of a row reach the lanes through
registers of their own, four for each lane. Each copy feeds the four tiles
that multiply one 16-bit quarter of the lane's Y or N word, so each register
bit drives one 16x16 tile.

The copies of X are named below. The copies of T have the same names with
``op_t`` in place of ``op_x``.

==== ================== =========================== ======================= ===========================
Lane Quarter 0          Quarter 1                   Quarter 2               Quarter 3
==== ================== =========================== ======================= ===========================
0    ``op_x_reg``       ``op_x_quarter1_reg``       ``op_x_high_reg``       ``op_x_quarter3_reg``
1    ``op_x_lane1_reg`` ``op_x_lane1_quarter1_reg`` ``op_x_lane1_high_reg`` ``op_x_lane1_quarter3_reg``
2    ``op_x_lane2_reg`` ``op_x_lane2_quarter1_reg`` ``op_x_lane2_high_reg`` ``op_x_lane2_quarter3_reg``
3    ``op_x_lane3_reg`` ``op_x_lane3_quarter1_reg`` ``op_x_lane3_high_reg`` ``op_x_lane3_quarter3_reg``
==== ================== =========================== ======================= ===========================

Y and N reach the lanes through four copies each, one for the tiles of each
quarter of X or T, named like those of lane 0's X (``op_y_reg``,
``op_y_quarter1_reg``, ``op_y_high_reg`` and ``op_y_quarter3_reg``). All
copies of a word load in the same cycle with the same value, so no latency
changes. With one copy a lane, an operand bit drove the partial products of
four tiles, and how well synthesis buffered that net decided whether the
lanes met the clock. Synthesis keeps the copies apart by its keep list.

The quotient's own copies of T and X (``quot_t_reg``, ``quot_x_reg``) are
split the same way, one for each quarter of n_0 and y_0, whose full products
read every quarter, and one for each quarter of n_1 and y_1, whose low
products read 64, 48, 32 and 16 bits of theirs.

The W tiles of the quotient's third stage read the high halves of the
column sum and carry and the next word of X. These are chosen between a row
and the first quotient of a product in the stage before, and held in four
copies, one for each quarter of W, each as wide as the quarters that its
low-product tiles read (64, 48, 32 and 16 bits). The Y W word of the row's
context is chosen in the same stage and held in four copies of the same
widths, one for each quarter of the next word of X. W is held the same way
(``w_reg`` to ``w_quarter3_reg``), one copy for each quarter of y0 in the
y0 W tiles. The third stage's two copies of W, one for the sum tiles and one
for the carry tiles, have four copies each, one for each quarter of the high
half that they multiply, and load from those of W at the start of a
product. The first quotient selects its words
x0 and y0 by context with three copies of the controller's second start
cycle, one for x0, one for the y0 of the x0 y0 tiles and one for the y0 of
the y0 W tiles, so that no select or selected word drives more than one set
of tiles. The tiles of the first quotient load in every cycle, since they are
read only in the cycle after a start, so the command's start enables none of
their bits. The accumulator's reads for the accumulate and the resolve,
the quads of a group and the top column (column 4c above the last of c
groups), take one-hot selects by context, decoded from the group and group
count a stage early. The accumulate's selects are zero on a context's first
row. No latency changes.

Controller figures
~~~~~~~~~~~~~~~~~~

The figures of an incoming product (its row count, span, T, T + 2m + 2 and
last read) depend on cmd_m alone. The controller reads them from constant
tables with one entry for each value of cmd_m instead of multiplying m by
the row period, and it compares the last-row start of every length with the
count of the previous product's last read before cmd_m arrives, so that
cmd_m only selects the result. The figures are those of ``rpk_defs.vh``.

Low word check
~~~~~~~~~~~~~~

The quotient datapath forms columns 0 and 1 of each row from its own
copies of x, y_0, y_1, t, n_0 and n_1, and the next row's quotient comes
from that copy. The lanes' own column 1 becomes the column 0 of the next
row, whose low word is dropped. An upset that adds to that word alone
therefore leaves the product unchanged, and one that subtracts from it
changes the product. The low word of every group 0 row must come out zero,
so the multiplier compares it with zero in the cycle after the accumulate
and raises ``fault_low`` when it is not. The flag joins the COUNTER cause
of the fault monitor. Products on an even N, which a rejected job can bring
and for which no W exists, are not checked.

Final subtraction
~~~~~~~~~~~~~~~~~

The last row leaves the accumulator one chunk of four columns a cycle, the
contexts alternating, so each context has two cycles a chunk. In the first
cycle every 64-bit word adds its column carries twice, with a carry-in of 0
and of 1, and the carry into each word is picked from the words below it and
the registered carry of the chunk below. The quad of N that the chunk needs
is picked in the same cycle and registered. In the second cycle the words
subtract that quad in the same way, with the registered borrow of the chunk
below. No carry runs further than 64 bits inside a cycle. The borrow of the
last chunk, with the word above the top, selects z or z - N through masks,
so both are always computed and the latency does not change.

Operand memory
--------------

``rpk_opmem`` has two banks of 2048 words of 72 bits. The job controller names
the active bank, which serves the arithmetic port. The DMA port names its bank
on every access. A bank is never addressed by both ports in one cycle, and an
assertion checks this. Read data returns ``RPK_RD_LAT`` (two) cycles after the
address. The arithmetic port returns corrected data. The DMA port returns the
corrected 72-bit codeword, which the DMA checks again in its last register
before the AXI write data. A corrected single-bit error pulses
``sec_corrected``, and an uncorrectable error pulses ``ded_fault``. A scrub
request writes zeros over the 2048 words of one bank in 2048 cycles.

Zeroization starts at reset and at a rising ``zeroize``, and does both banks at
once. It writes zeros over the 2048 words and then reads one of them back, so
that the macros' output latches, which a write does not clear, also hold
zeros. ``zeroize_busy`` is high for these 2049 cycles, and every port is
refused while it is high. A rising ``zeroize`` during a zeroization starts no
second one. The flop variant of ``rpk_ram_sp`` clears its read register on its
own ``zeroize`` input. The macro variant ignores that input, and its owner
clears the latch with the read described above.

Place fold
~~~~~~~~~~

Each word is bound to its place, the bank and the word address. Every write
into a bank, scrub and zeroization included, adds the fold of its place to
the eight check bits of the codeword. The fold is a constant of odd weight
plus one column for each set bit of the place (``rpk_opm_fold``,
``RPK_OPM_FOLD_BASE`` and ``RPK_OPM_FOLD_COLUMNS``):

========= ====== ======
Place bit Column Weight
========= ====== ======
constant  0x7f   7
addr 0    0x27   4
addr 1    0x77   6
addr 2    0x0f   4
addr 3    0x87   4
addr 4    0x56   4
addr 5    0x8b   4
addr 6    0x50   2
addr 7    0x5f   6
addr 8    0x6a   4
addr 9    0x1d   4
addr 10   0xff   8
bank      0xe2   4
========= ====== ======

A read takes out the fold of the place it expects. The SECDED code has odd
columns only, so the syndrome left by a word from another place is the
difference of two folds. It is even, so it is never taken for a correctable
error. It is not zero for places that differ in one or two bits, or whose
addresses lie less than 56 words apart, in the same or in different banks.
No word of RES, AM_NEW or BM_NEW of the private layout shares its fold with
the word of the same index of P, Q, DP, DQ, QINV or ENT in either bank, and
no word of the ECC result shares it with the word of the same index of KEY,
ENT, SCR_D, SCR_BLIND or SCR_K. Eight check bits hold 128 folds, so other
places do share one (word addresses that differ in bits 0, 1 and 6, for
example). Because the constant is odd, no place folds to zero, so a word
from the memory never passes where a record word or padding, which carry no
fold, is expected.

Each port registers the fold of the place it issued, the active bank and
its address for the arithmetic and key ports, and ``d_bank`` and ``d_addr``
for the DMA port. In the next cycle it selects the codeword of its bank,
takes out that fold and decodes. The arithmetic and key ports return the
corrected data, and a misplaced word raises ``ded_fault``, which the fault
monitor reports as an ECC fault. The DMA port returns the corrected codeword
with its fold kept, so the fold travels with the word to the last register
before the write data, where the DMA takes it out again (see DMA command
interfaces). The fold costs one level of XOR in the write path and the
address-to-register paths, and it joins the check bits in the syndrome tree
of the read, where the data bits are deeper.

A zeroed word holds zero data and the fold of its place, so the read after a
zeroization leaves zero data in the macros' output latches, with the fold in
the check bits.

Job layout of RSA_PUBLIC
~~~~~~~~~~~~~~~~~~~~~~~~

============ ======= ==========================================
Vector       Word    Contents
============ ======= ==========================================
MSG          0       Message
N            64      Modulus
E            128     Public exponent (two words)
SCR          192     Scratch (``CONST_R2``, second output)
W            256     -N^-1 mod 2^64
RES          320     Result
============ ======= ==========================================

DMA command interfaces
----------------------

The job controller, the descriptor unit and the completion writer give the DMA
engine whole-field commands. Commands of one direction complete in the order
in which they were accepted.

Read commands (``rdc_*``): ``valid``, ``ready``, ``ring`` (2), ``addr`` (48),
``bytes`` (13), ``desc`` (the beats go to ``rdd_data`` instead of the operand
memory), ``bank``, ``word`` (11, destination of the field's least significant
word), ``le`` (little-endian field) and ``tag`` (3). The response
``rdr_valid`` carries ``rdr_err`` (0 OK, 1 bus error, 2 window) and
``rdr_tag``. A window refusal issues nothing. ``rd_ar_fire`` pulses with
``rd_ar_tag`` in the cycle of the first address handshake of a command.

Both directions take the window base and limit of the command's ring from
``win_base`` and ``win_limit`` into registers of their own when they accept
the command, so the window check of the first burst starts from a register
and not from the ring select. The check still falls in the cycle after the
command is taken, so no burst issues later than before. A ring's window
cannot be written while the ring is enabled, so the copy equals the
register file's value for the life of the command.

The adders of the check and of the burst split work at intake too. A
command holds at most 512 beats, so its beats end in its first 4 KiB page or
in one of the next two. When the command is taken, the count of pages it
touches (one to three) comes from the low twelve address bits and the beats,
and the number of the next page is summed from the address alone. The issue
cycle then has no adder: it compares the first page with the base and the
limit, in parts of ten bits, and refuses a command of two or three pages
whose first page plus one or two equals the limit, which is checked bit by
bit from the carries that the sum would need. The beats left are compared
against 16 and against the beats to the next 4 KiB edge, which decides the
last burst. The count of bursts with the presented one is kept beside the
count issued, so the response entry is a choice between registers. A burst
that ends on the edge takes the next page from its register, so the next
burst address needs only an 8-bit sum. The one check stands for the window
checks of the field and of its last beat, since a last page below the limit
holds both.

Write commands (``wrc_*``): ``valid``, ``ready``, ``ring``, ``addr``,
``bytes``, ``le``, ``kind`` (0 field from the operand memory, 1 completion
record in ``record`` (128)) with ``kind_n`` (its complement), ``bank``,
``word``, ``gate`` (8) with ``gate_n`` (8), ``keep`` with ``keep_n`` and
``tag``. The gate is
open only for ``gate`` equal to ``RPK_GATE_OPEN`` with ``gate_n`` its
complement. A closed gate sends zero data with the same beats and strobes, or
with ``keep`` set, the same beats with every strobe off. A keep pair that is
not complementary counts as keep and is a gate protocol fault. Any gate pair other
than the open and shut codes is a gate protocol fault and is treated as
closed. A kind pair that is not complementary is a gate protocol fault too,
and the command is written as a field behind a closed gate. Each such command
pulses ``fault_gate`` once. The response ``wrr_valid`` carries
``wrr_err`` (0 OK, 1 bus error, 2 window, 3 integrity) after the last write
response of the command, and ``wrr_flush``, set when the flush dropped the
command at intake or stopped one of its beats, so that its beats were not
all written. It is held three times like the rest of the response.
``wr_aw_fire`` pulses with ``wr_aw_tag`` on the first address handshake of a
command.

The completion writer counts a record from its response. A record with
``wrr_flush`` set during an engine abort was not written and moves neither
TAIL, ERRCNT nor IRQ_STATUS. Under the alarm, or with the flush set outside an
abort (which only a fault can cause, and the alarm follows), it counts as
CPL_BUS, as before. A beat already presented when the flush came completes as
presented and is not reported as flushed, so its record counts with its own
code. The writer's pending marks and its count strobe are held with their
complements, and it reports ``busy`` until a record's count has left it. The
job controller clears the engine abort only when ``busy`` is low, because
the descriptor unit reloads each ring's fetch point from TAIL in the clear's
cycle.

The clear of the engine abort blocks only the allocation and release of the
operand banks, whose owners it drops. A bank clear that starts or ends in
that cycle is still booked, so the clear that the operand memory runs is the
one the bookkeeping records.

The gate, kind and keep pairs travel with every beat to the last register
before ``m_axi_wdata``, and ``rpk_release_gate`` decides there, so no single
upset on the way opens the gate or lets a closed gate write zeros over a pair
area. The flush that stops a beat is registered there as a pair too, and a
flush pair that is not complementary stops the beat and is a gate protocol
fault. The three codewords of a beat also reach that register with their
check bits and the fold of their place. Record words are encoded on their
way in without a fold, so every word is checked. A non-zero syndrome zeroes
the beat and the rest of the command, which answers ``wrr_err`` 3
(integrity). The integrity and flush marks that carry this to the rest of
the command and to its response are kept as pairs, the true rail as the OR
over the beats and bursts and the complement as the AND, and either rail
that asks for integrity or a bus error is obeyed. A mark pair that is not
complementary pulses ``fault_state``.

The last register takes out the place it expects for each word from state of
its own. A write command also carries ``bank_n``, the complement rail of the
job's bank from the job table. When the DMA takes the command it keeps the
place of the field apart from the reader's copy: the bank from ``bank_n``,
the first word read (``word`` for a little-endian field, ``word`` plus the
length less one otherwise), the length in words and beats, the byte order
and whether it is a record. These places wait in a queue of eight, one for
each command whose first burst has issued, and a command does not issue its
first burst while the queue is full. Beat k of a command holds the words 2k,
2k + 1 and 2k + 2 of its reading order in its three codewords. The last
register counts the beats of the command at the head of the queue, forms the
three places of the next beat, and registers their folds when the beat is
loaded. A word past the end of the field, a record word and a beat loaded
during a flush expect no fold. A beat that the reader or the beat queue
repeats, skips or takes from another place, a word read through an upset
read address or bank select, and a command whose bank differs from the job's
complement rail all leave a syndrome and end as an integrity failure. A flush
empties the place queue and restarts the count.

The control state of both directions (command, address and reader valid bits,
the reader's slot, the packer phase, the response and descriptor beat valid
bits) is held with
its complement and a second true copy and read through a vote, and a
mismatch pulses ``fault_state``. The counters of both directions (beats and
bursts left of the command being split, bursts outstanding, write address
credits, read bursts received, write responses of the command and beats left
in the burst being read for the write channel) are each held three times,
true, complemented and true again. The logic reads the majority of the three
and writes its next value into all of them, so a single upset neither
changes a burst's length nor keeps the master from going idle. Any
disagreement pulses ``fault_counter``. The counters of a command or burst are
compared while it is held.

The write direction's queues are held the same way. The pointers and counts
of the burst, response, mark, place and beat queues and the length of the
burst address presented are kept three times and read through a vote. A copy
that differs, or a write pointer that does not lead the read pointer by the
count, pulses ``fault_counter``. Each queued burst carries its first mark and
length three times, and each response entry is queued three times, both
voted at the head of their queue with a disagreement pulsing
``fault_counter``. The valid, first and second bits of the read
latency line, the valid bit of the last register, and the last and first-beat
marks of each beat also travel with a complement and a second true copy, from
the reader through the beat queue to the last register, and are read through
a vote where they decide a push, a load or ``m_axi_wlast``. The write
direction's control state, its command's first-burst mark and kind and the
kind of the burst being read keep a second true copy beside the complement
and are read through a vote as well, the burst's kind also in the queue. The
command-first mark of each beat and the line's read bit travel as pairs. Any
disagreement among these pulses ``fault_state``. A single upset of them therefore neither moves a beat
nor changes the framing of a burst, and the job ends with the alarm.

The write direction also keeps three copies of the command's address, ring,
window, page count, next page, edge count, tag, byte count, first word,
bank, byte order and record, of the record of the burst being read, of the
address and tag of the burst presented, and of the code and tag of the response
register. Each queued burst carries the field's byte count, first word,
bank and byte order three times as well, and the reader keeps its field
state (word address, index and count, bank, byte order, pad and the bytes
left, which give the strobes of the last beat) three times and reads it
through a vote. A disagreement of these pulses ``fault_counter`` while the
command is held or a burst is read. The burst address and the response leave
through a vote on the register outputs, and the window check, the burst
split and the next burst address read the command's copies through a vote
too, so an upset copy neither moves a burst nor changes the record that the
response posts. A disagreement pulses ``fault_counter`` while the command,
the burst address or the response is valid. The response's valid bit is
part of the voted control state, and the bus error mark that the responses
of a command gather keeps a complement and a second true copy, whose
disagreement pulses ``fault_state``.

The read direction is held the same way. Its context, end and beat queues
vote their pointers and counts, and each entry is queued three times apart
from the data words of a beat, voted at the head of its queue. The command's
address, ring, window, page count, next page, edge count, tag, byte
count, first word, bank, byte order and descriptor mark, the burst's
address, length and tag, the code and tag of the beat being packed, the packer's field state (word address, index and
count, byte remainder, bank and byte order) and the response register are
kept three times and compared while in use, with a disagreement pulsing
``fault_counter``. The first marks of the command and of the burst
presented, the token, descriptor, error and flush marks of the beat being
packed, and the error and flush marks that the packer gathers over a
command, keep a complement and a second true copy and pulse
``fault_state``. A single upset of these therefore neither reads another
address nor loses, repeats or cuts short a read burst, places no field word
at another word, bank or byte order, and the fill's response keeps its tag
and code, so a read error is never answered OK and no error is invented.

A flush or zeroize is held until the master is idle. The request is formed
as a true rail (flush, zeroize or the hold register) and a complement rail
(neither flush nor zeroize, and the hold register's complement), and the
hold register and its complement each follow their own rail. Both
directions obey either rail, the last register before the write data takes
the request and the complement rail as its flush pair, and a hold pair that
is not complementary pulses ``fault_state``.

The engine abort register and its parity copy are compared in the register
file every cycle, and their mismatch (``flush_bad``) joins both rails of the
request at once, until the alarm that the mismatch raises two cycles later
zeroizes in its place. An upset that clears the abort while it flushes thus
lets no burst issue and no beat load with its strobes on, and an upset of
the parity copy holds the flush for those two cycles only, so the jobs that
the alarm fails still write their zeros and post FAULT.

``zeroize`` acts as a flush and clears the data registers of both directions
in the same cycle: the packer and descriptor registers, the read and write
beat buffers, the record registers, the read latency line, the beat assembly
and the codewords of the last register. The codewords of a beat already
presented are cleared after its handshake, and ``zeroize_busy`` is high until
then. Read data that arrives during or after the flush is stored as zeros.
Outstanding bursts complete as after an engine abort, and ``idle`` follows
once they have.

``rpk_fifo`` clears the low ``ZERO_W`` bits of every entry on ``zeroize`` in
one cycle and keeps the rest, so a queue of beats keeps its control bits. Its
RAM variant cannot clear part of a row, so it takes ``ZERO_W`` equal to the
width, empties itself, writes zeros over every word and reads one back, with
``zeroize_busy`` high for the depth plus one cycles.

Job timeline
------------

The descriptor unit records the cycle ``t0`` of the descriptor's read address
handshake. The job controller starts the validator at ``t0 + T_FILL``, or at
the end of the fill if that is later, and never earlier than the end of the
previous job's sequencer. The sequencer starts in the cycle of the validator's
done, ``rpk_expseq`` for the RSA and DH opcodes and ``rpk_ecc`` for the ECC
opcodes. The release decision is taken in the cycle of the sequencer's done
(``t_rel``). The completion's write address is first presented at
``t_rel + T_DRAIN``, or after the last write response of the job's result if
that is later.

The job controller holds two job slots, each with its own state machine and
a complemented copy of its state register. It is split into these units:

==================== =========================================================
Unit                 Role
==================== =========================================================
``rpk_job_ctrl``     Order pointers, arithmetic start and grant, the key
                     store and entropy hooks, and the engine abort
``rpk_job_table``    Slot state machines, control fields and failure flags
                     of each slot, and the completion code
``rpk_job_record``   Ring, sequence, tag, opcode, class, key source, slot and
                     recorded load generation of each slot, and the job age
``rpk_job_addr``     Pointers and field ends, overlap hazards, the fill and
                     drain command lists, T_FILL and T_DRAIN of each slot
``rpk_job_fill``     Read commands of the fill and their responses
``rpk_job_drain``    Write commands of the drain and their responses
``rpk_job_release``  Error code and release gate pair at the release
``rpk_job_banks``    Operand bank ownership and the clear after each job
``rpk_job_watchdog`` Due cycles of the validator's and the sequencer's done
``rpk_job_spans``    T_VAL and T_SEQ of each opcode and class or curve
==================== =========================================================

The fill and the drain count the commands they issued and the responses they
took for each job slot. Each count is held three times in the same way as
the DMA's counters and read through a vote, and a disagreement pulses the
controller's ``fault_counter``. The drain
forms ``keep`` and ``keep_n`` each from the drain step.

``rpk_job_addr`` decodes the kind, byte counts and base addresses of a
descriptor in the cycle before its load, and forms the field ends in the load
cycle. The descriptor unit holds those fields steady over both cycles, and a
sweep presents zeros from its claim on.

The fill list reads SRC0 into MSG and then the inline key block or SRC1 field
by field, each from the running address after the previous field. The drain
list writes RES to DST and then AM_NEW and BM_NEW to the pair area with
``keep`` set. The pair commands wait for the responses of the destination
commands and carry the shut code when one of those writes failed.

The ECC lists move one field per command, with the field's exact byte count
(32, 48, 66 or 32), so the DMA pads a big-endian field to whole words and
writes the partial last beat with its padding strobes clear. The second field
of a point or a signature lies one span (16f bytes) above the first, and the
running address steps by that span or jumps to the next pointer. A slot-key
job stops after its SRC0 commands. X25519 commands set ``le``.

=============== ================================================ ========================
Opcode          Fill, in order                                   Drain
=============== ================================================ ========================
ECDSA_SIGN      SRC0 to IN0, KEYPTR to KEY                       RES to DST, RES + 16 to
                                                                 DST + 16f
ECDSA_VERIFY    SRC0 to IN0, SRC1 to IN1, SRC1 + 16f to IN1 +    none
                16, SRC2 to IN2, SRC2 + 16f to IN2 + 16
ECDH            SRC0 to IN0, SRC0 + 16f to IN0 + 16, KEYPTR to   RES to DST
                KEY
X25519          SRC0 to IN0, KEYPTR to KEY                       RES to DST
=============== ================================================ ========================

A job without a destination (ECDSA_VERIFY) finishes its drain in the cycle it
enters it.

The release unit forms its own code pair from the job's failure flags, the
open rail from the error code and the shut rail from the causes themselves,
and combines it bit by bit with the sequencer's pair. Bits that are set in
``RPK_GATE_OPEN`` take the AND of the two codes and the other bits the OR, and
the complement rail the reverse, so the result is open only when both inputs
are open and every single upset leaves a pair that is not a code. The pair is
registered per slot and reaches the DMA unchanged.

Either sequencer's done ends the job, but the controller takes the pair, and
the code of ``rpk_ecc``, only from the done of the job's own sequencer, through
an AND-OR. An idle sequencer keeps the pair of its last job, which can be
open, so a stray done of it gives a pair that is no code and the job ends with
FAULT. BAD_POINT and BAD_SCALAR from
``rpk_ecc`` rank with the validator's code, and BAD_SIGNATURE and CHECK_FAILED
with CHECK_FAILED, and BAD_NONCE between ENTROPY_FAIL and CHECK_FAILED. Any
other code it sends counts as CHECK_FAILED.

At decode the record unit keeps the load generation of the slot named by a
slot-key job (SLOT_STATUS bits 31:16). The key store sees the slot, key
source, key type, class and generation of the executing job, and in the
cycle of the release ``job_end`` with ``pair_commit`` when the code is OK and
``pair_drop`` otherwise. The entropy words are reserved in the cycle the
validator starts, and a reservation left at the release is cancelled, which
discards the buffered words.

``rpk_job_watchdog`` holds a phase register (idle, validator, sequencer) with
its complement, the job's T_SEQ, the due count of the present phase and an
elapsed count. The start of a validator loads T_VAL and T_SEQ from
``rpk_job_spans`` and sets the elapsed count to 1 in the next cycle, and a
validator's done restarts it with T_SEQ as the due count. The flag is
registered, so SPAN reaches the monitor a cycle after the done or the due
cycle, and the alarm rises a cycle after that. A phase that disagrees with
its complement is a STATE fault of the controller. An upset of a count while
a job runs moves its due cycle, which the real done then misses, so it
also ends in SPAN.

``rpk_job_spans`` computes the RSA and DH entries at elaboration from the
specification's formulas and holds the ECC sequencer's T_SEQ as named
constants at the top of the file. ``test-watchdog`` compares every entry with
the model, which reads the ECC figures from the table of "Job timing" in
``doc/interface.rst``, so a T_SEQ changed in the specification and not in
the table fails that test.

On the alarm the controller ends a running job at once, stops the fills,
withdraws the command grant and holds every write command and record until
the fault monitor's ``zeroize`` has fallen and the DMA is idle, because the
DMA retires every command with a bus error while it is zeroized. The
descriptor unit then fetches nothing more.

Private operations
------------------

The private operations share one job layout, so the fill, the validator, the
sequencer and the drain agree on every vector's place. DH_MODEXP keeps its
prime in N, its exponent in E and its pair in AM and BM.

============ ======= ========================================================
Vector       Word    Contents
============ ======= ========================================================
MSG          0       Message c, or the DH base
N            64      Modulus N, or the DH prime P
E            128     Public exponent (two words inline, one from a slot), or
                     the DH exponent x
P            192     Prime p
Q            256     Prime q
DP           320     d_p
DQ           384     d_q
QINV         448     q_inv
AM           512     A_M, or r_M
BM           576     B_M, or s_M
RES          640     Result
AM_NEW       704     Refreshed A_M or r_M
BM_NEW       768     Refreshed B_M or s_M
ENT          832     Entropy words of the job
SCR          896     Scratch of the validator and the sequencer, to word 2047
============ ======= ========================================================

The fill writes the input vectors of an inline key, and the drain sends RES
to DST and AM_NEW and BM_NEW to the key block's pair area. A job that fails
sends the pair area with every strobe clear.

Entropy words
~~~~~~~~~~~~~

The job controller reserves the job's entropy words when it dispatches the
job: two for RSA_PRIVATE_CRT, one for DH_MODEXP, ``RPK_ENT_WORDS_ECC`` of the
curve for ECDH and X25519, twice that for ECDSA_SIGN and none for
ECDSA_VERIFY. The sequencer moves them
into the operand memory with ``LANE_ENT`` on lane 0, which writes m words
popped from the entropy buffer to d .. d+m-1 in m + 6 cycles. A word that is
not there is written as zero and nothing is popped. Such a job has already
failed with ENTROPY_STALL, because the lane command comes later than the
stall bound after dispatch.

``rpk_entropy`` flushes its buffer on a stall. The buffer then holds fewer
words than the reservation, so every word it drops was reserved for the
failed job. A cancel that finds the reservation open, which a job that took
all its words never meets, flushes the whole buffer as well. The repetition
check keeps its last word across either flush.

Exponentiation sequencer
~~~~~~~~~~~~~~~~~~~~~~~~

``rpk_expseq`` runs RSA_PUBLIC on its own two-step state machine and the
private operations on a small program engine (``rpk_expseq_run``). The
program is a constant table (``rpk_expseq_prog``), with the CRT schedule at
entry 0 and the DH schedule at entry 128. Each entry names a unit, an
operation, a length (M = 8L, the ladder length K, K + 1, K + 2, 1 or 2
words), four addresses, each optionally offset by K, by the loop count or by
the exponent word index, and the set of units that must be idle before it
issues. An entry fires in the first cycle in which its own unit and every
unit it waits for have returned their done, so the span depends only on the
opcode and the class. Unit 6 is a delay timer of 2m + 2 cycles inside the
sequencer, used to keep two result outputs of the multipliers apart on the
operand memory port. Every entry that touches the memory waits for every
other unit that can be using the port, except where the table overlaps an
output, a load or a constant command with the product phase of a multiplier.

An entry inside a loop can be skipped by the loop count. A skipped entry
issues nothing and takes one cycle. The probes of the ladder loops run only
at the word boundaries of the exponent, and one entry of the CRT ladder loop
runs only in its second pass.

One loop is active at a time. An up-counter and a down-counter run together
and their sum must equal the loop's last count, otherwise ``fault_counter``
pulses, the down-counter is rebuilt and the gate stays shut. The state and the
program counter are kept with their complements, and a mismatch drops the job
with ``fault_state``.

Every field of the fetched entry is held with its complement as well: the
unit, the operation, the length, the four addresses, the store selects, the
y-one select, the wait set, the immediate, shift, loop-end and finish flags,
the swap select, the capture kind and check slot, the loop entry, kind and
distance, and the skip. A split raises ``fault_state`` and shuts the gate,
but the job runs on. The compare is registered and does not gate the issue,
so the command of the upset cycle may still go out. It is the alarm that
ends the job, and the zeroization clears whatever that command wrote.
Without the complements, a flip of the unit that sends a ladder step of
multiplier 0 elsewhere drops the step. When the step's swap is clear, R1 =
R0 b' still holds, the pair ladder of multiplier 1 is not touched, both
unblindings read the same R0 and the span is unchanged, so the job would end
OK with a wrong result (``test-top-upsets-cmd``).

The complements cannot catch a fault ahead of the entry registers, in the
table or its address, which writes both copies alike. Each row of the table
therefore carries a parity bit, odd over the row and its own address, which
the table's builder computes per row from the row's constants. The fetch
also keeps the fields that it turns into lengths, addresses, the y-one
select and the skip as they were read (60 bits), and the parity bit with
its complement. The entry registers, those fields, the parity bit and the
program counter must give odd parity in every cycle of the program, so a
row read from another address fails as well. The check is registered,
raises ``fault_state`` and shuts the gate, and the job runs on to the alarm
(``test-top-upsets-prog``). As with the complements, the entry that fails
may issue in the cycle before the check. A check of the table's output
before the entry registers would be a function of the fetch address alone,
which synthesis may reduce to a constant, and a check of the entry
registers ahead of the issue would lengthen the issue path, so neither is
made. A fault in the adders that form the addresses and lengths from the
fetched row, or in the next program counter itself, is not covered.

The job parameters (the public length M, and the class and K of a private
job), the kind of the running loop and the capture kind and check slot of
the lane command in flight are held with complements as well, and a split
raises ``fault_state`` and shuts the gate.

=============== =====================================================
Output          Meaning
=============== =====================================================
done            One-cycle pulse at the end of either program
gate, gate_n    RPK_GATE_OPEN or RPK_GATE_SHUT and its complement,
                valid with done
fault_state     State, program counter, a job parameter or a field of
                the fetched entry differs from its complement, or the
                fetched entry fails its parity
fault_counter   Loop counters out of step
fault_bits      Consumed exponent bits differ from the second read, or
                the two formations of a blinded exponent or of c' differ
                (cause COUNTER)
=============== =====================================================

RSA_PRIVATE_CRT runs in this order:

1. W for N, p and q, with e read by a probe. Both multipliers load N.
2. The pair is squared on both multipliers, multiplier 0 writing AM_NEW and
   BM_NEW, and both results are compared.
3. c' = c A' is formed as MM(c + A'_M, A'_M) - A''_M, where the second
   context of the same product gives A''_M. Both multipliers compute it and
   the two products are compared. Lane 0 forms c' from the products of
   multiplier 0. Lane 1 then forms it again from those of multiplier 1 into
   a second vector and compares the two with a CMP of M words. A lasting
   fault of lane 0 thus meets a good copy, and one of lane 1 bends only the
   copy, which nothing else reads.
4. ``CONST_R2PREP`` prepares p, multiplier 0 loads the result, and the
   constant unit then prepares q while multiplier 0 squares. Each multiplier
   finishes the steps that ``CONST_R2`` would issue (six squarings, a load
   of 2^(64(K-1)) into YA and YB and one product), which leaves R_p^2 mod p
   in every store of multiplier 0 and R_q^2 mod q in multiplier 1. One output
   with the Y store as one gives R_p mod p and R_p^3 mod p, and a second
   with R_p mod p loaded gives R_p^2 mod p.
5. Two entropy words are moved to ENT, and d_p + k_p (p - 1) and
   d_q + k_q (q - 1) are formed with CONST_WMAC, d_q' directly after d_p'.
   Both are then formed a second time into a copy 66 words above and
   compared with the first, each with a CMP of K + 1 words.
6. c' is reduced into each half as MM(c'_hi, R^3) + MM(c'_lo, R^2), which
   is c' R_p mod p, and both ladders run 64 (K + 1) + 1 steps in parallel.
   In the second step the constant unit starts ``CONST_RMODN`` for the R mod
   N of the checks, which ends long before the next probe at step 64. The
   probes of the loop wait for the constant unit, so the two never share the
   memory port.
7. Garner: x_q = MM_q(s_q, R_q^2) is X mod q, multiplier 0 forms
   (x_p - x_q) R_p mod p from MM_p(s_p, R_p^3) and MM_p(x_q, R_p^2), and
   h = MM_p(t, q_inv). X = x_q + q h is accumulated in place by K word
   multiply-accumulates, so X = s' R mod N for either order of p and q.
8. KEY_PAIR is issued, then multiplier 0 checks s'^e = c' and multiplier 1
   checks A B^e = 1 on the input pair, each with an 18-step ladder over bits
   16 to 0 of e. The refreshed pair is not used here because an error f with
   f^2 = 1 (f = 1 mod p and -1 mod q) cancels in the squares. The compare of
   step 2 carries the result over to A' and B'.
9. s = MM(X, B'_M) converted out, on both multipliers, and compared.

DH_MODEXP refreshes and blinds in the same way with P in place of N, forms
R^2 mod P with ``CONST_R2`` on multiplier 0, and blinds the exponent as
x + k (P - 1), which is formed twice and compared like the CRT exponents.
x' has M + 1 words, and a lane command takes at most RPK_MAX_M (64), so the
compare runs as two entries. The first compares min(M + 1, 64) words, and
the second the words above 64. The second is skipped where M + 1 fits,
which costs no cycle because the entry after it waits for the lane anyway,
so only class 8 runs it.
Multiplier 1 then forms the blinded base b'_M = MM(c', R^2) on its own and
writes it to scratch. Multiplier 0 raises c' = g r' to x', and multiplier 1
raises the input r to the same x' from the same probe, multiplies by the
input r^-x and must reach 1.

The ladder leaves R0 = b'^x' in XA, XB and YB of multiplier 0 and R1 = R0 b'
in YA, both in the Montgomery domain. One output with R mod P loaded into XA
and YB writes R1 and R0 unchanged to scratch. Multiplier 1 then forms
MM(R0, b'_M) in context B beside its pair check in context A, and the lane
compares it with R1 into the seventh check code. A wrong product of
multiplier 0 anywhere in its ladder breaks R1 = R0 b', and b'_M does not come
from the conversion step of multiplier 0, so a wrong conversion is caught
too. The result is unblinded on both multipliers: multiplier 0 multiplies
its own R0 (still in XB) by s'_M, multiplier 1 the R0 it reads back, each
converts out, and the two results are compared.

The exponent bits reach the swap through ``rpk_expseq_bits``. A probe of K +
2 words at word j of d_p' returns that word and word j of d_q' together, one
word ahead of its use. Each rail holds its word on a true and a false
register, so the swap reaches the multiplier dual-rail. The bits that drove
the swaps are shifted into a second register as they are used, and one step
after a word is spent the same word is probed again and compared, which
raises ``fault_bits`` on any difference. DH loads both rails from one word.

The two formations of a blinded exponent are compared with a lane CMP whose
result is not a check code. A difference pulses ``fault_bits`` (cause
COUNTER) and keeps the gate shut, since it means an upset in the word
multiply-accumulate or in the memory and not a bad input.

The gate opens only when all seven check codes are RPK_XCHK_PASS, no
counter or exponent fault was seen, and the job was not dropped.

Key store on the command port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The key store is unit ``RPK_UNIT_KEY`` of the command port. It answers every
command with ``done`` exactly ``RPK_T_KEY(w)`` cycles after the issue, where w
is the number of words the operation moves, whatever the key source, slot or
data. It writes and reads the active bank through its own client port of
``rpk_arith`` (``key_mem_en``, ``key_mem_we``, ``key_mem_addr``,
``key_mem_wdata``, with the shared read data), one word a cycle.

========= ==== ======= ==========================================================
Operation Key  Words w Effect for a slot key
========= ==== ======= ==========================================================
KEY_PUB   RSA  8L + 1  N to word 64 .., e to word 128
KEY_SEC   RSA  36L     p, q, d_p, d_q, q_inv, A_M, B_M to their vectors when
                       ``cmd_imm`` is 1, the fixed value 1 in every word
                       position when it is 0
KEY_PAIR  RSA  16L     AM_NEW and BM_NEW into the slot's shadow pair
KEY_PUB   ECC  1       Nothing is written
KEY_SEC   ECC  m       The m words of d to ``cmd_d`` .. ``cmd_d`` + m - 1 when
                       ``cmd_imm`` is 1, the value 1 (word 0 is 1, the words
                       above it 0) when it is 0
========= ==== ======= ==========================================================

The ECC rows apply when ``job_type`` is ECC (ECDSA_SIGN, ECDH and X25519)
and the RSA rows for every other type. m is ``RPK_ECC_M`` of ``job_class``
(4, 6, 9 or 4 words for curves 1 to 4, and 4 for a class that is not a
curve). KEY_PAIR is not issued for ECC. For an inline key the key store moves
nothing and only counts, with the same w. The job controller gives it the
job's slot, key source, type, class and the slot's load generation. The
generations of all slots are taken when the job claims its
descriptor fetch, before the read address goes out, and the decoder keeps the
one of the job's slot, so a load that lands while the descriptor is read fails
the job. KEY_PUB and KEY_SEC set ``key_err`` with their done when the slot is
not valid, holds another type or class, or has changed generation, and the
job then fails with KEY_SLOT. KEY_SEC locks the slot from its issue until the
job ends, and SLOT_STATUS shows LOCKED once its copy has ended. The shadow pair is selected by ``pair_commit`` from the job controller
when the job passed and dropped by ``pair_drop`` otherwise.

The validator issues KEY_PUB first, then the public checks, then KEY_SEC with
``cmd_imm`` set only when every public check passed, then the secret checks.
When a public check fails it also replaces every inline secret vector by the
value 1 with ``LANE_SEL``, whose swap rails carry the public outcome, in the
cycles in which a passing job runs the same commands, so that no secret value
enters a multiplier. Its ``err`` carries the public code, and ``poison`` is set
when a secret check fails, which ends the job with CHECK_FAILED. Every check
runs on lane 0, every command runs for every job, and the program depends only
on the opcode and class. The exponentiation sequencer issues KEY_PAIR after
the refreshed pair is in AM_NEW and BM_NEW.

With m = 8L and h = 4L, the programs are the following. The dummy value is
written by ``LANE_CONST`` to SCR, and differences go to SCR + 64.

================= ==============================================================
Opcode            Commands in order
================= ==============================================================
RSA_PRIVATE_CRT   KEY_PUB, PROBE(m) N, CMP(m) c < N, PROBE(2) e, KEY_SEC,
                  CONST(m), SEL(h) of P, Q, DP, DQ and QINV, SEL(m) of AM and
                  BM, PROBE(h) P, PROBE(h) Q, then for d_p and d_q: PROBE(h),
                  SUB(h) p - d_p (or q - d_q), PROBE(h) of the difference, then
                  PROBE(h) QINV, CMP(h) q_inv < p, PROBE(m) AM, CMP(m) A_M < N,
                  PROBE(m) BM, CMP(m) B_M < N
DH_MODEXP         KEY_PUB, PROBE(m) P, PROBE(m) base, SUB(m) P - base, PROBE(m)
                  of the difference, KEY_SEC, CONST(m), SEL(m) of E, AM and BM,
                  PROBE(m) x, SUB(m) P - x, PROBE(m) of the difference,
                  PROBE(m) AM, CMP(m) r_M < P, PROBE(m) BM, CMP(m) s_M < P
================= ==============================================================

A bound of the form v <= t - k is checked as a subtraction without borrow
whose difference is at least k, and v >= 1 or v >= 2 by the probed words.
The probe of e reads two words for either key source. A slot holds e in one
word, so for a slot key the validator ignores the second word, which an
earlier job left.

Key store
~~~~~~~~~

``rpk_keystore`` holds the slot status in registers and the key words in
``rpk_keystore_mem``, two RAMs of 2048 words of 72 bits (a 64-bit word with
SECDED), each built from two fakeram7_2048x39 macros behind the RAM wrapper.
Slots 0 to 3 are in the first RAM and 4 to 7 in the second, with a stride of
512 words. The pair area has two banks, and a select bit per slot names the
current one. A load writes bank 0 and clears the select bit.

======== ====== ================================================
Field    Word   Words
======== ====== ================================================
p        0      4L, or the ECC scalar d from word 0
q        32     4L
d_p      64     4L
d_q      96     4L
q_inv    128    4L
N        160    8L
e        224    1
A_M      256    8L in bank 0, at 384 in bank 1
B_M      320    8L in bank 0, at 448 in bank 1
======== ====== ================================================

The memory has one access port, used by the key commands and the key port,
and one sweep engine per RAM that writes zeros over whole slots, one word a
cycle. A zeroize request makes its slot pending at once. The engine takes the
pending slots in turn, starting after the slot it swept last, so a slot waits
for at most three others and the sweep of a slot takes 512 cycles. While a
zeroize request of its RAM is pending or in progress the engine gives way to
key command accesses to that RAM, which can only reach slots that were not
swept since the RAM was last idle, because a swept slot is invalid and the
key port stays closed until every sweep has ended. A counter of
``RPK_KS_YIELD`` cycles, reloaded while the RAM is idle, limits this. Once it
is spent the engine has the RAM to itself and key command accesses to it are
refused (``ram_held``). An alarm, an engine abort or reset makes every slot
pending, so nothing is accessed and the sweeps keep ``RPK_ZEROIZE_BOUND``.
The erase that a load header or a failed load requests runs in the same way
but gives way to key commands without limit while no zeroize request of the
same RAM is waiting. A request
for the slot being swept is already covered and is not queued again, because
nothing writes a slot while it is swept. After reset every slot is pending,
and ``zeroized`` rises 2,050 cycles after reset.

``zeroize_all`` starts a sweep of every slot on its rising edge and holds the
key port's ready low while it is high, so the fault monitor can hold it as a
level until ``zeroize_busy`` falls. ``zeroize_slots`` is taken as a pulse.

A key command walks the job's fields one word a cycle, from the cycle after
the issue, for w cycles. A key read returns from the RAM one cycle later and
is decoded and registered in the next, so the operand memory write of word i
of KEY_PUB or KEY_SEC is in cycle i + 3 after the issue. KEY_PAIR presents
the operand memory read of word i in cycle i + 2, takes the data two cycles
later and writes the shadow bank in cycle i + 5. Every access ends before
``done`` in cycle w + 6. The layout follows ``job_type`` and ``job_class``,
not the slot, so a command that fails still writes the value 1 in every
position. A read or shadow write is refused when the slot's generation or
validity changed since the issue, or a zeroize holds the RAM. KEY_PUB and
KEY_SEC then end with ``key_err``. A refused shadow write spoils the shadow
pair, whose select bit then stays put, and KEY_PAIR ends with ``key_err``
unless the slot's generation changed, because a zeroize of the job's own slot
erases the pair anyway. The last shadow write is in cycle w + 4, and the
sequencer's end waits for the done, which brings ``key_err`` to the release
decision before the gate is set.

For an ECC job, KEY_PUB walks one empty word position and writes nothing. It
still compares the slot's type, curve and generation with the job's, so a
wrong slot fails at KEY_PUB as for RSA. KEY_SEC reads d from slot word 0 and
writes word i to ``cmd_d`` + i in cycle i + 3 after the issue. The value 1
that replaces d carries the one only in word 0, so it is the scalar 1 and not
the RSA fill. KEY_PAIR moves nothing. An undefined key operation counts w = 0
words and raises ``key_err``.

The job path must keep these rules:

* KEY_SEC takes the lock only when no other lock is held, so the previous job
  that copied a slot must have ended (``job_end``) before the next KEY_SEC
  of any slot, or that copy fails with ``key_err``.
* ``pair_commit`` or ``pair_drop`` comes after the KEY_PAIR done and no later
  than the cycle of ``job_end``. A pair that has neither by ``job_end`` is
  dropped.
* KEY_PAIR writes the shadow only for the job that holds the lock, with the
  generation recorded at its KEY_SEC.

The control registers that guard the key data are kept twice, the second copy
complemented: the valid and select bits of every slot, the lock, the
command busy flag, the refusal of the running command (``lost_reg``) and the
refusal of the shadow pair (``pair_bad_reg``). A complement changes only by
the difference of its register's update, so an upset in either copy stays a
mismatch, and ``fault_state`` is raised in every cycle that follows one. A
refusal counts when either copy holds it, so an upset that clears one copy
still fails the command and keeps the select bit, and one that sets a copy
fails a good command beside the alarm. ``fault_ecc`` pulses for each key read
with an uncorrectable SECDED error. A single error is corrected and not
reported.

Fault monitor
~~~~~~~~~~~~~

Every unit reports its faults as one-cycle flags, grouped by cause
(``RPK_CAUSE_*``). ``rpk_fault_mon`` takes the OR of each cause's flags.

============= ===== ===== ====================================================
Signal        Width Dir   Meaning
============= ===== ===== ====================================================
fault_state   1     in    State register and complement disagree
fault_counter 1     in    Duplicated counters disagree, or a multiplier's
                          dropped low word is not zero
fault_swap    1     in    Swap mask rails disagree
fault_ecc     1     in    Uncorrectable SECDED error
fault_gate    1     in    Gate or kind pair not valid, or a sequencer's gate
                          pair that is no code at the job's end
fault_parity  1     in    Parity error
fault_cmd     1     in    Command to a busy unit, or a multiplier's start
                          count against its complement
fault_span    1     in    Validator or sequencer done off its due cycle
alarm         1     out   High from the cycle after the first flag until reset
alarm_cause   8     out   First cause, lowest code of that cycle, 0 without
                          an alarm
zeroize       1     out   Zeroize request to every store
clear         1     out   First cycle of each zeroization, again after a
                          mismatch, for the arithmetic and ECC complexes
zeroize_busy  1     in    OR of the stores' and the complexes' busy outputs
============= ===== ===== ====================================================

``zeroize`` rises with ``alarm``. It is held for at least
``RPK_FM_HOLD_MIN`` (two) cycles and then until the first cycle in which
``zeroize_busy`` is low, and falls in the cycle after that. A store must
therefore raise its busy output no later than the second cycle of
``zeroize`` and keep it high until it is clear. The monitor zeroizes once per
alarm, and the stores' busy time, at most 2,049 cycles for the operand
memory, keeps the whole within ``RPK_ZEROIZE_BOUND``, which the monitor's
checker asserts.

The monitor's own registers are held with their complements. A mismatch is
cause STATE, and also zeroizes again after an alarm. The outputs take either
rail that asks for the alarm or zeroize, so no upset lowers them, and a cause
register that disagrees with its complement reads as STATE.

The job controller closes the release gate of every job in flight, posts
FAULT for each and stops dispatch until reset.

=============== ================ ============================================
Store           Busy output      Zeroized within
=============== ================ ============================================
Operand memory  ``zeroize_busy`` 2,049 cycles after ``zeroize`` rises
DMA             ``zeroize_busy`` One cycle, or the cycle after the handshake
                                 of a write beat already presented
Arithmetic      ``zeroize_busy`` The cycle after its ``zeroize`` falls
ECC complex     ``zeroize_busy`` The first two cycles of its ``zeroize``
Entropy buffer  none             One cycle
=============== ================ ============================================

The arithmetic complex and the ECC complex clear their registers while their
``zeroize`` is high and keep ``zeroize_busy`` high for as long as the input is
held. They take the monitor's ``clear`` in place of its ``zeroize``, which
the operand memory's own busy then extends, so their busy outputs join the
hold without a loop, and both the alarm's zeroization and STATUS.ZEROIZED
wait for them.

The release decision (``rpk_job_release``) flags a sequencer gate pair that
is neither the open nor the shut code as a protocol error. The job table
registers it, when the job ends on its sequencer's done, as ``fault_gate``
of the job controller, which joins the DMA's gate faults at the monitor.

ECC complex
-----------

``rpk_ecc`` holds the ECC sequencer (``rpk_eccseq``), its microcode ROM
(``rpk_ecc_ucode``), the field register file (``rpk_ecc_frf``) and the curve
constant table (``rpk_ecc_curves``). The sequencer is a third master of the
arithmetic command port, granted as ``RPK_GRANT_ECC`` from its start to its
done. It runs ECDH, X25519, ECDSA_SIGN and ECDSA_VERIFY, including every
range, on-curve and result check, so the validator runs no command for these
opcodes and its done follows its start by one cycle (``T_VAL`` = 1). Field
arithmetic runs on the file. The multipliers take their operands from the
file over the load port of ``rpk_arith`` and return their results over its
two field register result ports. The file reaches the operand memory through
its own client port of ``rpk_arith``.

Ports of rpk_ecc
~~~~~~~~~~~~~~~~

=============== ===== ====== =================================================
Signal          Width Dir    Meaning
=============== ===== ====== =================================================
start           1     in     Start pulse, in the cycle of the validator's done
opcode          8     in     Opcode of the job
curve           8     in     Curve 1 to 4 (the descriptor's CLASS)
done            1     out    One-cycle pulse at the end of the schedule
gate, gate_n    8, 8  out    ``RPK_GATE_OPEN`` or ``RPK_GATE_SHUT`` and its
                             complement, valid with ``done``
err             8     out    Code with ``done``: OK, BAD_POINT, BAD_SCALAR,
                             BAD_SIGNATURE or CHECK_FAILED
cmd_*           .     out    Command port master, as for the sequencers
unit_done,      .     in     Command port responses
rsp_*
fr_res_*        .     in     Result streams of both multipliers
fr_load_*       .     out    Load port into a multiplier
ecc_mem_*       .     out    Operand memory client port
mem_rdata       64    in     Corrected read data of the arithmetic port
fault_state     1     out    A state register differs from its complement
fault_counter   1     out    Loop counters disagree, the scalar bits
                             consumed differ from the second read, or
                             the two formations of a blinded scalar
                             differ
fault_swap      1     out    The swap rails at the file disagree
fault_parity    1     out    Microcode parity error on a fetch
fault_cmd       1     out    Illegal or colliding file command
zeroize         1     in     Clear the file and every register holding data
zeroize_busy    1     out    The clear is in progress
=============== ===== ====== =================================================

The job controller ranks BAD_POINT and BAD_SCALAR in the place of the
validator's code and BAD_SIGNATURE and CHECK_FAILED in the place of
CHECK_FAILED, and it keeps the gate shut for every other failure of the job.

Field register file
~~~~~~~~~~~~~~~~~~~

The file holds 32 registers of three quads (256 bits each), enough for the
nine words of P-521. A value of m words sits in the low words of its register
and the words above it read as zero. The file is flops with one write port per
writer (two result streams, two lanes, the transfer unit) and a read port per
reader, so no access waits on another. Two writers that hit one register in
one cycle, a command to a busy unit and an unknown operation are microcode
errors and raise ``fault_cmd``. Every unit of the file accepts its next
command in the cycle of its previous done, and a register written by a
command can be read by a command issued in the cycle of that command's done.

The sequencer drives one file command a cycle:

=============== ====== ========================================================
Signal          Width  Meaning
=============== ====== ========================================================
frf_valid       1      Command present this cycle
frf_unit        2      ``RPK_FU_LANE0``, ``LANE1``, ``XFER`` or ``LOAD``
frf_op          4      Operation (``RPK_FOP_*``)
frf_q           2      Quads of the curve, 1 to 3
frf_m           4      Words for LDM and STM, 1 to 12
frf_modn        1      Lane operations work modulo n instead of p
frf_d           5      Destination register
frf_a, frf_b    5, 5   Source registers
frf_k           4      Constant index (``RPK_EK_*``)
frf_addr        11     Operand memory word address
frf_mm          1      Multiplier of a LOAD
frf_sel         5      Stores of a LOAD (``RPK_SEL_*``, N included)
frf_swap_t      1      Swap bit, true rail, for SEL and CSWAP
frf_swap_f      1      Swap bit, false rail
frf_done        4      One done pulse per unit
frf_flags       2      LT and EQ of a CMP, valid with its done
cap_valid       1      Arm a capture for the next result stream
cap_mm          1      Multiplier whose stream is captured
cap_a, cap_b    5, 5   Registers for context A and context B
cap_en          2      Capture context A (bit 0) and context B (bit 1)
=============== ====== ========================================================

=========== ============================ ======================================
Operation   Latency                      Effect
=========== ============================ ======================================
ADD, SUB    ``RPK_T_FRF_LANE(q)`` = 2q+4 d = (a +- b) mod M for a, b below M
ADDI, SUBI  2q + 4                       d = a +- b as integers of 4q words,
                                         the carry or borrow is dropped
CMP         2q + 4                       flags LT (a < b) and EQ (a = b)
COPY        2q + 4                       d = a
SEL         2q + 4                       d = s ? b : a, both read
CSWAP       2q + 4                       a, b = s ? (b, a) : (a, b), both
                                         read and both written
LDM         ``RPK_T_FRF_LDM(m)`` = m+4   d = m words from ``frf_addr``, the
                                         rest zero
STM         ``RPK_T_FRF_STM(m)`` = m+3   m words of a to ``frf_addr``
LDC         ``RPK_T_FRF_LDC(q)`` = q+3   d = constant k of the job's curve
SETMOD      q + 3                        the p register (``frf_modn`` 0) or
                                         the n register (1) = constant k
LOAD        ``RPK_T_FRF_LOAD(q)`` = q+1  register a into the stores
                                         ``frf_sel`` of multiplier
                                         ``frf_mm``, one quad a cycle from
                                         the cycle after the issue
=========== ============================ ======================================

M is the p register, or the n register when ``frf_modn`` is set. The swap
bit of SEL and CSWAP arrives on two rails. Both candidates are always read
and both results written, and rails that are not complements raise
``fault_swap``. The capture of a multiplier holds two arms in issue order,
and a result stream with ``RPK_MV_FR`` set takes the oldest: context A's
quads into its ``cap_a`` and context B's into its ``cap_b``, as enabled. A
stream without an armed capture and a third arm while two are pending are
microcode errors.

Curve constants
~~~~~~~~~~~~~~~

``rpk_ecc_curves`` is generated by ``rtl/gen/rpk_ecc_curves.py`` and
committed with it. It is a ROM indexed by curve, constant and quad, with
constants of up to twelve words. A second port gives the sequencer one round
of the inversion chains (``chain_round``, ``chain_data``, registered like the
quads) and the curve's loop counts (``chain_last_p``, ``chain_last_n``,
``chain_last_pn`` and ``fold_last``). R is 2^(64m) for the curve's m of 4, 6,
9 or 4 words, and a constant ending in ``_M`` is in the Montgomery domain.

========= ================================ ===================================
Index     NIST curves                      Curve25519
========= ================================ ===================================
P         p                                p = 2^255 - 19
N         n                                l, the order of the base point
B_M       b R mod p                        a24 R mod p, a24 = 121665
GX        x of G                           9
PAD       c n - 2^L, c n the least         c 8 l l' - 2^L, likewise, with
          multiple of n at or above 2^L,   L = 576
          L = 320, 512 or 640
GX_M,     G in the Montgomery domain       9 R mod p, 0
GY_M
R2P, R2N  R^2 mod p, R^2 mod n             R^2 mod p, R^2 mod l
ONEP,     R mod p, R mod n                 R mod p, R mod l
ONEN
WP, WN    -p^-1, -n^-1 mod 2^64 in word 0  as for NIST
PM2       p - 2                            p - 2
FOLD      2^(64m) mod (n - 1), and 2^s in  0
          word m with s = 64m less the
          bit length of n - 1
BLIND     n                                8 l l', where 4 l' is the order of
                                           the twist (eight words, two
                                           quads)
========= ================================ ===================================

ECC job layout
~~~~~~~~~~~~~~

========== ======= ============================================================
Vector     Word    Contents
========== ======= ============================================================
IN0        0       SRC0: peer point x (y at 16), u, or digest
IN1        32      SRC1 of ECDSA_VERIFY: Q, x then y at 48
IN2        64      SRC2 of ECDSA_VERIFY: r, then s at 80
KEY        96      Scalar d or k, from the inline key or the slot
RES        112     Result: x, u or r, then s at 128
ENT        144     Entropy words
SCR        176     Scratch of the sequencer, to word 383
========== ======= ============================================================

Fields are little-endian words of the number, the words above the field's
length are zero, and the bank clear covers words 0 to 383. The job reserves
``RPK_ENT_WORDS_ECC`` words: one blinding word and m words of a random Z.

Field register file internals
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rpk_ecc_frf`` decodes the command port and holds the storage
(``rpk_ecc_frf_store``), two lanes (``rpk_ecc_frf_lane``), the transfer unit
(``rpk_ecc_frf_xfer``), the load unit (``rpk_ecc_frf_load``) and one capture
per multiplier (``rpk_ecc_frf_cap``). The storage is 32 registers of three
quad flops plus the p and n registers. Every quad has an and-or write mux over
seven ports: two per lane (CSWAP writes two registers), the transfer unit and
the two captures. Reads are plain multiplexers on the register fields of the
command, so every reader has its own port.

Every unit writes its result in the cycle before its done, and every reader
except the load unit reads from the cycle after its issue. A command issued in
a done cycle therefore sees that command's result. The load unit reads quad 0
in its issue cycle with ``frf_a`` straight from the port, so that its beats
leave from flops, and ``frf_a`` of a LOAD must come from a flop of the
sequencer.

A lane is quad-serial. Cycles are counted from the issue:

============== =============================================================
Cycle          Step
============== =============================================================
1 .. q         Quad j of a, b and the modulus is read into the lane
2 .. q + 1     Carry-save step of the y channel, then both 64-bit sums of
               every word (carry-in 0 and 1) for both channels
3 .. q + 2     Word carries are resolved with the carry of the previous
               quad, and the quad goes to the x and y buffers
2q + 3         The selected buffer is written, quads above q as zero
2q + 4         Done, with LT and EQ for CMP
============== =============================================================

The two channels compute the candidates of every operation:

=========== ======================= ============================= ===========
Operation   x channel               y channel                     Result
=========== ======================= ============================= ===========
ADD         a + b                   a + b + ~M + 1                y if the
                                                                  y sum
                                                                  carries out
SUB         a + ~b + 1              a + ~b + M + 1                y if x
                                                                  borrows
ADDI, SUBI  a + b, a + ~b + 1       zero                          x
CMP         a + ~b + 1              zero                          flags only
COPY        a                       zero                          x
SEL         s ? b : a               zero                          x
CSWAP       s ? b : a               s ? a : b                     x to a,
                                                                  y to b
=========== ======================= ============================= ===========

The y channel of ADD adds three terms, so its carry out is the carry of the
final adder or the carry that leaves the top of the carry-save step. The
result is picked with a mask from that carry, and SEL and CSWAP pick with
masks from both swap rails, so both candidates are always computed and read.
``fault_swap`` is high in every cycle in which a lane holds a SEL or CSWAP
whose rails are equal.

The transfer unit drives the operand memory port from flops. LDM reads word
i in cycle 1 + i, takes it ``RPK_RD_LAT`` cycles later into its buffer and
writes the register in cycle m + 3. STM copies register a into the buffer in
cycle 1 and writes word i in cycle 2 + i, shifting the buffer down a word per
write. LDC and SETMOD present quad j to the curve table in cycle 1 + j, take
its data a cycle later and write in cycle q + 2. The buffer is cleared at
every issue, so the words above m or q are written as zero.

A capture is armed from the cycle after ``cap_valid``, so the arm must come
at least one cycle before the stream's first quad. It keeps two arms and a
head pointer to the oldest, each held with its complement, and a stream
writes through the head arm. The head arm is spent in the first cycle
without a quad after its stream, and a new arm may come in that cycle, also
when two are pending. A quad with index j is written to quad j of the register and clears the
quads above it, so a stream leaves exactly its own value. A quad index above 2
is refused.

``fault_cmd`` is registered and pulses once for every cycle that had an
illegal command (an operation of another unit or an unknown one, q of zero
outside LDM and STM, m outside 1 to 12 for LDM and STM), a command to a busy
unit, a quad without an armed capture or with an index above 2, a third arm
while two are pending, an arm or head pointer that differs from its
complement, or two writers on one register. A refused command is
dropped and the running one is not disturbed. Zeroize clears every data flop
in each cycle in which it is held and drops every command without a done.
``zeroize_busy`` is high in the first two cycles of zeroize and then falls
while zeroize is still held, because the fault monitor holds zeroize until
every busy has fallen.

``make test-frf`` runs the file against a model with OpenSSL moduli for the
four curves, a two-cycle memory model and a stand-in for the curve table,
together with the fault cases and a zeroize. The bound checker
``rpk_ecc_frf_chk`` checks every done against the latencies of
``rpk_defs.vh``, quiet data outputs and, through ``data_zero``, that zeroize
leaves no data behind.

ECC sequencer
~~~~~~~~~~~~~

``rpk_eccseq`` runs the programs of ``rpk_ecc_ucode``, a ROM of 1024 words
written one symbolic instruction per line. Each instruction issues at most one
command: an arithmetic command, a file command, or a product that also arms
the file's capture. Instructions issue in program order, at most one a cycle,
each in the first cycle in which its own unit and every unit of its wait mask
are idle. A unit is busy from its issue to its done, and every done comes a
fixed number of cycles after the issue, so the schedule depends only on the
opcode and the curve. A multiplier is the exception, because it may hold two
products, as below. ECDH starts at word 0, X25519 at word 256, ECDSA_SIGN
at word 512 and ECDSA_VERIFY at word 768. Each program has a ROM module of its
own (``rpk_ecc_ucode_ecdh``, ``_x25519``, ``_sign`` and ``_verify``), and
``rpk_ecc_ucode`` picks one by the top two bits of the address and adds the
parity bit. The instruction builders and the register names are shared through
``rpk_ecc_ucode.vh``.

The multipliers and the four file units may take their next command in the
cycle of their done. The lanes, the constant unit and the key store are
idle from the cycle after their done. A LOAD into a multiplier also waits
until four cycles after that multiplier's last product issue, because the
multiplier takes no quad in the issue cycle of a product and the four cycles
after it, so the loads of the next product can follow a product closely in
the program. An instruction whose swap bit or
immediate comes from a check result waits for the cycle after the done of the
compare, so it sees the updated code. The program itself keeps the operand
memory port to one user at a time, by waiting for every unit that could be
using it.

The sequencer holds, for each multiplier, the cycles left to the done of its
newer and its older outstanding product, each with its complement. A product
issue moves the newer count to the older one and loads the newer with
``RPK_T_MM_MOVE(m) - 1`` for a product that moves its result, or
``RPK_T_MM_MUL(m) - 1``, and both count down to zero, which they reach in the
cycle of the done. A product on a multiplier issues once ``m P(m)`` cycles
(``RPK_MM_ROWS``, 24, 36 and 54 on the three NIST curves) have passed since
that multiplier's last product and its older product is done, so the newer
one may still run. A moving product also waits while its result stream would
meet one of the other multiplier's, whose streams fill the last ``2c(m)``
cycles before their dones, because the file takes one stream at a time. A
non-product command on a multiplier waits for both products. The wait mask
names the newer product's done of a multiplier (and with it the older's), and
the OLDER field the older product's done alone, so that a load of a moved
value waits for exactly the product that writes it. A product that depends
on the stores its predecessor writes back names its own multiplier in the
wait mask, because only a product issued at or after its predecessor's done
keeps that write-back. Each complement counts up on its own while its count
counts down, loaded from the complemented product latencies, so an upset of
the shared next value cannot move both alike. A count that differs from its
complement raises ``fault_state`` and shuts the gate.

The job parameters that the start sets from the curve (the field and scalar
word counts, the blinding lengths, the loop bounds of the ladder and the
digest shift, the pair period, the product latencies less one and the bounds
of the stream wait) and the sign and verify flags of the opcode are held with
their complements, and so are the loop's first entry and its ladder flag and
the check group, condition and probe kind of the compares and probes in
flight. The split is registered, raises ``fault_state`` and shuts the gate
(``test-top-upsets-eccjob``).

The instruction register holds the fetched word and its parity bit (odd
parity over 108 bits), and the parity is checked in every cycle of a job.

============ ======= ==========================================================
Field        Bits    Meaning
============ ======= ==========================================================
UNIT         3:0     ``RPK_EU_*``: MM0, MM1, AL0, AL1, CONST, KEY (the command
                     port units), FL0, FL1, FX, FLD (the file units), NONE
OP           7:4     Operation of the unit
LEN          10:8    Length: m, scalar words, m + 1, one word, blinding words
A, B, N, D   54:11   Addresses of a command, or the registers of a file command
                     (D, A, B) and its memory address (N). A product captures
                     context A into D and context B into B
K            58:55   Constant index of LDC and SETMOD
SEL          63:59   Stores of a LOAD or MM_LOAD
MM, MODN     65:64   Multiplier of a LOAD, lane modulo n
YONE         67:66   ``cmd_yone`` of a product
IMM          69:68   0, 1, or 1 exactly when every point check passed
SWAP, BIT    75:70   Swap source: none, ladder bit, point rejected, point or
                     scalar rejected, a clamp bit of the key (BIT), bit 255 of
                     u, scalar rejected
SHIFT        76      Consume the ladder bit after this issue
CAP          78:77   Contexts captured by a product (``cmd_sel`` = 1 << MV_FR)
CHK, COND    82:79   Check group of a compare and the flag it must show (LT,
                     EQ or not EQ)
PCAP         85:83   What a probe on AL1 returns: next scalar word, second
                     read, clamp bits, bit 255 of u
SKIP         87:86   Skip by the loop count (prefetch, second read), or follow
                     the p chain of the inversion loop (PCHAIN)
OFF          89:88   Address offset by the scalar word in use (next, previous,
                     top), or word m of the word address of the constant unit
                     (top)
CTL          92:90   Enter the ladder loop, enter the inversion loop (its
                     chains named by K), loop end, end of the program, call,
                     enter a counted loop (its count named by K)
WAIT         102:93  Units that must be idle
XSKIP        104:103 Follow the n chain of the inversion loop (NCHAIN)
OLDER        106:105 Multipliers whose older product must be done
P            107     Parity
============ ======= ==========================================================

A skipped instruction issues nothing and takes one cycle. A loop runs a fixed
number of passes per curve: 64 times the scalar words for the ladder (5, 8, 10
and 9 words, so 320, 512, 640 and 576 steps) and one pass per round of the
inversion chains, whose counts the curve table gives. The loop count is held
as an up-counter and a down-counter whose sum must equal the last count,
otherwise ``fault_counter`` pulses, the down-counter is rebuilt and the gate
stays shut. The counted loops run 64 passes (57 on P-521) for the digest shift
and the curve table's number of folds for the nonce (3, 2 and 2 on P-256,
P-384 and P-521). The state and the program counter are held with their
complements.

An inversion raises x to p - 2 or n - 2 by a fixed chain of products, one
round of the loop per product. The curve table's chain port returns, for the
round that the up-counter holds in the next cycle, one operation per chain:
idle, a squaring, a product by a table entry, or a restart from a table
entry, whose square it forms. Any round may also capture its product into a
table entry. An instruction with the PCHAIN skip follows the p chain and one
with NCHAIN the n chain. A LOAD so marked runs only before a product by an
entry or a restart. It takes its register from the chain, into Y of both
contexts for a product and into X and Y for a restart. A product so marked
runs in every round but an idle one and arms a capture of context A when the
chain asks for one. A square needs no load, because a product leaves its
result in X and Y. The table registers are 6 to 14 for the p chain (Z0 is x)
and 18 to 26 for the n chain (18 is x). The chains and their round counts
depend only on the curve.

``rtl/gen/rpk_ecc_curves.py`` builds each chain by sliding windows of 3 or
4 bits, whichever needs fewer cycles, over the odd powers x, x^3 .. x^15 and
x^2. The first rounds square x and then multiply up the odd powers, each
captured. The window of the top bits then restarts the chain unless the
product already holds it, and every later window costs its squarings and
one product. A loaded entry is captured at least two rounds before its load.

========== ============ ============ ============
Curve      p chain      n chain      Captures
========== ============ ============ ============
P-256      292          310          8 each
P-384      467          474          8 each
P-521      655          641          8 each
Curve25519 322          .            8
========== ============ ============ ============

The loop body issues its LOADs into the operand copies while the previous
product runs (see the multiplier issue rule), so rounds follow each other at
the product latency. Two empty words after the loop end keep each LOAD five
cycles after the product issue. When both chains run, the product on
multiplier 1 follows the one on multiplier 0 by six cycles, because the file
takes one result stream at a time and a capture streams for up to six
cycles.

A call runs another program's instructions from the word in A until the
program counter would reach the word in B, and then continues after the call.
The ECDSA programs use it to share the ECDH code, so the ladder, the
inversion and the point checks exist once. ECDH and X25519 call their own
double formation of the blinded scalar at the end of their programs. The return and exit words and the
armed flag are held with their complements like the program counter. An END
never issues in a cycle in which a compare reports, so the gate sees the code
of a compare that ends the program.

ECDH runs in this order:

1. KEY_PUB, SETMOD and LDC of p, p into the N store of both multipliers
   (LOAD), W through scratch into both (STM, MM_LOADW).
2. LDM of x and y, CMP x < p and y < p, both into the Montgomery domain with
   one product by R^2 mod p, then y^2 against x^3 - 3x + b (point group).
3. SEL of G_M in place of a rejected point, KEY_SEC with ``cmd_imm`` set
   only when the point passed, LDM of d, CMP d < n and d != 0 (scalar
   group), and LANE_SEL of the integer 1 in place of d when the point or the
   scalar was rejected.
4. LANE_ENT of m + 1 words, LDM of Z, k' = d + r n with CONST_WMAC into
   scratch and a second time into ``RPK_LAY_ECC_SCR_K2``, LDM of both and a
   CMP that must find them equal (``RPK_ECOND_SAME``, otherwise
   ``fault_counter``), then k' + PAD by ADDI over the ladder's words, which puts the top
   set bit of the scalar at bit L (5, 8, 10 and 9 words of 64 bits) for every
   d and r. P = (x Z, y Z, Z) goes into R0 and (0 : Z : 0) into R1, all in
   the Montgomery domain.
5. One pass of the step body, called without its swaps and probes, leaves
   2P in R0 and P in R1. This is the pair after the implied bit L, so the
   scalar bit register enters the ladder with a previous bit of 1, and every
   step works on points randomized by Z. The pass is the same for every
   scalar.
6. The ladder over the L bits below the implied one, the two sums that
   finish Y0 and Y1 of its last step, a last CSWAP and the second read of
   word 0 of the scalar.
7. Z0^(p-2) by the p chain on both contexts of MM0, x and y by one product, the on-curve
   check of the result (result group), the product with ``cmd_yone`` and STM
   of x into RES.
8. LDM of x back from RES. Multiplier 1 forms x Z0 in context A and x with
   ``cmd_yone`` in context B from x and Z0 of the file, and CMP x Z0 = X0 and
   CMP of its conversion with the words read back (both in the result group)
   end the job. An upset of x after the on-curve check fails the first, and
   one of the first conversion, of x before its STM or of the STM's buffer
   the second.

Every product runs on two contexts that the program has loaded. Where a
product needs one context, the other gets the same operands, so no
multiplier ever reads a store that the previous job left.

X25519 probes k and u for the clamp bits and bit 255 of u, forms the small
integers 1, 2, 4 and 19 and 2^255 from p, p - 2 and 9, and 2^254 as the
product of 19 by itself (2^255 is 19 modulo p). The clamped k is
k - k[2:0] - k[255] 2^255 - k[254] 2^254 + 2^254, each term picked by a SEL
whose swap rails carry the key bit, and is stored as eight words for WMAC
with the eight words of 8 l l'. k + 8 r l l' is formed twice and compared as
in ECDH. The scalar is lengthened with PAD and the
ladder starts from (2P, P) after one pass of the step body on P and (Z : 0),
as for ECDH. u is taken into the Montgomery domain by one
product, which also reduces it modulo p, and 19 R mod p is subtracted when
bit 255 was set. After the ladder X0 and Z0 are copied, the relation between
the final pair and u is checked, x = X0 / Z0 is formed on multiplier 0 with
Z0^(p-2) by the p chain and converted, and a zero x fails. x is stored into
RES and read back. Multiplier 1 then forms x Z0 from the copy of Z0, which
must equal the copy of X0, and converts x a second time, which must equal the
words read back. The copies are taken before the relation reads X0 and Z0,
so an upset of either register after that read, in the inversion loop, in
either product or in the file before the store fails one of these compares.
All four compares are in the result group, and the point and scalar groups
pass from the start.

ECDSA_SIGN runs in this order:

1. KEY_PUB, both moduli into the file, p and W_p into both multipliers, and
   W_n into scratch. KEY_SEC, CMP d < n and d != 0 (scalar group), and
   LANE_SEL of the integer 1 in place of a rejected d (scalar swap source).
2. LANE_ENT of m + 1 words into ENT (blinding word and Z) and of m + 1 words
   into ENT + 16 (c).
3. e = (F >> 64) 2^s + ((F mod 2^64) 2^s >> 64) with s = 64, or 57 for the
   66-byte field of P-521, by ADDI doublings of both parts in a counted
   loop, then one SUB modulo n, and STM of e into scratch.
4. c mod (n - 1) on the constant unit, in fixed steps. The modulus is even,
   so neither multiplier can reduce by it. With F = 2^(64m) mod (n - 1) from
   the curve table, each fold replaces c by its low m words plus its word m
   times F (CONST_WMAC with the OFF top offset on the word address). The
   first fold copies c out of ENT into scratch, and the folds (3, 2 and 2)
   leave c below 2^(64m). Then q = floor(c / 2^b), with b the bit length of
   n - 1, is word m of c 2^s (s = 64m - b, a word of the FOLD constant), c
   becomes c - q (n - 1) by a CONST_WMAC with 2^(64m) - (n - 1), which is
   below 2 (n - 1), and one LANE_MODADD of zero modulo n - 1 subtracts n - 1
   where it fits. k = the result + 1 by ADDI is stored into scratch. Only
   P-521, whose n - 1 is 521 bits long, needs the quotient step, and on the
   other curves q is 0.
5. k' = k + r n with CONST_WMAC, formed twice and compared as in ECDH, and
   three calls of ECDH, for the start code of its step 4, the pass of step 5
   and the ladder of step 6, with G as the start point. A call cannot nest,
   so the ECDSA programs make the three calls themselves.
6. n and W_n into multiplier 1, k R mod n, and one inversion loop that runs
   Z0^(p-2) by the p chain on multiplier 0 beside k^(n-2) by the n chain on
   multiplier 1. The n table takes the registers of n and R^2 mod n, which are
   loaded again after the loop.
7. A call of ECDH for the affine x, the on-curve check of k G (result group)
   and x out of the Montgomery domain, then a second conversion of the same
   affine x for the second r, and the on-curve check again on that affine x
   (result group). An upset of x between the first check and the
   conversions is caught by the second check.
8. r = x mod n by one SUB (x < p < 2n), CMP r != 0 (point group), STM of r
   into RES, then k^-1 R and r R in one product, r d, w = e + r d, and
   s = k^-1 w, CMP s != 0 (point group) and STM of s into RES + 16.
9. LDM of k, d, e, r and s from memory, s k and r d in one product, e / R by
   ``cmd_yone``, and CMP s k / R = (r d + e) / R (result group), so the check
   covers the words that the drain sends. CMP of the second conversion of
   step 7, taken modulo n, with the r read back (result group) catches an r
   that changed after its conversion, for which s would be consistent.

ECDSA_VERIFY runs in this order:

1. Both moduli, p and W_p into both multipliers, W_n into scratch. The digest
   is copied to scratch and Q to IN0, and a call of ECDH's point checks
   leaves Q, or G when Q was rejected, in the Montgomery domain (point
   group).
2. CMP 0 < r < n and 0 < s < n (scalar group), and SEL of 1 in place of r and
   s when Q, r or s was rejected.
3. e as for a signature, w = s^(n-2) by the n chain on multiplier 1, and
   u1 = e w and u2 = r w in one product.
4. Two runs of the ECDH ladder with Z = 1: u1 G, stored into scratch, then
   u2 Q. Each scalar is written as m + 1 words with a zero top word and is
   lengthened with PAD like a secret one.
5. A counted loop of empty passes clears the ladder's loop state, and a
   call of one ECDH ladder step adds the two points. The step's addition
   lands in R1 whatever its swap bit is, and its doubling is not used.
6. A call of ECDH's inversion and affine code, whose on-curve check fails for
   the point at infinity (x = y = 0), then x(R) mod n by one SUB and CMP with
   the r in use (both in the result group).

Sign uses the groups as follows: scalar for the range of d, point for r != 0
and s != 0, and result for both result checks. Verify uses point for Q,
scalar for the range of r and s, and result for the on-curve check and
x(R) mod n = r. The scratch words of the ECDSA programs are named in the "ecc
sequencer" block of ``rpk_defs.vh`` (``RPK_LAY_ECC_SCR_*`` and
``RPK_LAY_ECC_ENT_C``).

Each group holds a code (``RPK_ECODE_PASS`` or ``RPK_ECODE_FAIL``) and its
complement in ``rpk_eccseq_codes``, which also forms the gate pair and ``err``. A group passes once one of its compares passed and none failed,
so a group whose compare never ran stays failed. A code that differs from its
complement raises ``fault_state``. The gate opens only when all three codes
pass and no counter, scalar, parity or code fault was seen. ``err`` is
BAD_POINT when the point group failed, otherwise BAD_SCALAR when the scalar
group failed, otherwise CHECK_FAILED when the gate is shut, otherwise OK.
ECDSA_SIGN reports BAD_SCALAR first, then BAD_NONCE for the point group.
ECDSA_VERIFY reports BAD_POINT first, then BAD_SIGNATURE for a failed scalar
or result group.

Scalar bits reach the swap through ``rpk_eccseq_bits``. A LANE_PROBE of one
word on AL1, a lane the programs use for nothing else, returns the next word
of k' in ``rsp_w0`` at the first step of each word, and the word is loaded
into a true and a false register at the word boundary. The swap of a step is
the bit of the step xor the bit of the step before, on each rail on its own,
so one CSWAP per coordinate and step is enough, and the last CSWAP after the
loop uses bit 0. The bits that drove the swaps are shifted into a register,
and at the second step of the next word the spent word is probed again and
compared, which raises ``fault_counter`` on a difference. ``ladder_step``
pulses when the first instruction of a step issues.

The ECDH step runs the addition R1 = R0 + R1 (Algorithm 4 of Renes, Costello
and Batina) and the doubling R0 = 2 R0 (their Algorithm 6) as 27 products,
seven products of two contexts on each multiplier, where the last product of
MM1 computes one context only. The factors of two and three of the formulas
are moved into the additions. The doubling forms b (2 X0 Z0), X3 X0 Y0 and
Y0 Z0 Z3 and doubles the difference of the last two afterwards, and its Z3
is eight times Y0 Y0 Y0 Z0. The addition's t3 t0 reads only first products.

The program issues in order, one instruction a cycle, and its order comes
from the issue rules. Each multiplier holds two products, and its next one
issues ``m P(m)`` cycles after the previous one while that one's result still
streams, so a multiplier's seven products take 168 cycles at m = 4. The
operands of the next product are loaded into the operand copies while the
current ones run, every product loads all four of its stores, and the
addition chains run on both lanes between the products. The step begins with
the swaps of X and Z, and its first products read X and Z only. The products
that finish Y0 and Y1 (X3 Y3 and X3 Z3, t0 Z3 and t0 Y3) come last, and the
two sums that form Y0 and Y1 from them run in the next step after its first
two products, followed by the swap of Y with the shift of the scalar bit. The
next step therefore starts while they run. R0 enters the ladder with its Y
held as DYP + DYT = Y + 0 and R1 with AYP + AYT, which the start code sets,
and the two sums of the last step run after the loop before the last swaps.
The products of a P-256 step issue in these cycles, counted from the step's
first instruction (``make ecc-step``, which prints them for the middle step
of each ladder):

===== ===== ==================================== ====================================
Cycle Unit  Context A                            Context B
===== ===== ==================================== ====================================
12    MM1   X0 X1                                X0 Z0
17    MM0   Z0 Z1 (t2 of the addition)           Z0 Z0
36    MM1   Y0 Y1                                Y0 Y0
41    MM0   X0 X0                                (X0 + Z0)(X1 + Z1)
60    MM1   (X0 + Y0)(X1 + Y1)                   (Y0 + Z0)(Y1 + Z1)
65    MM0   b t2 of the addition                 b Z0 Z0
88    MM1   b (2 X0 Z0)                          b Y3 of the addition
90    MM0   X0 Y0                                Y0 Z0
136   MM1   Y0 Y0 Y0 Z0                          X3 X0 Y0 of the doubling
147   MM0   Y0 Z0 Z3                             t3 t0 of the addition
160   MM1   t3 X3 of the addition                t4 Z3 of the addition
171   MM0   t4 Y3 of the addition                not captured
184   MM1   t0 Z3 of the doubling                t0 Y3 of the addition
195   MM0   X3 Y3 of the doubling                X3 Z3 of the addition
===== ===== ==================================== ====================================

The step takes 214 cycles on P-256 (``make ecc-step``), against the plan's
215. The gaps of a multiplier beyond its 168 cycles of pair periods come from
the chain of three dependent products with their additions and loads, from
the first products, which wait for the swaps of X and Z, and from the stream
rule between the multipliers.

The step of X25519 follows RFC 7748, section 5, with R1 started as
(u Z : Z):

===== ================================= ===================================
Round MM0 contexts A, B                 MM1 contexts A, B
===== ================================= ===================================
1     AA, BB                            DA, CB
2     AA BB, a24 E                      (DA + CB)^2, (DA - CB)^2
3     E (AA + a24 E), u (DA - CB)^2
===== ================================= ===================================

Measured with ``make ecc-step``:

============ ========= ============ ==========
Curve        T_SEQ     Ladder steps Step
============ ========= ============ ==========
P-256        79,334    320          214
P-384        181,395   512          308
P-521        327,905   640          440
Curve25519   101,796   576          156
============ ========= ============ ==========

The X25519 step is bound by its chain of three dependent products with an
addition and loads between each.

The ECDSA sequencer schedules, measured with ``make ecc-step``:

============ ========== ============ ============
Curve        Sign T_SEQ Verify T_SEQ Ladder steps
============ ========== ============ ============
P-256        80,953     159,649      320, 640
P-384        183,022    363,609      512, 1,024
P-521        329,551    655,383      640, 1,280
============ ========== ============ ============

The inversion loops, from the instruction that enters the loop to the first
one after it, were measured with ``make ecc-step
ECC_ARGS=+pcs=185,191,399,405,587,601,813,819``, which prints the first
cycle of each job at which the sequencer holds each of those words. Z0^(p-2)
is the loop of ECDH, measured in an ECDH job on P-256, in the inversion of R
by ECDSA_VERIFY on P-384 and P-521 and in X25519 on Curve25519.

============ ============= ============= ================
Curve        Z0^(p-2)      Sign, p and n Verify, s^(n-2)
============ ============= ============= ================
P-256        9,928         10,579        10,572
P-384        22,414        22,809        22,802
P-521        44,534        44,615        43,656
Curve25519   10,944        .             .
============ ============= ============= ================

A round takes the 34 cycles of a product at m = 4, and a capture three more.
Of the sign loop's 310 rounds at P-256, the p chain is idle in the last 18.

The nonce of a P-256 signature, from the first instruction of the fold
(cycle 570 of the job) to the done of the product that takes Z into the
Montgomery domain (cycle 913), takes 343 cycles: three folds, the quotient
step and the subtraction, k + 1, both formations of k + r n and their
compare, the load of Z and its product.

The requirement of at most 90,000 cycles for a P-256 signature at the top
level is met. ``make ecdsa-cycles`` measures 81,234 cycles. Of the
sequencer's 80,953 cycles (``make ecc-step``), the start point, the pass
that forms 2P and the ladder take 68,825, the shared inversion loop 10,579,
the nonce as above 343, the digest shift 448 and the rest, the second
on-curve check of k G included, 758.
