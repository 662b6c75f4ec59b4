Test plan
=========

Verification is split between unit testbenches for the blocks whose
behaviour is hardest to reach from the ports, and a top-level testbench that
drives ``rpk_top`` through its AXI4, AXI4-Lite, entropy and key ports. The
top-level model and tests are written from the interface specification alone.
Every expected arithmetic value comes from OpenSSL's libcrypto or from the
transaction-level model, and every run starts from random register state on a
fixed seed with the bound SystemVerilog checkers compiled in.

``make test`` runs every target below, ``make ci`` adds lint and elaboration,
and ``dv/known_failures.txt`` lists the targets that are known to fail. Each
of them is explained in the README's known issues.

Unit testbenches
----------------

================== ===========================================================
Target             Cover points
================== ===========================================================
test-common        SECDED encoder against a C++ model, every single-bit and
                   every double-bit error position, RAM wrapper in flops and
                   on macros, FIFO under backpressure, flush and reset
test-opmem         Both ports against a model, corrected and uncorrectable
                   reads, scrub and zeroization bounds, the bank-conflict
                   assertion seen to fire in a negative run
test-entropy       Reservation, starvation stall at exactly the bound,
                   repeated words, zeroize, enable low, reset in traffic
test-dma           Field sizes 16 to 512 bytes and 66, both byte orders,
                   4 KiB splits, window refusals, SLVERR and DECERR on every
                   command kind, closed gate, strobes-off beats, illegal gate
                   pair, keep pairs that are not complementary behind a shut
                   and an open gate, integrity mismatch, flush with bursts
                   outstanding, reset in traffic, eight reads outstanding
test-mm            Every product against OpenSSL at m in {4, 5, 6, 8, 9, 12,
                   16, 24, 32, 48, 64}, the chosen operands, both outcomes of
                   the final subtraction per m, 2,047-bit modulus, ladder
                   chains with both swap directions, swap-rail mismatch,
                   reset in mid-product, exact latency of every command
test-modarith      Every lane operation at m in {4, 6, 9, 16, 32, 64}, word
                   boundary carries and borrows, W for n0 = 1 and 2^64-1,
                   R mod N at the class limits and curve constants, exact
                   latencies
test-modarith-r2   R^2 with a real multiplier for each RSA class limit and
                   the curve moduli of 64m or 64m-1 bits
test-modarith-wide R mod N and R^2 for P-521 and the Curve25519 order, whose
                   bit lengths the constant unit does not reduce (known
                   failure)
test-expseq        RSA_PUBLIC through validator, sequencer, multipliers and
                   operand memory for L = 1 to 8 against BN_mod_exp, every
                   validator code and its order, exact T_VAL and T_SEQ,
                   injected counter, state and swap-rail faults
test-regs          Every register's reset value and access type, SLVERR
                   rules, refusal of writes while enabled, enable refusals,
                   doorbell overflow, W1C, counters, first-cycle access and
                   reset in mid-transaction
test-sched         Weighted round-robin shares under saturation and the grant
                   order
test-topsmoke      One RSA_PUBLIC job end to end with its exact span
test-keystore      Loads of every type and class, refused loads, slot and
                   engine zeroize within their bounds, key commands, pair
                   commit and drop, the lock, copies and write-backs of slots
                   0, 2 and 3 beside a zeroize of slot 1, whose sweep gives
                   way to them, SECDED and state faults
================== ===========================================================

Top-level testbench
-------------------

The targets ``test-top-*`` are described in ``dv/top/README.rst``. Together
they cover RSA_PUBLIC at every class with exact spans, the chosen messages,
malformed inputs with spans equal to a valid job of the class, every decode
error, bus errors on descriptor, operand, result and completion traffic,
weighted rings, interrupts, completion order, chained jobs, ring and engine
aborts, reset in mid-job, the register map, and the scan of every DMA write
beat and register read for entropy and key words.

Private operations
~~~~~~~~~~~~~~~~~~

RSA_PRIVATE_CRT and DH_MODEXP are tested at the top level with inline keys
against OpenSSL: every result against c^d mod N with the full private
exponent or g^x mod P, and every pair area in memory against the square of
each half in the Montgomery domain on success, or the input pair on a
failure. The targets are listed in ``dv/top/README.rst``.

=================================== ==========================================
Target                              Cover points
=================================== ==========================================
test-top-private-model              Model results, refreshed pairs and codes
                                    against OpenSSL without the design
test-top-private-decode             KEYPTR window, alignment and 2^48 checks
                                    over the whole key block, flags, SLOT,
                                    class
test-top-crt-classes, -large        Classes 1 to 6 and 7 to 8, pairs
                                    refreshed from job to job, equal spans
                                    per class
test-top-crt-chosen                 Messages -1, R^-1, all ones and near zero
                                    in the Montgomery domain, chosen A_M, zero
                                    runs in d_p, d_q and the message, p < q,
                                    a 2,047-bit modulus in class 4
test-top-crt-malformed              Every public code and the order, secret
                                    checks and an inconsistent pair giving
                                    CHECK_FAILED, all with a valid job's span
test-top-dh-classes, -5              Classes 1 to 4 and 5
test-top-dh-malformed               Public codes, secret checks, the pair
                                    half updated by a cut-short write
test-top-private-retry              READ_BUS on the message, key and pair,
                                    the old pair kept, a retry refreshing it
test-top-private-entropy            ENTROPY_STALL from a silent DRBG, then
                                    retries
test-top-private-aborts             Ring abort, engine abort and reset during
                                    the sequencer, first-cycle access
test-top-private-scan               Key, pair and intermediate words never on
                                    the bus or in a register read
test-top-dh-classes-large           Classes 6 to 8, outside ``make test``
test-top-private-random-N           Queued jobs on two rings with failures
                                    and backpressure, outside ``make test``
=================================== ==========================================

Every span is compared with the model's T_FILL + T_VAL + T_SEQ + T_DRAIN and
with the other spans of its class.

ECDH and X25519
~~~~~~~~~~~~~~~

ECDH and X25519 are tested at the top level against OpenSSL. Every ECDH
result is compared with the x-coordinate of ``EC_POINT_mul`` of the peer point
by d, and every X25519 result with an ``EVP_PKEY_X25519`` derive. The model
computes both on its own, with affine double-and-add on the NIST curves and
the ladder of RFC 7748, and takes only the curve parameters from OpenSSL. The
span of every job that runs alone is compared with T_FILL + 1 + T_SEQ +
T_DRAIN, and T_SEQ is read at run time from the ECC table of "Job timing" in
``doc/interface.rst``. While that table holds no value, every span comparison
fails and names the empty cell.

=================================== ==========================================
Target                              Cover points
=================================== ==========================================
test-top-ecc-model                  Model against ``EC_POINT_mul``, the EVP
                                    derive and the RFC 7748 vectors, the codes
                                    of every rejection, low-order u, the
                                    primes l and l' with
                                    8 l + 4 l' = 2 (p + 1), the fill, drain
                                    and entropy terms, no design
test-top-ecc-ecdh                   P-256, P-384 and P-521 with random d and
                                    peer points, inline and slot keys
test-top-ecc-x25519                 Random k and u, inline and slot keys, the
                                    RFC 7748 vectors of sections 5.2 and 6.1
                                    (``rfc7748_vectors.txt`` in
                                    ``dv/tests/cases``), bit 255 of u set,
                                    u = p + 9
test-top-ecc-reject                 P-256: x = p, y = p, x all ones, Q off
                                    the curve, x = y = 0 (BAD_POINT), d = 0,
                                    n and all ones (BAD_SCALAR), a bad point
                                    with d = 0 (BAD_POINT first), d = 1,
                                    n - 1 and a d whose shared x is below
                                    2^248 (valid). X25519: u of 0, 1, p - 1,
                                    p, p + 1, 2^255 + 1 and the two points of
                                    order 8 (CHECK_FAILED with zeros), a
                                    random u. Equal spans
test-top-ecc-reject-wide            P-384 and P-521: Q off the curve, x at or
                                    above p inside the field bytes, d = n
test-top-ecc-spans                  Per curve a rejected input with a slot
                                    key and a slot of another curve
                                    (KEY_SLOT), and for P-256 and X25519 also
                                    valid inputs with both key sources, a
                                    rejected input with an inline key and a
                                    slot scalar of n: one span per opcode and
                                    curve
test-top-ecc-entropy                A silent DRBG gives ENTROPY_STALL with
                                    zeros, RSA_PUBLIC passes, then retries
test-top-ecc-bus                    SLVERR on y, DECERR on k, SLVERR on d
                                    with Q off the curve (READ_BUS first),
                                    SLVERR on u of a slot job (READ_BUS with
                                    zeros), SLVERR on a result beat
                                    (WRITE_BUS), then a retry
test-top-ecc-slots                  SLOT_ZEROIZE once SLOT_STATUS shows the
                                    ECDH job's lock (the job passes, the slot
                                    stays empty), SLOT_ZEROIZE and a reload
                                    between a queued job's decode and its key
                                    copy (KEY_SLOT), a job on the new scalar
test-top-ecc-aborts                 Ring abort in the ladder (ABORTED, zeros,
                                    the other ring served), engine abort (no
                                    record, DST untouched, a second run) and
                                    reset (DST untouched, first-cycle access,
                                    a second run) for ECDH and X25519
test-top-ecc-scan                   Six jobs on two rings with slot and
                                    inline keys under DRBG stalls, register
                                    reads throughout
test-top-ecc-upsets                 One flip per line of
                                    ``dv/tests/cases/ecc_upsets.txt`` in a
                                    P-256 ladder
test-top-ecc-random-N               Twelve queued ECC jobs and four RSA_PUBLIC
                                    jobs on two rings at random latencies,
                                    then with stalls, with rejections,
                                    outside ``make test``, seeds 1 and 2
=================================== ==========================================

For every ECC job in flight the scanner adds the scalar, the clamped X25519
scalar, the result and the blinded scalar d + r n or k + 8 r l l'. The ports
do not show which entropy word a job takes as r, so the blinded scalar is
added for every word that can be it: each word that can still be buffered
when the job is fetched and each word delivered while it is in flight. The Z
words are entropy words and are scanned as such, and the slot words are
scanned as offered key words.

``test-top-ecc-upsets`` runs on the fault-injection build. Each line of the
list gives a name, a register path below ``rpk_top``, a bit, a cycle offset
from the sequencer's start (t0 + T_FILL + 1) and the expected code, and may
add the expected alarm cause, in a column of its own or as "cause 0xNN" in
the description. A round runs one P-256 ECDH job, inverts the bit
in that cycle and checks the code and zeros at DST. A FAULT line must raise
the alarm, with its cause when one is listed, and any other line must not.
Until the list exists the test fails and says so.

The ECC tests read the specification as follows:

* KEY_SLOT ranks ahead of BAD_POINT and BAD_SCALAR, as it does ahead of the
  validator's code, and a job on a slot of another curve keeps the span.
* A ring abort during the ladder ends the job with ABORTED and zeros over
  DST, because the job runs its schedule with the gate shut. An engine abort
  or a reset leaves DST untouched.
* A job that fails with ENTROPY_STALL is not held to the span.
* A WRITE_BUS job was released before the error came back, so its result
  may appear in its own destination beats, and the scanner allows it there.

ECDSA
~~~~~

ECDSA_SIGN and ECDSA_VERIFY are tested at the top level against OpenSSL and
against the model (``dv/model/rpk_model_ecdsa.cpp``). Every signature the
engine writes must pass ``ECDSA_do_verify`` under d G, with the digest field
passed as it is, so OpenSSL shifts a 66-byte P-521 digest right by 7 as the
engine does. Because the nonce is specified, the model also predicts r and s
exactly. The buffer hands out entropy words in delivery order and a reset
empties it, so the test counts 2m + 2 words per sign job from the first word
delivered after the reset and gives the model the job's own words when the
descriptor is fetched. The model forms k = (c mod (n - 1)) + 1 with OpenSSL BN
arithmetic, takes x(k G) from ``EC_POINT_mul`` and checks its s against
``ECDSA_do_sign_ex`` with the same k^-1 and r. When r and s differ from the
prediction, the test searches the delivered words, in both word orders of c,
for the run that gives the engine's signature and reports it. After a stall
or an abort the test no longer knows the buffer, and a signature passes when
such a run exists in the first word order. Verify jobs are checked on their
code alone, and any write of a verify job fails the bench.

=================================== ==========================================
Target                              Cover points
=================================== ==========================================
test-top-ecdsa-model                Model against ``ECDSA_do_verify``,
                                    ``ECDSA_do_sign_ex`` and the nonce
                                    formula, the P-521 digest conversion,
                                    the codes of every rejection, BAD_NONCE
                                    from e = -r d, the fill, drain and
                                    entropy terms, no design
test-top-ecdsa-sign                 P-256 (two each) and P-384 with random
                                    digests and d, inline and slot keys
test-top-ecdsa-sign-p521            The same on P-521, one each
test-top-ecdsa-verify               P-256: two OpenSSL signatures (OK), a
                                    flipped bit in r, s, the digest and its
                                    low 7 bits (BAD_SIGNATURE), in y of Q
                                    (BAD_POINT), another key's Q
test-top-ecdsa-verify-reject        P-256: r or s of 0 and n
                                    (BAD_SIGNATURE), x or y of Q at p, Q off
                                    the curve with r = 0 (BAD_POINT first)
test-top-ecdsa-verify-p384          P-384: OK, flipped bits in the digest
                                    and Q, s = n
test-top-ecdsa-verify-p521          P-521: OK, a flipped bit in the digest
                                    and one among its low 7 bits (OK, below
                                    e)
test-top-ecdsa-edges                P-256 digests of 0, n - 1, n and all
                                    ones, d of 0, n and all ones
                                    (BAD_SCALAR), d of 1 and n - 1
test-top-ecdsa-edges-p521           P-521 digest fields of all ones (above n
                                    in their top 521 bits), of n and with
                                    the low 7 bits set, d = n (BAD_SCALAR)
test-top-ecdsa-nonce                s = 0 from a digest of -r d mod n for the
                                    nonce of the next words (BAD_NONCE with
                                    zeros and the span), then a retry that
                                    draws a new nonce and passes
test-top-ecdsa-spans                Per curve d = 0 (BAD_SCALAR) and a slot
                                    of another curve (KEY_SLOT); P-256 also
                                    a valid slot key, a slot scalar of n and
                                    a verify with Q off the curve: one span
                                    per opcode and curve, equal to the model
                                    as in every other test
test-top-ecdsa-entropy              A silent DRBG and one that stops six
                                    words short: ENTROPY_STALL with zeros, a
                                    verify passes meanwhile, then a retry
test-top-ecdsa-bus                  P-256: SLVERR on the digest with an
                                    inline and a slot key, DECERR on d = 0
                                    (READ_BUS first), SLVERR on the last s
                                    beat (WRITE_BUS), SLVERR on y of Q of a
                                    verify, then retries of both
test-top-ecdsa-aborts               Ring abort in the signature (ABORTED,
                                    zeros, a verify on the other ring),
                                    engine abort (no record, DST untouched,
                                    a second run) and reset (DST untouched,
                                    first-cycle access, a second run)
test-top-ecdsa-scan                 Four signatures on two rings with slot
                                    and inline keys and a verify, under DRBG
                                    stalls, register reads throughout
test-top-ecdsa-upsets-sign,         One flip per ``ecdsa_sign_`` or
-verify                             ``ecdsa_verify_`` line of
                                    ``dv/tests/cases/ecc_upsets.txt`` in a
                                    P-256 job
test-top-ecdsa-random-N             Twelve queued sign and verify jobs on two
                                    rings at random latencies with
                                    rejections, outside ``make test``, seeds
                                    1 and 2
ecdsa-cycles                        The sign and verify span per curve beside
                                    the model, and the P-256 sign span
                                    against the target of 90,000 cycles
=================================== ==========================================

For every sign job whose words are known the scanner adds d, k, k^-1 and the
blinded nonce k + r n for the job's own blinding word r, and k + r n for
every other word that can be r, as for ECDH. The Z and c words are entropy
words and are scanned as such.

The ECDSA tests read the specification as follows:

* c is read with the first of its m + 1 words as the least significant, as
  the operand memory holds numbers in little-endian words.
* A failed sign job writes zeros over r and s, and the padding between r and
  s (P-521) and after s keeps its old contents.
* ECDSA_VERIFY reserves no entropy, so a silent DRBG does not change it.
* ENTROPY_STALL ranks ahead of BAD_NONCE, and BAD_SCALAR ahead of both.
* A verify job's bank clear starts no earlier than three cycles after its
  release decision, and the fill that takes the bank next is held only to
  that bound.

Planned tests
-------------

These cases belong to units that are not built yet. Their rules are in the
specification, and each becomes a directed top-level test when its unit is
built.

=========================================== ==================================
Case                                        Rule under test
=========================================== ==================================
Two jobs on one slot, zeroize between key   The second job copies the
copy and write-back                         refreshed pair; a dropped
                                            write-back leaves no pair in a
                                            zeroized slot
Stream of jobs naming slot 3 while the key  The load completes within one
port loads slot 3                           job's span
Bit flips in datapath and sequencer         At least 99.5% of result-changing
registers during private operations         upsets end in an error completion
                                            with a zeroed destination
Fixed-versus-random Welch t-test over       abs(t) below 4.5 at every index
2,000 RSA-512 private operations
=========================================== ==================================

Key store, zeroization and faults
---------------------------------

The key tests load slots over the key port with a loader model that offers
one load at a time, word by word, with random gaps between words, and holds
each word until it is taken. Key material comes from OpenSSL: RSA CRT keys
with p and q of 256L bits, blinding pairs in the Montgomery domain, and
scalars below the group order. A slot job's code and destination are checked
against OpenSSL in the test itself, apart from the model's prediction, and
SLOT_STATUS is read back after every load, zeroize and reset. The loader
records when ``s_key_ready`` rises, and every test checks that it stays low in
reset and until STATUS shows ZEROIZED. Every offered key word except the
header, N and e joins the bus scan, and so do the pairs of the next eight
write-backs of every RSA slot.

=================== ==========================================================
Target              Cover points
=================== ==========================================================
keys-load           RSA CRT at classes 1 to 8 and scalars of curves 1 to 4,
                    LOADING, TYPE and CLASS during a load, one word short and
                    one word long, unknown types and classes or curves out of
                    range, a good load after an error, slot jobs on a loaded,
                    an errored, a wrong-type and a wrong-class slot, a message
                    of N (BAD_OPERAND ahead of the key), ECDH P-256 and X25519
                    with loaded scalars
keys-zeroize        One slot, no slot, two slots and every slot, a reload,
                    zeroize between decode and key copy (KEY_SLOT), zeroize
                    after the copy (the job passes, the slot stays empty),
                    zeroize of a slot in mid-load (ERROR), engine abort
keys-reload-queued  Reload of a slot while a decoded job naming it waits
                    (KEY_SLOT), a load for a locked slot taking no word while
                    SLOT_STATUS shows it locked, later jobs on the new keys
keys-load-bound     A load behind six queued jobs on its slot completes within
                    one job's span, each job runs on the old key, fails with
                    KEY_SLOT or runs on the new key, consistent with its fetch
keys-crt-blinding   Back-to-back RSA_PRIVATE_CRT jobs on one slot use
                    different blinding pairs (see below)
keys-reset          Reset with a load half taken and jobs on two rings, a key
                    word and a DRBG word valid in the first cycle after reset,
                    no word taken before ZEROIZED, every slot empty after
                    reset, twice
keys-fault          One injection per line of ``dv/tests/cases/fault_points.txt``
                    at the moment the line names, in an RSA_PUBLIC,
                    RSA_PRIVATE_CRT or ECDH job, with another job prefetched
keys-fault-drain    The first fault point while the running job drains
keys-zeroize-shared SLOT_ZEROIZE of slot 1, written again every 300 cycles,
                    while two rounds of RSA_PRIVATE_CRT jobs on slots 0, 2 and
                    3 copy their keys and write back their pairs: every job
                    passes with the OpenSSL signature, each slot's pair select
                    moves once per job, and the sweeps gave way at least once
=================== ==========================================================

The blinding pair is observed through results. Two slots are loaded with a
key whose pair carries a defect, A multiplied by a value that is -1 mod p and
1 mod q. On an ordinary message the defect reaches the signature, and that
job must fail with CHECK_FAILED. The message p k is 0 mod p, which hides the
defect, so the first job on the other slot must pass. The square of the pair
has no defect, so the next job, on an ordinary message, passes only if it
received the refreshed pair. A slot with a consistent pair runs two jobs as a
baseline.

Fault injection uses a second build of the top, ``$(BUILD)/top-fault``, in
which every signal is public. The harness inverts the listed bits of a
register, or of one word of a memory, through the simulator's VPI, which
changes the model's state and leaves the RTL as it is. Each point is flipped
where its register is in use (a key store word before the key copy reads it,
a write burst's gate or keep rail while its beats are written, a busy bit
while the multiplier runs a ladder), so that each cause is raised by the
check that guards it. ``keys-zeroize-shared`` runs on the same build, because
it reads the key store's pair select bits. A round then checks:

* the alarm rises within 2,100 cycles of the flip, with the listed cause on
  ``alarm_cause``, in ALARM and in STATUS, and holds until reset,
* every store in ``dv/tests/cases/zeroize_probes.txt`` reads zero 2,100
  cycles after the alarm, and every slot reads empty; the DMA beat buffers
  are read on their data words, and the write beat buffer without the
  entries of completion records,
* both jobs in flight post FAULT with zeros over their destinations, and a
  job that was draining rewrites its whole destination with zeros,
* the master then goes idle with DMA_IDLE set, no descriptor is fetched
  after the alarm, and a reset brings the engine back.

A list entry whose name does not resolve in the built model fails the run.
Entries named ``?`` are causes whose registers the design has not yet named.

The tests read the specification as follows where it leaves a point open:

* The erase that precedes a load's first key field ends within 2,100 cycles,
  so a load behind a tenant must finish within one job's span, 2,100 cycles,
  one cycle a word and two key commands of 294 cycles.
* TYPE and CLASS after a failed load are not checked.
* An X25519 scalar loaded over the key port is k read as a little-endian
  number, so word 0 holds bytes 0 to 7 of k.
* Every job in flight at the alarm writes zeros over its destination, and a
  draining job's destination is written again from its first beat.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the one-line RTL mutants, drawn with
``dv/mutants/draw.sh`` from a fixed seed, with the test that must catch each.
These are deliberate test bugs. ``dv/mutants/run.sh`` applies each to a copy
of the committed tree and runs its test there. A test target that only groups
other tests (``test-top-core``) is run one member at a time, the member named
for the mutant in ``dv/mutants/first.tsv`` first, and it stops at the first
member that fails. The copies of one run share compiled objects whose compile
command and preprocessed source are unchanged. A build error or a time-out is
reported as such and never counts as a kill. A mutant with a folder under
``dv/mutants/proofs/`` is first proved equivalent to the committed design by
``prove.sh``: both copies leave one common reset cycle with equal state, take
the same inputs, and must give equal outputs in every later cycle, an
unbounded proof with Yosys and ABC. The equivalence checkers named in the
requirements, eqy and mcy, were not used, because eqy starts its sequential
checks from arbitrary register values and cannot use the reload after reset
that makes these mutants equivalent. M17 was equivalent until the validator
gained its one-cycle ECC program, which reports the modulus flag without
running the modulus check. Its proof was then removed, and its row names
``test-validator``, which runs ECC jobs through the validator.

Rows leave the table only when their line is gone, and then move to
``dv/mutants/retired.tsv`` with the reason (M03, M29 and M30, whose lines went
when the constant unit was rebuilt and the job controller was split). Later
draws add rows for the key store (M31 to M34), the fault monitor (M35 to
M38), the constant unit (M39), the job drain (M40, M41), the ECC sequencer
(M42 to M44), its microcode (M45, M46) and the field register file (M47,
M48), and ids keep counting over the retired rows. M46 changes the ECDSA
signing program, so its row names ``test-top-ecdsa-sign``. The seven ECC
rows were run on their own when they were drawn and were all killed, M42 once
the ECC unit bench checked that no fault flag is high while zeroize or reset
is held, and M44 by the bench's cycle watchdog, which now ends the run.

``make mutants`` runs every row and fails unless each is killed, proved
equivalent or waived in ``dv/mutants/waivers.txt``. The last full run of all
45 rows, in a clean-clone run of ``make ci``, killed 40 and proved 5
equivalent (M04, M06, M09, M18 and M33), with no waiver.
