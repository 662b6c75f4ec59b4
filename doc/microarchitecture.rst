Microarchitecture
=================

This document describes the internal structure of the engine and the
interfaces between its units. The behaviour seen at the ports and registers is
specified in the interface specification (``interface.rst``), which takes
precedence where the two differ. Every width, opcode, field position, latency
and layout constant named here is defined once in ``rtl/rpk_defs.vh``.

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
               +-------------+   | expseq         |   |  2 banks  |-----+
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
command only to an idle unit, and a command to a busy unit raises the
``fault_cmd`` flag.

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
both inputs are below N, and a defined result below R otherwise, in the same
number of cycles. ``CONST_RMODN`` and ``CONST_R2`` accept every odd modulus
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
multiplier must be idle and receive no command in the cycles of the stream,
and a multiplier has at most one move outstanding. Breaking either rule
raises ``fault_cmd``.

The field register port carries ``fr_res_valid``, ``fr_res_mm`` (source),
``fr_res_ctx``, ``fr_res_quad`` and ``fr_res_data`` (256 bits) for each moved
quad. The load port (``fr_load_valid``, ``fr_load_mm``, ``fr_load_sel``,
``fr_load_quad``, ``fr_load_data``) writes one quad a cycle into the named
stores of an idle multiplier, and the quad is usable from the next cycle. A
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
fr_res_*        .     out    Field register result port, above
fr_load_*       .     in     Field register load port, above
=============== ===== ====== =================================================

The multipliers, the lanes, the constant unit and the key store share the
operand memory port, and the schedule keeps them apart. An assertion checks
that no two drive it in one cycle.

Operand memory
--------------

``rpk_opmem`` has two banks of 2048 words of 72 bits. The job controller names
the active bank, which serves the arithmetic port. The DMA port names its bank
on every access. A bank is never addressed by both ports in one cycle, and an
assertion checks this. Read data returns ``RPK_RD_LAT`` (two) cycles after the
address. The arithmetic port returns corrected data. The DMA port returns the
corrected 72-bit codeword, which ``rpk_dma_wr`` checks again in its last
register before the AXI write data. A corrected single-bit error pulses
``sec_corrected``, and a double-bit error pulses ``ded_fault``. A scrub request
writes zeros over the 2048 words of one bank in 2048 cycles, and zeroization
does both banks at once.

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

Write commands (``wrc_*``): ``valid``, ``ready``, ``ring``, ``addr``,
``bytes``, ``le``, ``kind`` (0 field from the operand memory, 1 completion
record in ``record`` (128)), ``bank``, ``word``, ``gate`` (8) with ``gate_n``
(8), ``keep`` and ``tag``. The gate is open only for ``gate`` equal to
``RPK_GATE_OPEN`` with ``gate_n`` its complement. A closed gate sends zero
data with the same beats and strobes, or with ``keep`` set, the same beats with
every strobe off. Any pair other than the open and shut codes is a gate
protocol fault and is treated as closed. The response ``wrr_valid`` carries
``wrr_err`` (0 OK, 1 bus error, 2 window, 3 integrity) after the last write
response of the command. ``wr_aw_fire`` pulses with ``wr_aw_tag`` on the first
address handshake of a command.

Job timeline
------------

The descriptor unit records the cycle ``t0`` of the descriptor's read address
handshake. The job controller starts the validator at ``t0 + T_FILL``, or at
the end of the fill if that is later, and never earlier than the end of the
previous job's sequencer. The sequencer starts in the cycle of the validator's
done. The release decision is taken in the cycle of the sequencer's done
(``t_rel``). The completion's write address is first presented at
``t_rel + T_DRAIN``, or after the last write response of the job's result if
that is later.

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
E            128     Public exponent (one word), or the DH exponent x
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
job (two for RSA_PRIVATE_CRT, one for DH_MODEXP). The sequencer moves them
into the operand memory with ``LANE_ENT`` on lane 0, which writes m words
popped from the entropy buffer to d .. d+m-1 in m + 6 cycles. A word that is
not there is written as zero and nothing is popped. Such a job has already
failed with ENTROPY_STALL, because the lane command comes later than the
stall bound after dispatch.

Key store on the command port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The key store is unit ``RPK_UNIT_KEY`` of the command port. It answers every
command with ``done`` exactly ``RPK_T_KEY(w)`` cycles after the issue, where w
is the number of words the operation moves, whatever the key source, slot or
data. It writes and reads the active bank through its own client port of
``rpk_arith`` (``key_mem_en``, ``key_mem_we``, ``key_mem_addr``,
``key_mem_wdata``, with the shared read data), one word a cycle.

============ ================= =============================================
Operation    Words w           Effect for a slot key
============ ================= =============================================
KEY_PUB      8L + 1            N to word 64 .., e to word 128
KEY_SEC      36L               p, q, d_p, d_q, q_inv, A_M, B_M to their
                               vectors when ``cmd_imm`` is 1, the fixed
                               value 1 in every word position when it is 0
KEY_PAIR     16L               AM_NEW and BM_NEW into the slot's shadow pair
============ ================= =============================================

For an inline key the key store moves nothing and only counts. The job
controller gives it the job's slot, key source and the slot's load generation
recorded at decode. KEY_PUB and KEY_SEC set ``key_err`` with their done when
the slot is not valid, holds another type or class, or has changed generation,
and the job then fails with KEY_SLOT. KEY_SEC locks the slot until the job
ends. The shadow pair is selected by ``pair_commit`` from the job controller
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
RSA_PRIVATE_CRT   KEY_PUB, PROBE(m) N, CMP(m) c < N, PROBE(1) e, KEY_SEC,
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

Fault monitor
~~~~~~~~~~~~~

Every unit reports its faults as one-cycle flags, grouped by cause
(``RPK_CAUSE_*``). The fault monitor latches the first cause, raises
``alarm``, and holds ``zeroize`` high until every store reports itself clear.
The job controller closes the release gate of every job in flight, posts
FAULT for each and stops dispatch until reset.
