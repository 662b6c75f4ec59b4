Richmond-PKA interface specification
====================================

Richmond-PKA is a public-key engine with one clock and one synchronous
active-low reset. Software places 64-byte job descriptors in up to four rings
in system memory and rings a doorbell. The engine fetches each descriptor and
its operands over a 128-bit AXI4 master, runs the job on its arithmetic
complex, writes the result and a completion record over the same master, and
raises the ring's interrupt. Registers are reached over a 32-bit AXI4-Lite
slave. Random numbers arrive on a 64-bit stream from the system DRBG, and keys
for the eight key slots arrive on a write-only key port from the root of
trust.

This document fixes everything visible at the ports and registers. The
constants it names are defined in ``rtl/rpk_defs.vh`` and, for software, in
``sw/rpk_regs.h``. The section "Implementation status" at the end lists what
the present RTL does not yet do.

Ports
-----

==================== ===== ====== ===========================================
Port                 Width Dir    Description
==================== ===== ====== ===========================================
clk                  1     in     Clock, rising edge
rst_n                1     in     Synchronous reset, active low, and ARESETn
                                  of both AXI interfaces
s_axil_awaddr        16    in     Register write address
s_axil_awprot        3     in     Ignored
s_axil_awvalid       1     in
s_axil_awready       1     out
s_axil_wdata         32    in
s_axil_wstrb         4     in
s_axil_wvalid        1     in
s_axil_wready        1     out
s_axil_bresp         2     out    OKAY (0) or SLVERR (2)
s_axil_bvalid        1     out
s_axil_bready        1     in
s_axil_araddr        16    in
s_axil_arprot        3     in     Ignored
s_axil_arvalid       1     in
s_axil_arready       1     out
s_axil_rdata         32    out
s_axil_rresp         2     out    OKAY (0) or SLVERR (2)
s_axil_rvalid        1     out
s_axil_rready        1     in
m_axi_awid           1     out    Always 0
m_axi_awaddr         48    out
m_axi_awlen          8     out    0 to 15
m_axi_awsize         3     out    Always 4 (16 bytes)
m_axi_awburst        2     out    Always INCR (1)
m_axi_awcache        4     out    Always 0
m_axi_awprot         3     out    Always 0
m_axi_awvalid        1     out
m_axi_awready        1     in
m_axi_wdata          128   out
m_axi_wstrb          16    out
m_axi_wlast          1     out
m_axi_wvalid         1     out
m_axi_wready         1     in
m_axi_bid            1     in
m_axi_bresp          2     in
m_axi_bvalid         1     in
m_axi_bready         1     out
m_axi_arid           1     out    Always 0
m_axi_araddr         48    out
m_axi_arlen          8     out    0 to 15
m_axi_arsize         3     out    Always 4
m_axi_arburst        2     out    Always INCR
m_axi_arcache        4     out    Always 0
m_axi_arprot         3     out    Always 0
m_axi_arvalid        1     out
m_axi_arready        1     in
m_axi_rid            1     in
m_axi_rdata          128   in
m_axi_rresp          2     in
m_axi_rlast          1     in
m_axi_rvalid         1     in
m_axi_rready         1     out
s_entropy_valid      1     in     DRBG word valid
s_entropy_ready      1     out
s_entropy_data       64    in
s_key_valid          1     in     Key word valid
s_key_ready          1     out
s_key_slot           3     in     Slot being loaded
s_key_data           64    in
s_key_last           1     in     Final word of the load
irq                  4     out    Level interrupt per ring
alarm                1     out    Fatal alarm, sticky until reset
alarm_cause          8     out    First fault cause, valid while alarm is high
==================== ===== ====== ===========================================

AXI4 master
~~~~~~~~~~~

Every burst is INCR with 16-byte beats, at most 16 beats long, and never
crosses a 4 KiB boundary. Every address is 16-byte aligned. At most eight read
bursts and eight write bursts are outstanding. The master uses one ID, so
responses return in order. The address of a write burst is presented no later
than its first data beat. ``m_axi_bready`` is held high outside reset, and
``m_axi_rready`` can be deasserted while the engine's read buffer is full. A
write beat with a partial field carries byte strobes for the field's bytes
only. A read or write response other than OKAY (SLVERR or DECERR) fails the
job that issued it.

Every access lies inside the window of the ring whose job issues it (see
"Windows"), and no access is issued that is not. Before an access the engine
checks the whole byte range of the burst.

AXI4-Lite slave
~~~~~~~~~~~~~~~

The slave handles one read and one write at a time. It accepts the write
address and write data in either order and answers once it has both. Every
register is 32 bits wide and the low two address bits are ignored. A write
with any strobe clear, a write to a read-only or unmapped address, a read of
an unmapped address and a write refused by the rules below all answer SLVERR
and change nothing. Reads have no side effects. A write takes effect in the
cycle of its response, so a register read or a port that follows it sees the
new value from the next cycle on.

Entropy and key ports
~~~~~~~~~~~~~~~~~~~~~

``s_entropy`` and ``s_key`` are valid/ready streams. A word transfers in a
cycle in which valid and ready are both high. The entropy port buffers 32
words and holds ready low while the buffer is full. Two equal consecutive
words flush the buffer and fail the job waiting for words, if any, with
ENTROPY_FAIL, and the comparison restarts with the next word. A job that needs
words and does not have them all within 2,048 cycles of its start fails with
ENTROPY_STALL, and the words buffered at that moment are discarded. When a
job ends with its reservation still open, the whole buffer is discarded as
well, so no word is ever offered to two jobs. RSA_PUBLIC takes no words. The key port is
specified under "Key slots".

Register map
------------

The control page occupies offsets 0x000 to 0x0FF. Ring r (0 to 3) has its
page at 0x100 + 0x100 r. Unlisted offsets are unmapped.

Control page
~~~~~~~~~~~~

========== =================== ====== ============ ===========================
Offset     Name                Access Reset        Description
========== =================== ====== ============ ===========================
0x000      ID                  RO     0x52504B41   Identification
0x004      VERSION             RO     0x00010000   Major 1, minor 0
0x008      CTRL                W      0            Bit 0 ENGINE_ABORT: writing
                                                   1 starts an engine abort
0x00C      STATUS              RO     0x00000008   See below
0x010      SLOT_ZEROIZE        W      0            See below
0x014      ALARM               RO     0            See below
0x040+4s   SLOT_STATUS[s]      RO     0            Slot s, see "Key slots"
0x080+4c   ERRCNT[c]           RW     0            Jobs completed with code
                                                   c (0 to 0x17), saturating
                                                   at 2^32-1; any write clears
========== =================== ====== ============ ===========================

Reads of write-only registers (CTRL, SLOT_ZEROIZE, and DOORBELL of the ring
pages) return 0 with OKAY.

===== ========= ==============================================================
Bit   STATUS    Meaning
===== ========= ==============================================================
0     ZEROIZED  Post-reset zeroization of both the operand memory and the key
                store is complete
1     ALARM     The alarm is raised
2     ABORTING  An engine abort is in progress
3     DMA_IDLE  No AXI transaction is outstanding and none is queued
15:8  CAUSE     First fault cause while ALARM is set, otherwise 0
===== ========= ==============================================================

======= ============= ========================================================
Bit     SLOT_ZEROIZE  Meaning of a 1 written
======= ============= ========================================================
7:0     SLOT          Zeroize slot s for each bit s
8       ALL           Zeroize every slot
======= ============= ========================================================

===== ========= ==============================================================
Bit   ALARM     Meaning
===== ========= ==============================================================
0     ON        The alarm is raised (the ``alarm`` port)
15:8  CAUSE     First fault cause (``alarm_cause``) while ON is set,
                otherwise 0
===== ========= ==============================================================

The causes are listed under "Reset, zeroization and interrupts". Every
configuration register of the ring pages (BASE, SIZE, the window, WEIGHT,
IRQ_ENABLE and the ENABLE and ABORT bits of CTRL) and the engine abort state
carry a parity bit that is checked in every cycle. A mismatch raises the
alarm with cause PARITY (0x06). A mismatch of the engine abort state also
stops the AXI4 master at once, as an engine abort does, until the alarm
takes over. An upset that clears the abort while it runs therefore lets no
write burst issue and no write beat carry data or strobes before the
alarm's zeroization, and the jobs in flight then follow the rules of the
alarm.

Ring page
~~~~~~~~~

======= ============== ====== ====== =========================================
Offset  Name           Access Reset  Description
======= ============== ====== ====== =========================================
0x00    BASE_LO        RW(d)  0      Ring base address bits 31:6, bits 5:0
                                     read 0
0x04    BASE_HI        RW(d)  0      Ring base bits 47:32 in bits 15:0
0x08    SIZE           RW(d)  1      log2 of the entry count, 1 to 10
0x0C    DOORBELL       W      .      Writing n adds n descriptors
0x10    HEAD           RO     0      Descriptors submitted, modulo 2^16
0x14    TAIL           RO     0      Descriptors completed, modulo 2^16
0x18    WIN_BASE_LO    RW(d)  0      Window base bits 31:12, bits 11:0 read 0
0x1C    WIN_BASE_HI    RW(d)  0      Window base bits 47:32
0x20    WIN_LIMIT_LO   RW(d)  0      Window limit bits 31:12 (exclusive)
0x24    WIN_LIMIT_HI   RW(d)  0      Window limit bits 47:32
0x28    WEIGHT         RW(d)  1      Round-robin weight, 1 to 16
0x2C    CTRL           RW     0      Bit 0 ENABLE, bit 1 ABORT
0x30    STATUS         RO     0      Bit 0 enabled, bit 1 busy, bit 2
                                     aborting, bits 31:16 pending count
0x34    IRQ_STATUS     W1C    0      Bit 0 DONE, bit 1 ERROR
0x38    IRQ_ENABLE     RW     0      Bit 0 DONE, bit 1 ERROR
======= ============== ====== ====== =========================================

RW(d) registers can be written only while the ring is disabled and not
aborting. A write while the ring is enabled answers SLVERR. A write of SIZE
outside 1 to 10, of WEIGHT outside 1 to 16, or of SIZE while descriptors are
pending answers SLVERR. Reserved bits read 0 and ignore writes.

Writing CTRL with ENABLE set enables the ring, unless one of these holds, in
which case the write answers SLVERR and the ring stays disabled:
ZEROIZED is clear, an engine or ring abort is in progress, or the descriptor
area (BASE to BASE + 64 * 2^SIZE) does not lie inside the ring's window.
Writing ENABLE clear disables the ring. A disabled ring fetches no further
descriptors. Jobs already fetched complete normally.

Writing CTRL with ABORT set starts a ring abort (see "Ordering and
contention"). ABORT reads 1 until the abort is complete. ENABLE and ABORT set
together answer SLVERR.

A DOORBELL write of n makes HEAD advance by n, where n is the whole 32-bit
value written. If the pending count (HEAD -
TAIL modulo 2^16) would exceed the entry count, the write answers SLVERR and
HEAD keeps its value. A doorbell is accepted whether the ring is enabled or
not.

STATUS bit 1 (busy) is set while a job of the ring is fetched, prefetched or
executing. The pending count is HEAD - TAIL.

Rings and scheduling
--------------------

Descriptor k of ring r (k counting from 0 since reset) lies at BASE + 64 (k
mod 2^SIZE). Descriptor k may be fetched once HEAD has passed k and the ring
is enabled. TAIL counts completion records written, so descriptor k is
complete when TAIL has passed k. TAIL, IRQ_STATUS and ERRCNT take a record
into account four cycles after its write response. The software tag and the sequence number
k mod 2^16 are returned in the completion record.

At most two jobs are in flight: the executing job and one prefetched job. The
scheduler chooses the ring of the next descriptor fetch by weighted
round-robin. A ring is eligible while it is enabled, has descriptors that HEAD
has passed and that it has not fetched, and no abort of it is in progress. The
scheduler keeps granting the current ring while it is eligible and has been
granted fewer than WEIGHT consecutive fetches, and otherwise moves to the next
eligible ring in increasing ring order, wrapping from 3 to 0, and counts
again from one. After reset the current ring is ring 0. Under saturation of
every ring, ring r receives WEIGHT_r / sum(WEIGHT) of the fetches. The ring
is chosen in the first cycle in which the previous descriptor has been read
and decoded, fewer than two jobs are in flight, no ring abort has descriptors
left to record as ABORTED, and some ring is eligible; its descriptor read may
issue later. A descriptor recorded ABORTED by a ring abort holds a job place
until its record is answered.

Windows
~~~~~~~

A ring's window is the byte range [WIN_BASE, WIN_LIMIT), both 4 KiB aligned.
A window with WIN_LIMIT <= WIN_BASE contains nothing. Every access made for a
job of ring r lies inside ring r's window. Windows of different rings may
overlap, and the engine does not order two rings' accesses to a shared
address beyond the completion order below. Each access is checked against the
window as it stands when it is issued. One outside it is not issued and fails
its job as an error response would (DESC_BUS, READ_BUS, WRITE_BUS or
CPL_BUS).

Descriptor
----------

A descriptor is 64 bytes at a 64-byte aligned address, read as four beats.
Multi-byte fields are little-endian.

====== ======== ===========================================================
Bytes  Field    Description
====== ======== ===========================================================
0      OPCODE   Operation, see "Opcodes"
1      CLASS    RSA or DH length class L (1 to 8), or curve (1 to 4)
2      FLAGS    Bit 0 KEY_INLINE (key from KEYPTR, else from slot SLOT,
                and always set for DH_MODEXP), bit 1 IRQ (raise DONE when
                the job completes). Bits 7:2 must be 0
3      SLOT     Key slot number 0 to 7
4-7    TAG      Software tag, returned in the completion record
8-15   KEYPTR   Inline key block address
16-23  SRC0     First source operand address
24-31  SRC1     Second source operand address
32-39  SRC2     Third source operand address
40-47  DST      Destination address
48-63  CPL      Completion area, written by the engine
====== ======== ===========================================================

Every pointer that the opcode uses must be 16-byte aligned, below 2^48, and
the whole field it addresses must lie inside the ring's window. For KEYPTR the
field is the whole inline key block, pair area included. Pointers that the
opcode does not use are ignored. The descriptor's own completion area is
inside the window because the descriptor area is.

Completion record
~~~~~~~~~~~~~~~~~

The engine writes the 16-byte completion area with one beat.

====== ======== ======================================================
Bytes  Field    Description
====== ======== ======================================================
0      DONE     Bit 0 set, bits 7:1 zero
1      ERROR    Error code, 0 for success
2-3    SEQ      Sequence number k mod 2^16 of the descriptor in its ring
4-7    TAG      TAG of the descriptor
8-15   .        Zero
====== ======== ======================================================

Opcodes and operands
--------------------

======= ================ ==================== ====================================
Code    Opcode           Class                Operands
======= ================ ==================== ====================================
0x01    RSA_PUBLIC       L = 1 to 8           SRC0 message, SRC1 public key, DST
0x02    RSA_PRIVATE_CRT  L = 1 to 8           SRC0 message, key, DST
0x03    DH_MODEXP        L = 1 to 8           SRC0 base, inline key, DST
0x10    ECDSA_SIGN       curve 1 to 3         SRC0 digest, key, DST (r, s)
0x11    ECDSA_VERIFY     curve 1 to 3         SRC0 digest, SRC1 Q, SRC2 (r, s)
0x12    ECDH             curve 1 to 3         SRC0 peer point, key, DST x
0x13    X25519           curve 4              SRC0 u, key, DST u
======= ================ ==================== ====================================

Every other opcode value is BAD_OPCODE. Curves are 1 P-256, 2 P-384, 3 P-521
and 4 Curve25519, with field lengths of 32, 48, 66 and 32 bytes.

An RSA or DH modulus of class L has 512L bits. It is accepted when its bit
length is 512L or 512L - 1, so a 2,047-bit modulus runs in class 4. Numbers
are unsigned.

Field format
~~~~~~~~~~~~

An operand field of n bytes starts at a 16-byte aligned address and occupies
ceil(n/16) beats. Its n bytes come first, and the rest of the last beat is
padding that reads are free to fetch and that writes leave untouched (their
strobes are clear). Fields are big-endian (the first byte is the most
significant), except the X25519 scalar and u-coordinate, which are
little-endian as RFC 7748 defines them. A point is two fields, x then y, each
starting on a 16-byte boundary.

RSA_PUBLIC
~~~~~~~~~~

=========== ========== =========================================================
Pointer     Bytes      Contents
=========== ========== =========================================================
SRC0        64L        Message m
SRC1        64L + 16   Modulus N (64L bytes), then e (16 bytes)
DST         64L        m^e mod N
=========== ========== =========================================================

The job is rejected with BAD_MODULUS when N is even or its bit length is not
512L or 512L - 1, with BAD_OPERAND when m >= N, and with BAD_EXPONENT when e
is even, below 3, or 2^17 or above. Where several hold, the first code in
this order is reported. KEYPTR, SLOT, SRC2 and the KEY_INLINE flag are not
used.

Private operations
~~~~~~~~~~~~~~~~~~

The key of RSA_PRIVATE_CRT, ECDSA_SIGN, ECDH and X25519 comes from the slot
named by SLOT, or from an inline key block at KEYPTR when KEY_INLINE is set.
DH_MODEXP keys are always inline. The inline key blocks are:

=============== ============================================================
Opcode          Inline key block, fields in order, each from a 16-byte
                boundary
=============== ============================================================
RSA_PRIVATE_CRT p, q, d_p, d_q, q_inv (32L bytes each), N (64L), e (16),
                A_M, B_M (64L each)
DH_MODEXP       P (64L), x (64L), r_M, s_M (64L each)
ECDSA_SIGN      d (field length)
ECDH            d (field length)
X25519          k (32 bytes, little-endian)
=============== ============================================================

The RSA_PRIVATE_CRT block is 352L + 16 bytes long and the DH_MODEXP block
256L bytes. SRC0 holds the message c or the DH base (64L bytes) and DST
receives c^d mod N or base^x mod P (64L bytes).

The public exponent of an RSA_PRIVATE_CRT key follows the rule of RSA_PUBLIC,
which also keeps it below N. The job fails with BAD_EXPONENT when e is even,
below 3, or 2^17 or above, judged on all 16 bytes of an inline e and on the one
word of a slot's e.

A DH_MODEXP job is rejected with BAD_OPERAND when the base is below 2 or above
P - 2. A job whose x is 0 or above P - 2 ends with CHECK_FAILED.

The last two fields of an RSA or DH block are the pair area, at KEYPTR +
224L + 16 for RSA_PRIVATE_CRT and KEYPTR + 128L for DH_MODEXP, 128L bytes
long. A job with a slot key has no pair area in memory, and its refreshed
pair stays in the slot. The RSA blinding
pair is (A, B) = (r^e, r^-1) mod N and the DH pair is (r, r^-x) mod P, both in
the Montgomery domain of the modulus with R = 2^(512L) (A_M = A R mod N). The
pair area is an output of every job that reads it. On success it receives the
refreshed pair (A^2, B^2), or (r^2, r^-2x) for DH, in the Montgomery domain.
The engine writes the pair after the write response of the destination. When
the job fails before its pair goes out, a failed write of the destination
included, the pair area receives the same beats with every strobe clear, so
memory keeps the input pair. The pair area is never written with zeros. The controls that decide
this on each write beat travel as complementary pairs: the keep bit of the
pair from the job controller on, and the flush of an abort or alarm and the
integrity mark of the result from the last register before the write data
to the write response. A pair that is not complementary raises the alarm and
keeps memory, so no single upset of them writes zeros or an unchecked result
over a pair area or a destination. A write error on the pair area itself
comes back after the pair's beats have gone out with their strobes, so
memory holds the refreshed pair except in the failed burst, and the job
posts WRITE_BUS. A pair area whose write is cut short by a fault, an abort or
a write error is therefore left partly old and partly new. Every DH job
checks its pair as r^x' * (r^-x) = 1 for its blinded exponent x' before
release, and every RSA_PRIVATE_CRT job checks its input pair as A B^e = 1
mod N before release. A job whose check fails posts CHECK_FAILED and writes
zeros over its destination, so the next job that reads such a pair area
never gives a wrong result. Every later job on such a pair area ends with
CHECK_FAILED until software writes a new pair, so a job that had an inline
pair area and ended with WRITE_BUS, or was in flight at an engine abort, is
retried only after a new pair is written.
The blinded message or base c' is formed twice, once from the blinding
products of each multiplier, and the two are compared word by word before
the ladder starts. A difference is a fault of cause COUNTER.
A DH job also fails with CHECK_FAILED when the two registers of its ladder
do not end with R1 = R0 b', where b' = g r' mod P is the base blinded with
the refreshed r', or when the result unblinded on one multiplier differs
from the one unblinded on the other.

ECDH and X25519
~~~~~~~~~~~~~~~

=========== ========== =========================================================
Pointer     Bytes      Contents
=========== ========== =========================================================
SRC0        2F         ECDH: peer point Q, x then y, each from a 16-byte
                       boundary (F bytes each)
SRC0        32         X25519: u-coordinate, little-endian
DST         F          ECDH: x-coordinate of d Q, big-endian
DST         32         X25519: X25519(k, u), little-endian
=========== ========== =========================================================

F is the curve's field length. ECDH is rejected with BAD_POINT when x or y is
at or above p or Q is not on the curve (the point at infinity has no affine
encoding and is never on it), and with BAD_SCALAR when d is 0 or at or above
n, in this order. The result point is checked to lie on the curve before
release. Its x is then stored, read back and compared with x formed again
on the other multiplier, and x Z must equal X of the ladder's result. A job
whose check fails ends with CHECK_FAILED.

X25519 follows RFC 7748, section 5: the top bit of u is ignored, a u at or
above p is reduced modulo p, and k is clamped. No input is rejected. Low-order
inputs give the all-zero result, which ends the job with CHECK_FAILED (and
zeros at DST, as for every failed job). The final ladder pair and u must
satisfy the x-only differential-addition relation, and a job whose pair does
not ends with CHECK_FAILED.

The scalar is blinded with the job's first entropy word r as d + r n for
ECDH and k + 8 r l l' for X25519, where l and 4 l' are the orders of the
base point and of the twist. The curve table's constant PAD, the least
multiple of n (or of 8 l l') at or above 2^L less 2^L, is added, so that the
ladder's scalar has its top set bit at bit L for every d and r, with L = 320,
512, 640 and 576 bits on P-256, P-384, P-521 and Curve25519. The ladder starts
from the pair (P, 2P) that this bit gives and runs over the L bits below it.
The start point gets a random projective coordinate Z from the next m entropy
words, formed as c is, the first word least significant, so every step works
on randomized values. Every blinded scalar, that of
ECDSA_SIGN's nonce included, is formed twice and the two are compared word by
word before the ladder starts. A difference is a fault of cause COUNTER.

Z is taken as drawn and is not forced to be nonzero. When the m words are 0
modulo p, which happens with probability 2^-255 on P-256, 2^-383 on P-384,
about 2^-521 on P-521 and 3 2^-256 on Curve25519, a valid ECDH or X25519 job
ends with CHECK_FAILED and a valid ECDSA_SIGN job with BAD_NONCE, since its x
and so r come out 0. A retry draws a new Z.

ECDSA
~~~~~

=============== ======= ==========================================================
Pointer         Bytes   Contents
=============== ======= ==========================================================
SIGN SRC0       F       Digest
SIGN DST        2F      r, then s from DST + 16f, big-endian
VERIFY SRC0     F       Digest
VERIFY SRC1     2F      Public key Q, x then y
VERIFY SRC2     2F      r, then s
=============== ======= ==========================================================

ECDSA digests are the leftmost field-length bytes of the hash. The digest
field is taken as an integer e, except that for P-521 e is its leftmost 521
bits (the field shifted right by 7), which is the standard's conversion of a
66-byte digest. A digest at or above the group order n is valid and is
reduced modulo n in both sign and verify, so it is exempt from the range
check.

ECDSA_SIGN is rejected with BAD_SCALAR when d is 0 or at or above n. Its
nonce is k = (c mod (n - 1)) + 1, where c is the integer of m + 1 entropy
words, the first of them least significant, and the signature is r = x(k G) mod n and s = k^-1 (e + r d) mod n.
The job reserves 2m + 2 entropy words: the blinding word of the scalar
multiplication, m words of Z and the m + 1 words of c. Before release k G is
checked to lie on the curve and s k = e + r d mod n is checked with k, d and e
read again from the operand memory, and a job whose check fails ends with
CHECK_FAILED. A signature with r = 0 or s = 0 ends with BAD_NONCE after the
same number of cycles, and a retry draws a new nonce.

ECDSA_VERIFY has no destination, and its completion code is the only output.
It is rejected with BAD_POINT when a coordinate of Q is at or above p or Q is
not on the curve, and with BAD_SIGNATURE when r or s is 0 or at or above n, in
this order. A rejected job runs the full schedule on fixed operands. Otherwise it computes
u1 = e s^-1 and u2 = r s^-1 mod n and R = u1 G + u2 Q on a fixed schedule,
and it ends with OK when R is not the point at infinity and x(R) mod n = r,
and with BAD_SIGNATURE otherwise. It uses no entropy.

Key slots
~~~~~~~~~

The engine holds eight key slots. A slot holds either an RSA CRT key of class
1 to 8 with its public values and its blinding pair, or an ECC scalar with its
curve. Slots are write-only. Their contents reach only the operand memory of a
job that names the slot, never register read data or AXI write data.

A slot is loaded over the key port as a header word followed by the key
fields, least significant word first, with ``s_key_last`` on the final word.

======== ===================================================================
Bits     Header word
======== ===================================================================
7:0      Type: 1 RSA CRT, 2 ECC scalar
15:8     Class 1 to 8 for RSA CRT, curve 1 to 4 for ECC
63:16    Ignored
======== ===================================================================

============ =============================================== ===============
Type         Fields after the header, in order               Words, header
                                                             included
============ =============================================== ===============
RSA CRT, L   p, q, d_p, d_q, q_inv (4L words each), N (8L),   44L + 2
             e (1 word), A_M, B_M (8L words each)
ECC, curve c d (ceil(field bits / 64) words), for curve 4    5, 7, 10 and 5
             k as the little-endian integer of RFC 7748,     for curves 1
             unclamped                                       to 4
============ =============================================== ===============

The header starts the load. The slot becomes invalid with LOADING set, its
load generation advances, and its previous contents are erased before the
first key field is accepted, which holds ``s_key_ready`` low for at least 512
cycles. The slot becomes valid in the cycle after its last word is accepted,
with the blinding pair of the load. A load with an unknown type, with a
class or curve outside the range of its type, or with the wrong word count
leaves the slot empty with ERROR set, and the words it wrote are erased.

===== ============ ============================================================
Bit   SLOT_STATUS  Meaning
===== ============ ============================================================
0     VALID        The slot holds a key
1     ERROR        The last load failed. Cleared by the next load or a zeroize
2     LOADING      A load of this slot is in progress
3     LOCKED       A job's secret-field command has completed and the job
                   has not yet ended
7:4   TYPE         Type of the key, or of the load in progress
15:8  CLASS        Class or curve of the key, or of the load in progress
31:16 GEN          Load generation, 0 after reset, advanced by each load
                   header and each zeroize request of the slot, modulo 2^16
===== ============ ============================================================

TYPE and CLASS read 0 when the slot holds no key and no load is in progress.

When a job is decoded, the slot's generation is recorded. Its key copy fails
the job with KEY_SLOT when the slot is not valid, holds another type or
class, or has a different generation. Only the public fields (N and e, or the
curve) are copied before the validator's public checks, and the secret fields
are read from the slot only when those checks passed.

A slot is locked from its job's secret-field command until that job ends,
pass or fail. After a failed public check that command writes fixed values in
place of the secret fields without reading the slot. A load whose header names a locked slot holds
``s_key_ready`` low until the lock ends. While a load header waits on the
port, a copy of the secret fields of that slot fails with KEY_SLOT rather
than lock it, so the load goes ahead of the next job and waits for the lock of
at most one job.

The refreshed blinding pair of a job that passed is written back to the slot
atomically. It is written to a shadow area during the job and selected when
the job passes, before the job ends and before any later job can copy the
slot. It is dropped when the job fails, when the slot's generation changed
after the copy, or when a zeroize of the slot interrupts the write-back.

Key port
~~~~~~~~

A word transfers in a cycle in which ``s_key_valid`` and ``s_key_ready`` are
both high. Once the source raises ``s_key_valid`` it holds it, with
``s_key_slot``, ``s_key_data`` and ``s_key_last``, until the word is accepted.
``s_key_ready`` is low:

* during reset and until STATUS.ZEROIZED is set,
* while a zeroization or the erase of a load is in progress,
* for a header that names a locked slot, until the lock ends,
* for the words after the header, while a key command of a job is in
  progress (at most 294 cycles each),
* while an engine abort is in progress, until the cycle after
  STATUS.ABORTING clears.

Zeroization
~~~~~~~~~~~

A slot is zeroized by SLOT_ZEROIZE, by an engine abort, by the alarm and
after reset. From the cycle after the request the slot is invalid, ERROR,
TYPE and CLASS read 0 and the generation has advanced. Its storage, including
the shadow pair, is overwritten with zeros however many other requests
arrive, within 2,100 cycles of the request (``RPK_ZEROIZE_BOUND``) when it
comes from an engine abort, the alarm or reset, and within 2,612 cycles
(``RPK_SLOT_ZEROIZE_BOUND``) when it comes from SLOT_ZEROIZE. A load of the
slot that is in progress is discarded and ends with ERROR set. The key port
holds ``s_key_ready`` low until every zeroization is complete.

A request for every slot that arrives while a slot is being swept (ZEROIZE
ALL, an engine abort, the alarm, or the alarm's zeroization started again)
sweeps every word once more after that request. The sweep goes on to the end
of the slot and through the other slots, and then sweeps the words it had
passed, so the earlier request keeps its bound and the new one is held to its
own, counted from its arrival. Each zeroization ends with a read of a zeroed
word, so the SRAM read registers hold zeros when it is complete.

The slots are stored in two groups (0 to 3 and 4 to 7), each swept one word
a cycle. The sweep of a group gives way to the key copies and pair
write-backs of the group's slots that are not being zeroized. It gives way in
at most 512 cycles (``RPK_KS_YIELD``), counted from the first request until no
zeroization of the group is pending, and cycles in which it sweeps do not
count. Within that allowance such a copy or write-back is
unaffected by the zeroization. Beyond it, until the group's zeroizations end,
a key copy of any slot of the group fails with KEY_SLOT, and so does a job
whose pair write-back into a slot of the group that is not being zeroized
cannot be taken. Such a job runs its full schedule, writes zeros over its
destination and posts KEY_SLOT, and its slot keeps the pair it had, so a
released result always leaves its slot with the refreshed pair. One
RSA_PRIVATE_CRT job of class 8 copies and writes back 481 words, and a job's
key copy follows the end of the job before it, so the allowance is reached
only when SLOT_ZEROIZE requests of the group follow each other without a
pause over several jobs.

Error codes
-----------

====== ================= ======== =========== ==================================
Code   Name              Early    Retry       Cause
====== ================= ======== =========== ==================================
0x00   OK                .        .           Success
0x01   BAD_OPCODE        yes      no          Opcode not defined
0x02   BAD_CLASS         yes      no          Class or curve not valid for opcode
0x03   BAD_FLAGS         yes      no          Reserved flag bit set, SLOT > 7
                                              for a slot key, or KEY_INLINE
                                              clear for DH_MODEXP
0x04   BAD_POINTER       yes      no          Pointer misaligned, above 2^48 or
                                              field outside the window
0x05   DESC_BUS          yes      yes         SLVERR or DECERR on descriptor fetch
0x06   READ_BUS          no       yes         SLVERR or DECERR on an operand read
0x07   WRITE_BUS         no       yes, with a SLVERR or DECERR on a result write
                                  new inline
                                  pair
0x08   BAD_MODULUS       no       no          Modulus even or of wrong length
0x09   BAD_OPERAND       no       no          Operand at or above its modulus
0x0A   BAD_EXPONENT      no       no          Public exponent out of range
0x0B   BAD_POINT         no       no          Point off curve or at infinity
0x0C   BAD_SCALAR        no       no          Scalar outside 1 to n-1
0x0D   BAD_SIGNATURE     no       no          Signature did not verify
0x0E   KEY_SLOT          no       yes         Slot empty, wrong type or reloaded
0x0F   CHECK_FAILED      no       no          Result check or key range failed
0x10   ENTROPY_STALL     no       yes         DRBG words late past the bound
0x11   ENTROPY_FAIL      no       yes         Two equal consecutive DRBG words
0x12   ABORTED           .        yes         Ring abort
0x13   FAULT             .        no          Fault reported, alarm raised
0x14   INTEGRITY         no       yes         Result word failed its SECDED or
                                              place check on the way to the bus
0x15   UNSUPPORTED       yes      no          Opcode defined but not implemented
0x16   CPL_BUS           .        yes         SLVERR or DECERR on the completion
                                              write (counted, record lost)
0x17   BAD_NONCE         no       yes         ECDSA_SIGN gave r = 0 or s = 0
====== ================= ======== =========== ==================================

Early errors are found by the descriptor decoder and end the job before any
operand is read. Every other failed job runs its full schedule with the
release gate closed, writes zeros over its whole destination with the same
beats as a result, leaves its pair area unchanged, and posts its code. When a
job meets several causes, the code reported is the first in this order:
FAULT, ABORTED, DESC_BUS, the decode errors in the order of the table,
READ_BUS, KEY_SLOT, the validator's code, ENTROPY_STALL, ENTROPY_FAIL,
BAD_NONCE, CHECK_FAILED, INTEGRITY, WRITE_BUS. KEY_SLOT ranks before the validator's
code because a slot that could not be copied leaves fixed values in the
layout, which the validator then rejects as well. A CPL_BUS failure is counted in
ERRCNT[0x16] and sets the ring's ERROR interrupt bit in place of the lost
record, and TAIL advances past the descriptor as for any other completion.
A completion record that the AXI4 master has taken but not yet seen answered
when the alarm rises is flushed like every other write after the alarm. Its
beat, if it had not been presented, goes out with every strobe clear, and its
job is counted as CPL_BUS and posts no FAULT record. A record whose beat was
already presented or taken is written and counts under its own code.
A DESC_BUS record carries TAG 0 and sets only the ERROR interrupt bit,
because no field of a descriptor that was not read whole is trusted.
A job that never started because its ring was aborted writes nothing to its
destination.

Every word of the operand memory carries the fold of its place, its bank and
word address, in its check bits. The last register before the write data
expects for each word of a result beat the place that follows from the job's
bank, the output vector of the opcode and class and its own count of the
command's beats. A word from another place, because a beat was repeated,
skipped or read from a wrong address or bank, fails the check as a changed
word does. Its beat and the rest of the command carry zeros, the job ends
with INTEGRITY, and its destination is rewritten with zeros. Each field of
the pair area is written by a command of its own, and there the failing beat
and the rest of its command go out with every strobe clear, so memory keeps
the input words of those beats. A word that the
arithmetic, a key copy or an ECC load reads from a place other than the one
it addressed is an uncorrectable error and raises the ECC fault.

Job timing
----------

The span of a job is the number of cycles from the cycle of its descriptor's
read address handshake (``t0``) to the first cycle in which the write address
of its completion record is valid. With one job in flight, read and write
latencies of at most 32 cycles from address handshake to first data or
response, memory that holds ready high, and a DRBG that is always valid, the
span depends only on the opcode and class. It does not depend on operand or
key values, on whether the job succeeds, or on which non-early error it
meets. A job that ends with an early error has the span ``T_DECFAIL`` = 128.

The span of a job that passes decode is::

    span = T_FILL + T_VAL + T_SEQ + T_DRAIN
    T_FILL  = 160 + 2 * (read beats, descriptor included)
    T_DRAIN = 96 + 2 * (write beats of the destination and pair area)

The read and write beats of each opcode, descriptor excluded, are:

=============== ================== ===================== ==================
Opcode          Read beats         Write beats           Fill commands
=============== ================== ===================== ==================
RSA_PUBLIC      8L + 1             4L                    3
RSA_PRIVATE_CRT 26L + 1            12L                   10 inline, 1 slot
DH_MODEXP       20L                12L                   5
ECDSA_SIGN      2f                 2f                    2 inline, 1 slot
ECDSA_VERIFY    5f                 0                     5
ECDH            3f                 f                     3 inline, 2 slot
X25519          4                  2                     2 inline, 1 slot
=============== ================== ===================== ==================

where f is the number of beats of one field of the curve: 2, 3, 5 and 2 for
curves 1 to 4. For RSA_PUBLIC, RSA_PRIVATE_CRT and DH_MODEXP, T_FILL is
170 + 16L, 170 + 52L and 168 + 40L, and T_DRAIN is 96 + 8L, 96 + 24L and
96 + 24L. For the ECC opcodes they are:

=============== ========== ========== ========== ==========
T_FILL, T_DRAIN P-256      P-384      P-521      Curve25519
=============== ========== ========== ========== ==========
ECDSA_SIGN      176, 104   180, 108   188, 116   .
ECDSA_VERIFY    188, 96    198, 96    218, 96    .
ECDH            180, 100   186, 102   198, 106   .
X25519          .          .          .          176, 100
=============== ========== ========== ========== ==========

A job with a slot key reads only SRC0, and the key store fills the key. Its
validator still starts at t0 + T_FILL and its record still waits until its
release plus T_DRAIN, so its span equals that of an inline-key job of the
same opcode and class.

The fill reads each field with one command, and a point or a signature takes
two, x (or r) at the pointer and y (or s) 16f bytes above it. The drain
writes DST and then the pair area, A_M before B_M, and the pair waits for the
write response of DST. ECDSA_SIGN writes r to DST and s to DST + 16f bytes
without waiting between them, and ECDSA_VERIFY writes nothing. The ECC
opcodes have no pair area.

The phases of a job follow each other without gaps. The validator starts at
t0 + T_FILL, the sequencer in the cycle of the validator's done, and the
release decision is taken in the cycle of the sequencer's done. The write
address of the completion record is first valid T_DRAIN cycles after the
release. The record's write address follows the last write response of the
destination and pair area. The sequencer takes the job's entropy words, RPK_ENT_WORDS_CRT (2),
RPK_ENT_WORDS_DH (1), RPK_ENT_WORDS_ECC for ECDH and X25519 (below) or
2m + 2 for ECDSA_SIGN, which are reserved in the cycle the validator starts,
so the stall bound counts from there. ECDSA_VERIFY reserves none.

``T_VAL`` and ``T_SEQ`` are the validator's and the sequencer's schedules. A
schedule of commands with latencies T_1 to T_n takes ``sum(T_k + 1) + 1``
cycles. The command latencies, with ``c(m) = ceil(m/4)`` and
``P(m) = max(2 c(m), 6)``, are:

=================== ========================================================
Command             Latency in cycles
=================== ========================================================
PROBE(m), CONST(m)  m + 6
CMP(m)              2m + 6
SUB(m), SEL(m)      3m + 6
DBL(m)              3m + 6
KEY(w)              w + 6
CONST_W             64
RMODN(m)            67m + 6
LOAD(m)             m + 4
LOADW               5
MUL(m)              m P(m) + 2 c(m) + 14 - P(m)
MUL_OUT(m)          MUL(m) + 2m + 2
R2(m)               m^2 + 4m + 6 + 2 (LOAD(m) + 1) + 7 (MUL(m) + 1)
R2PREP(m)           m^2 + 5m + 6
=================== ========================================================

For RSA_PUBLIC of class L, with m = 8L words, 8L + 5 read beats and 4L write
beats::

    T_VAL = (PROBE(m) + 1) + (CMP(m) + 1) + (PROBE(2) + 1) + 1
    T_SEQ = (CONST_W + 1) + (LOAD(m) + 1) + (LOADW + 1) + (R2(m) + 1)
            + (LOAD(m) + 1) + 18 (MUL(m) + 1) + (MUL_OUT(m) + 1) + 1

The validator reads N, compares m with N and reads e. The sequencer computes
W, loads N and W into multiplier 0, computes R^2 mod N, converts m into the
Montgomery domain with the first ladder swap, runs 17 Montgomery ladder steps
over bits 16 to 0 of e, and converts out while writing the result. The
make target ``rsa-public-cycles`` prints the measured span per class.

For RSA_PRIVATE_CRT and DH_MODEXP of class L, with m = 8L and h = 4L::

    T_VAL(CRT) = (KEY(8L + 1) + 1) + (PROBE(m) + 1) + (CMP(m) + 1)
                 + (PROBE(2) + 1) + (KEY(36L) + 1) + (CONST(m) + 1)
                 + 5 (SEL(h) + 1) + 2 (SEL(m) + 1) + 2 (PROBE(h) + 1)
                 + 2 ((PROBE(h) + 1) + (SUB(h) + 1) + (PROBE(h) + 1))
                 + (PROBE(h) + 1) + (CMP(h) + 1)
                 + 2 ((PROBE(m) + 1) + (CMP(m) + 1)) + 1
    T_VAL(DH)  = (KEY(8L + 1) + 1) + 2 (PROBE(m) + 1) + (SUB(m) + 1)
                 + (PROBE(m) + 1) + (KEY(36L) + 1) + (CONST(m) + 1)
                 + 3 (SEL(m) + 1) + (PROBE(m) + 1) + (SUB(m) + 1)
                 + (PROBE(m) + 1) + 2 ((PROBE(m) + 1) + (CMP(m) + 1)) + 1

The validator checks the public values first, then has the key store copy
the secret ones, or write fixed values in their place when a public check
failed, and checks them. The count is the same whether or not any check fails.

The private schedules also use ``ADD3(m) = 4m + 6`` (MODADD, MODSUB),
``ADD2(m) = 3m + 6`` (SUB), ``ONE(m) = m + 6`` (CONST, ENT),
``WMAC(m) = 3m + 13``, ``KEY(w) = w + 6`` and the sequencer's own delay
``DELAY(m) = 2m + 2``. Two groups recur, in which multiplier 1 runs behind
multiplier 0::

    PAIR(m)  = 1 + 2 (LOAD(m) + 1) + (MUL_OUT(m) + 1)
    AFTER(m) = 1 + (DELAY(m) + 1) + (MUL_OUT(m) + 1)

For RSA_PRIVATE_CRT of class L, with M = 8L, K = 4L and S = 64 (K + 1) + 1
ladder steps::

    T_SEQ = 1 + (PROBE(1) + 1) + 3 (CONST_W + 1) + 2 (LOAD(M) + 1) + 2 (LOADW + 1)
          + 2 (LOAD(M) + 1) + PAIR(M) + 2 (CMP(M) + 1)
          + 3 (ADD3(M) + 1) + 2 (LOAD(M) + 1) + PAIR(M) + 3 (CMP(M) + 1)
          + 5 (LOAD(K) + 1) + 2 (LOADW + 1) + 2 (R2PREP(K) + 1) + 7 (MUL(K) + 1)
          + 2 AFTER(K) + 2 (LOAD(K) + 1)
          + (ONE(2) + 1) + (ONE(K) + 1) + 2 (ADD2(K) + 1) + 4 (WMAC(K) + 1)
          + 2 (CMP(K + 1) + 1) + 12 (LOAD(K) + 1) + AFTER(K) + 2 (ADD3(K) + 1)
          + 2 (PROBE(K + 2) + 1) + 1 + S (MUL(K) + 1) + 1
          + 5 (LOAD(K) + 1) + 3 (MUL_OUT(K) + 1) + (ADD3(K) + 1) + K (WMAC(K) + 1)
          + 10 (LOAD(M) + 1) + 2 (LOADW + 1) + 3 + 18 (MUL(M) + 1) + AFTER(M)
          + 3 (CMP(M) + 1) + 1 + (MUL(M) + 1) + (MUL_OUT(M) + 1) + 1

For DH_MODEXP of class L, with M = 8L and S = 64 (M + 1) + 1::

    T_SEQ = 1 + (CONST_W + 1) + 2 (LOAD(M) + 1) + 2 (LOADW + 1)
          + 2 (LOAD(M) + 1) + PAIR(M) + 2 (CMP(M) + 1)
          + 3 (ADD3(M) + 1) + 2 (LOAD(M) + 1) + PAIR(M) + 3 (CMP(M) + 1)
          + (R2(M) + 1) + (LOAD(M) + 1) + 2 (MUL_OUT(M) + 1)
          + (ONE(1) + 1) + (ONE(M) + 1) + (ADD2(M) + 1) + 2 (WMAC(M) + 1)
          + C(M + 1) + 6 (LOAD(M) + 1) + (MUL_OUT(M) + 1)
          + 2 (PROBE(1) + 1) + 1 + S (MUL(M) + 1) + 1
          + 7 (LOAD(M) + 1) + 2 (MUL(M) + 1) + 4 (MUL_OUT(M) + 1)
          + 3 (CMP(M) + 1) + 1

A lane command reads at most RPK_MAX_M (64) words, so the compare of the two
formations of x', which are M + 1 words long, runs as two commands where
M + 1 exceeds it. ``C(w)`` is CMP(w) + 1 for w up to 64, and
(CMP(64) + 1) + (CMP(w - 64) + 1) above, so only class 8 takes the second
command.

For ECDSA_SIGN, ECDSA_VERIFY, ECDH and X25519 the validator issues no
command, so ``T_VAL`` = 1, and ``T_SEQ`` is the ECC sequencer's schedule,
which is fixed per opcode and curve:

=============== ======== ======== ========= ==========
Opcode          P-256    P-384    P-521     Curve25519
=============== ======== ======== ========= ==========
ECDH            79,334   181,395  327,905   .
X25519          .        .        .         101,796
ECDSA_SIGN      80,953   183,022  329,551   .
ECDSA_VERIFY    159,649  363,609  655,383   .
=============== ======== ======== ========= ==========

The figures were measured by ``make ecc-step``. ECDH and X25519 jobs reserve
``RPK_ENT_WORDS_ECC`` entropy words (1 + m), ECDSA_SIGN jobs 2m + 2 and
ECDSA_VERIFY jobs none.

Both spans hold for valid, rejected, poisoned and check-failed jobs alike. The
unit test ``test-expseq`` measures T_SEQ for classes 1 and 2 and
``test-expseq-long`` for classes 3 to 8, against these formulas.

When jobs are queued, a job's validator starts in the latest of three
cycles: t0 + T_FILL, the cycle after its fill has written its last field to
the operand memory, and the cycle of the previous job's sequencer done (that
job's validator start plus its T_VAL + T_SEQ). Its sequencer, release and
drain then follow as for a single job, so the span grows by the wait. The
fill issues its reads in the order of the operand table, the first read
command in the latest of these cycles: the second cycle after the descriptor
is decoded, the cycle after an operand bank is free, and, when a field it
reads overlaps the destination, the pair area or the completion area of the
job ahead, the third cycle after the last write response of that job's
outputs or completion.
The read address follows its command by two cycles. Each job holds one of
the two operand banks from the start of its fill until the last write
response of its result and pair area, or until it ends unstarted after a
ring abort. A job that writes no result (ECDSA_VERIFY) holds it until its
drain starts, in the cycle after its release decision. The bank is then
cleared. The clear starts three cycles after that response, or two cycles
after the release decision of a job that writes no result. It starts in the
cycle after the other bank's clear ends if that is later. It clears
the words that the job's operand layout can have written, one word a cycle,
and lasts 386 cycles for RSA_PUBLIC and the ECC opcodes (words 0 to 383) and 2,050 cycles for
RSA_PRIVATE_CRT and DH_MODEXP (words 0 to 2047). The bank is free in the
cycle after it ends.

Ordering and contention
-----------------------

=================================== ==========================================
Requests that meet                  Outcome
=================================== ==========================================
Prefetch read overlapping the       The read waits until the executing job's
executing job's destination,        writes to the overlapping range have been
completion area or pair area        acknowledged, so it sees the new data
Completions of one ring             Written in descriptor order, also when a
                                    later job fails early
Completions of different rings      In dispatch order
Two rings with overlapping windows  Each job's accesses stay in its own
                                    window; the order of two rings' accesses
                                    to a shared address is the dispatch order
                                    of their jobs for reads after writes
                                    (above), and otherwise free
Ring abort against a running job    Before the job's release decision, the
                                    job runs to the end of its schedule with
                                    the gate closed and posts ABORTED. After
                                    it, the job completes as it would
                                    without the abort
Ring abort against queued work      Every descriptor between TAIL and HEAD
                                    that has not started, including
                                    descriptors added while the abort runs,
                                    gets an ABORTED record in order, with
                                    TAG 0 when it was never fetched, and
                                    writes nothing to its destination; the
                                    ring is then disabled and ABORT clears.
                                    A descriptor whose read has begun gets
                                    TAG 0 or its own TAG (free). An ABORTED
                                    record with TAG 0 sets only the ERROR
                                    interrupt bit
Engine abort                        Every ring is disabled, queued commands
                                    are dropped, outstanding bursts complete
                                    (write beats with zero data and strobes
                                    clear, except a beat already presented,
                                    which AXI requires to stay stable and
                                    which completes as presented), jobs in
                                    flight post no record and
                                    TAIL does not advance past them, a
                                    record whose beat goes out with its
                                    strobes clear moves neither TAIL, ERRCNT
                                    nor IRQ_STATUS, one whose beat was
                                    presented is counted as written, beats
                                    already acknowledged stay in memory as
                                    written, key slots
                                    are zeroized; ABORTING clears when the
                                    master is idle, the arithmetic has
                                    finished and both operand banks are
                                    cleared. A ring enabled again fetches
                                    from TAIL, so the jobs that were in
                                    flight run again and write their outputs
                                    again. A ring abort in progress ends
                                    with it: ABORT clears, and descriptors
                                    that had no ABORTED record stay pending
Fault while a result drains         The draining job's remaining beats carry
                                    zeros; it and every other job in flight
                                    post FAULT, and its destination is
                                    rewritten with zeros from its first beat
Key load against a queued job       Order free: a load completes before the
                                    job's key copy or the job fails with
                                    KEY_SLOT
Key load against a locked slot      The load waits for the lock to end
Slot zeroize against a running job  The job fails with KEY_SLOT if it has not
                                    copied the key, otherwise completes; its
                                    pair write-back is dropped
Register write against a fetch      A DOORBELL write and a fetch in the same
                                    cycle: the fetch sees the old HEAD
=================================== ==========================================

Reset, zeroization and interrupts
---------------------------------

The instance has one reset domain. ``rst_n`` is sampled on the rising edge of
``clk`` and is also the ARESETn of the AXI4 master and the AXI4-Lite slave, so
the interconnect and every bus partner reset with the instance and no
transaction survives a reset on either side. While ``rst_n`` is low every
valid and ready output is low, ``irq`` is 0, and ``alarm`` and ``alarm_cause``
are 0.

In the first cycle after reset the AXI4-Lite slave accepts accesses. Every
ring is disabled and every slot is empty. The operand memory and key store
are zeroized, which takes at most 2,100 cycles after reset (``RPK_ZEROIZE_BOUND``).
STATUS.ZEROIZED is set when it is done. The entropy port and the key port hold
ready low, and ring enables answer SLVERR, until then.

``irq[r]`` is high while IRQ_STATUS & IRQ_ENABLE of ring r is non-zero. DONE is
set when a completion record is written for a descriptor with the IRQ flag.
ERROR is set when a record with a non-zero code is written, or a completion
write fails.

Every unit checks its own state and reports faults by cause. The alarm
rises in the cycle after the first fault and stays high until reset, and
``alarm_cause`` and ALARM bits 15:8 keep the cause of that first fault. When
faults of several causes arrive in one cycle, the lowest code is reported.
A split of the monitor's own cause register reports STATE from then on.

====== ======== ==========================================================
Code   Cause    Fault
====== ======== ==========================================================
0x01   STATE    A state register, a write mark, the kind of a write command
                or burst, a mark of the read packer,
                a field of the exponentiation sequencer's fetched program
                entry, a job parameter, loop register or mark of a compare in
                flight of either sequencer or a product due count of the ECC
                sequencer differs from its complement or copy, also in the
                fault monitor itself, or a fetched program entry of the
                exponentiation sequencer fails its parity
0x02   COUNTER  Duplicated counters disagree, including the burst and beat
                counters of the AXI4 master, the pointers, counts and
                entries of its queues, the addresses, rings, windows,
                tags, byte counts, first words, banks, byte orders and
                read lengths of its commands and bursts, the records of
                its write commands and bursts, the field state
                of its read packer and write reader and the codes and
                tags of its responses, and the
                command and response counters of the fill and the drain, the exponent
                bits consumed by a ladder differ from a second read of the
                exponent, the two formations of a blinded exponent, scalar,
                message or base differ, or the low word that a Montgomery
                product drops is not zero
0x03   SWAP     The two rails of a swap mask disagree
0x04   ECC      Uncorrectable SECDED error, also of a word that an internal
                read finds at another place than it addressed
0x05   GATE     Release gate code pair, record kind pair, keep pair or
                flush pair of a write beat not valid
0x06   PARITY   Parity error
0x07   CMD      Command to a busy unit, an illegal command, or a
                multiplier's start count, pending operand marks, a
                product's held operation, write-back cycle or write-back
                mark, an entry of a multiplier's move queue, or an arm or
                head pointer of a capture that differ from their
                complements
0x08   SPAN     A validator or sequencer done that comes earlier or later
                than the job's schedule, or never
====== ======== ==========================================================

The span rule counts from the cycle in which a job's validator starts. The
validator's done is due T_VAL cycles later and the sequencer's done T_SEQ
cycles after the validator's done, with T_VAL and T_SEQ of the job's opcode
and class or curve as given under "Job timing". Cause SPAN is raised by a
done before or after its due cycle, by a due cycle that passes without its
done, by a done of the sequencer that does not run the job, by a done while
no job runs, and by a validator start while the previous job's sequencer done
is still due. A validator start in the cycle of that done is the normal case.

A started job runs both schedules in full whatever it meets. A rejected
input, a key-slot error, ENTROPY_STALL, ENTROPY_FAIL, a bus error and a ring
or engine abort change neither due cycle, so none of them ends the expectation
and none can raise SPAN. Only the alarm ends a job before its sequencer's
done, and it ends the expectation with it. No unit waits on the entropy
stream (a word that is late is written as zero and the job fails with
ENTROPY_STALL), so every cycle from the validator's start counts.

On the alarm the engine closes the release gate of every job in flight and
zeroizes these stores: the key store, the operand memory, the multiplier
stores, the field register file, the entropy buffer, the data words of the
DMA pack and beat buffers and the SRAM read registers. Zeroization starts in
the cycle the alarm rises and ends within 2,100 cycles
(``RPK_ZEROIZE_BOUND``). A fault of the fault monitor's own state after the
alarm zeroizes the stores again, every word of them within 2,100 cycles of
the fault, also when the fault comes during the alarm's zeroization. Only
data words hold secrets. The control
fields of the DMA beat buffers (strobes, burst marks, gate, kind and keep
pairs, word addresses, lengths and tags) keep their values, and the
completion records and zero beats that the engine writes after the
zeroization pass through the write beat buffer and may remain there.

The AXI4 master issues no operand burst after the alarm rises. Bursts
already issued complete, reads with their data discarded and writes with zero
data and every strobe clear, except a write beat already presented, which
completes as presented. A job that runs its validator or sequencer when the
alarm rises ends at once, and a job that fills stops issuing reads.

Once the zeroization has ended and the master is idle, each job that holds
an operand bank writes zeros over its whole destination, so a job that was
draining its result rewrites its destination with zeros from its first beat.
The pair area is not written again. A job whose pair had not begun to go out
sends its pair beats after those zeros with every strobe clear, so memory
keeps the input pair, and a pair cut short by the alarm stays partly old and
partly new. Each job in flight then posts FAULT. A
job that held no bank when the alarm rose writes nothing to its destination,
and neither does a job that a ring abort ended before it started.
The drain sees a write response two cycles after the bus, so a job whose last
write response of its result and pair area came three or more cycles before
the alarm rose has given up its bank. Such a job posts FAULT and leaves its
destination and pair area as written, with the checked result and the
refreshed pair. No descriptor is fetched and no job is dispatched until reset,
and STATUS.DMA_IDLE is set once no transaction is outstanding.

Leakage probe
-------------

The leakage test reads these registers of both multipliers each cycle and
sums their Hamming distance over an operation:
``u_arith.u_mm0.op_x_reg``, ``op_y_reg``, ``op_t_reg``, ``acc_sum_reg`` and
``acc_carry_reg``, and the same names under ``u_arith.u_mm1``. The lanes of
a multiplier also read fifteen copies each of ``op_x_reg`` and ``op_t_reg``
(``op_x_quarter1_reg``, ``op_x_high_reg``, ``op_x_quarter3_reg``,
``op_x_lane1_reg`` to ``op_x_lane3_quarter3_reg`` and the same for T), which
load in the same cycles with the same values and are not probed. The same
holds for the second copy of ``op_y_reg`` (``op_y_high_reg``).

Implementation status
---------------------

The present RTL implements every opcode of this specification, the key store
and the fault monitor, so no job of a defined opcode ends with UNSUPPORTED.
The code stays defined for later opcodes.
