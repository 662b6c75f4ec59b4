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
cmd_n           11     Address of the modulus for lane operations
cmd_d           11     Destination address
cmd_sel         5      Multiplier load targets (``RPK_SEL_*``), or the
                       multiplier index for ``CONST_R2`` (bit 0)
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
CONST_W             64                             word d = -a^-1 mod 2^64
CONST_RMODN         8m + 16                        d = 2^(64m) mod N(a)
CONST_R2            see ``RPK_T_R2``               the chosen multiplier's
                                                   four X and Y stores hold
                                                   R^2 mod N
=================== ============================== ===========================

``R`` is ``2^(64m)``. Multiplier inputs below R give a result below N when
both inputs are below N, and a defined result below R otherwise, in the same
number of cycles. ``CONST_R2`` runs ``CONST_RMODN`` into the scratch vector at
d, m doublings of it on lane 0, one ``MM_LOAD`` of it into XA, YA, XB and YB of
the multiplier named by ``cmd_sel[0]``, and six ``MM_MUL`` squarings, each
issued in the cycle after the previous one's done. The multiplier must already
hold N and W.

Operand memory
--------------

``rpk_opmem`` has two banks of 2048 words of 72 bits. The job controller names
the active bank, which serves the arithmetic port. The DMA port names its bank
on every access. A bank is never addressed by both ports in one cycle, and an
assertion checks this. Read data returns ``RPK_RD_LAT`` (two) cycles after the
address. The arithmetic port returns corrected data. The DMA port returns the
corrected 72-bit codeword, which the DMA checks again in its last register
before the AXI write data. A corrected single-bit error pulses
``sec_corrected``, and a double-bit error pulses ``ded_fault``. A scrub request
writes zeros over the 2048 words of one bank in 2048 cycles.

Zeroization starts at reset and at a rising ``zeroize``, and does both banks at
once. It writes zeros over the 2048 words and then reads one of them back, so
that the macros' output latches, which a write does not clear, also hold
zeros. ``zeroize_busy`` is high for these 2049 cycles, and every port is
refused while it is high. A rising ``zeroize`` during a zeroization starts no
second one. The flop variant of ``rpk_ram_sp`` clears its read register on its
own ``zeroize`` input. The macro variant ignores that input, and its owner
clears the latch with the read described above.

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
record in ``record`` (128)) with ``kind_n`` (its complement), ``bank``,
``word``, ``gate`` (8) with ``gate_n`` (8), ``keep`` and ``tag``. The gate is
open only for ``gate`` equal to ``RPK_GATE_OPEN`` with ``gate_n`` its
complement. A closed gate sends zero data with the same beats and strobes, or
with ``keep`` set, the same beats with every strobe off. Any gate pair other
than the open and shut codes is a gate protocol fault and is treated as
closed. A kind pair that is not complementary is a gate protocol fault too,
and the command is written as a field behind a closed gate. Each such command
pulses ``fault_gate`` once. The response ``wrr_valid`` carries
``wrr_err`` (0 OK, 1 bus error, 2 window, 3 integrity) after the last write
response of the command. ``wr_aw_fire`` pulses with ``wr_aw_tag`` on the first
address handshake of a command.

Both pairs travel with every beat to the last register before
``m_axi_wdata``, and ``rpk_release_gate`` decides there, so no single upset on
the way opens the gate. The three codewords of a beat also reach that register
with their check bits. Record words are encoded on their way in, so every word
is checked. A non-zero syndrome zeroes the beat and the rest of the command,
which answers ``wrr_err`` 3 (integrity).

The control state of both directions (command, address and reader valid bits,
the reader's slot, the packer phase) is held with its complement, and a
mismatch pulses ``fault_state``.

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
same fixed values with masked selects, in the cycles in which a passing job
runs the same commands, so that no secret value enters a multiplier. Its
``err`` carries the public code, and ``poison`` is set when a secret check
fails, which ends the job with CHECK_FAILED. The exponentiation sequencer
issues KEY_PAIR after the refreshed pair is in AM_NEW and BM_NEW.

Fault monitor
~~~~~~~~~~~~~

Every unit reports its faults as one-cycle flags, grouped by cause
(``RPK_CAUSE_*``). ``rpk_fault_mon`` takes the OR of each cause's flags.

============= ===== ===== ====================================================
Signal        Width Dir   Meaning
============= ===== ===== ====================================================
fault_state   1     in    State register and complement disagree
fault_counter 1     in    Duplicated counters disagree
fault_swap    1     in    Swap mask rails disagree
fault_ecc     1     in    Uncorrectable SECDED error
fault_gate    1     in    Gate or kind pair not valid
fault_parity  1     in    Parity error
fault_cmd     1     in    Command to a busy unit
alarm         1     out   High from the cycle after the first flag until reset
alarm_cause   8     out   First cause, lowest code of that cycle, 0 without
                          an alarm
zeroize       1     out   Zeroize request to every store
zeroize_busy  1     in    OR of the stores' busy outputs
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
Entropy buffer  none             One cycle
=============== ================ ============================================
