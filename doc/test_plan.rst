Test plan
=========

Verification is split between unit testbenches for the blocks whose
behaviour is hardest to reach from the ports, and a top-level testbench that
drives ``rpk_top`` through its AXI4, AXI4-Lite, entropy and key ports. The
top-level model and tests are written from the interface specification alone.
Every expected arithmetic value comes from OpenSSL's libcrypto or from the
transaction-level model, and every run starts from random register state on a
fixed seed with the bound SystemVerilog checkers compiled in.

``make test`` runs every target below that is not marked as outside it,
``make test-long`` runs those, and ``make ci`` adds lint, elaboration, the
proofs, the mutants and the coverage report to ``make test``.
``dv/known_failures.txt`` lists the targets that are known to fail. Each of
them is explained in the README's known issues. The README says what each
long run checks, and ``results.rst`` gives the run time of ``make ci`` and the
measured figures.

Unit testbenches
----------------

================== ===========================================================
Target             Cover points
================== ===========================================================
test-common        SECDED encoder against a C++ model, every single-bit and
                   every double-bit error position, RAM wrapper in flops and
                   on macros, FIFO under backpressure, flush and reset, a
                   voted FIFO of odd depth that never reports a fault
test-opmem         Both ports against a model, corrected and uncorrectable
                   reads, words holding the check bits of another place (one
                   place bit away or anywhere) read as uncorrectable, scrub
                   and zeroization bounds, the bank-conflict assertion seen
                   to fire in a negative run
test-entropy       Reservation, starvation stall at exactly the bound,
                   repeated words, zeroize, enable low, reset in traffic,
                   the words of a stalled or cancelled reservation discarded
test-dma           Field sizes 16 to 512 bytes and 66, both byte orders,
                   4 KiB splits, window refusals, SLVERR and DECERR on every
                   command kind, closed gate, strobes-off beats, illegal gate
                   pair, keep pairs that are not complementary behind a shut
                   and an open gate, integrity mismatch (in a kept command
                   the failing beat and the rest keep memory), words of
                   another place in the last register (a repeated word, the
                   next word, the other bank, two address bits away, a bank
                   complement naming the other bank), flush with bursts
                   outstanding, reset in traffic, eight reads outstanding
test-mm            Every product against OpenSSL at m in {4, 5, 6, 8, 9, 12,
                   16, 24, 32, 48, 64}, the chosen operands, both outcomes of
                   the final subtraction per m, 2,047-bit modulus, ladder
                   chains with both swap directions, swap-rail mismatch,
                   a lane product upset that reaches only the dropped low
                   word (``fault_low``, product unchanged), reset in
                   mid-product, exact latency of every command;
                   at m in {4, 6, 9, 16, 32, 64}, back-to-back commands with
                   random stalls, and LOADs and quad loads of the next
                   product's operands inside MUL, LADDER and MUL_OUT, with
                   the issue rule's refusals, upsets of the start count
                   (idle and after an issue) and of its complement, and of
                   every bit of a product's held operation and write-back
                   cycle and their complements in each of the three
                   stages, in MUL, LADDER and MUL_OUT, each raising
                   ``fault_cmd`` in the next cycle until the zeroization;
                   moving products in pairs at m = 4, 9 and 16, the
                   write-back dropped for a product whose successor issues
                   before its done and kept for one issued at or after it,
                   an early issue refused, and an upset of the write-back
                   mark
test-arith         The arithmetic complex with both multipliers, the lanes
                   and the routes: moving pairs at m = 4, 9 and 16 on both
                   multipliers, each done at its own cycle and each result
                   on the field register port or in the other multiplier's
                   stores, and each refusal of the route (a third move, a
                   stream that would meet a queued one, a load whose done
                   falls within two cycles of a queued move's done) and each
                   split queue entry raising ``fault_cmd``
test-frf           The field register file under random traffic with up to
                   two capture arms pending per multiplier, two pending
                   arms, a third arm refused, a third arm in the cycle that
                   spends the oldest, a split arm and a split head pointer
test-modarith      Every lane operation at m in {4, 6, 9, 16, 32, 64}, word
                   boundary carries and borrows, W for n0 = 1 and 2^64-1,
                   R mod N at the class limits and curve constants, exact
                   latencies
test-modarith-r2   R^2 with a real multiplier for each RSA class limit and
                   the curve moduli of 64m or 64m-1 bits
test-modarith-wide R mod N and R^2 for P-521 and the Curve25519 order, whose
                   bit lengths are not a multiple of 64
test-expseq        RSA_PUBLIC through validator, sequencer, multipliers and
                   operand memory for L = 1 to 8 against BN_mod_exp, every
                   validator code and its order, exact T_VAL and T_SEQ,
                   injected counter, state and swap-rail faults, the
                   RSA_PRIVATE_CRT and DH_MODEXP programs of every class up
                   to the first ladder step with every command's length
                   checked against its unit's limit, and on class 1
                   private jobs the upsets of the blinding, among them a
                   bit of lane 0's write or read register held at 1
                   through both formations of c' and their compare
test-regs          Every register's reset value and access type, SLVERR
                   rules, refusal of writes while enabled, enable refusals,
                   doorbell overflow, W1C, counters, first-cycle access and
                   reset in mid-transaction
test-sched         Weighted round-robin shares under saturation and the grant
                   order
test-topsmoke      One RSA_PUBLIC job end to end with its exact span, then
                   ECDH on P-256 (twice) and P-384 and one X25519 job, each
                   with its span. ``test-topsmoke-full``, outside ``make
                   test``, adds P-521 and second P-384 and X25519 jobs
test-keystore      Loads of every type and class, refused loads, slot and
                   engine zeroize within their bounds, key commands, pair
                   commit and drop, the lock, copies and write-backs of slots
                   0, 2 and 3 beside a zeroize of slot 1, whose sweep gives
                   way to them, copies whose last read ends the sweep's
                   allowance, a write-back turned away past it (KEY_SLOT,
                   pair kept) and beside a zeroize of its own slot (no
                   KEY_SLOT), SECDED and state faults, either rail of the
                   command refusal flipped in the cycle that forms
                   ``key_err`` (``key_err`` and ``fault_state``, pair kept)
                   and the pair refusal's true rail cleared before the
                   commit
test-topfault      State pairs flipped in the validator, the sequencers and
                   the descriptor fetch, each ending with FAULT, zeros and
                   the STATE alarm, with the top checker holding the
                   zeroization until the arithmetic and ECC complexes are
                   clear
test-topfault-gate A sequencer gate pair that is no code at its done: FAULT,
                   zeros over the destination and the GATE alarm, with the
                   checkers off because the sequencer's checker refuses the
                   pair
test-faultmon      First cause and its order, the zeroize hold against busy
                   stores, the clear of each zeroization, upsets of the
                   monitor's own registers
test-watchdog      The span table against the model for every opcode and
                   class or curve, with the ECC T_SEQ read from the
                   specification, then RSA_PUBLIC and DH_MODEXP class 1 and
                   ECDH P-256 with each done on time, a cycle early, a cycle
                   late, never and from the other sequencer, the alarm in
                   mid-sequencer, a start on the previous done, a start over
                   a running job, dones with no job, a phase upset
test-validator     The private programs at L = 1 to 8 with the bounds of each
                   check, the whole inline e of RSA_PRIVATE_CRT and the
                   one-word e of a slot, exact T_VAL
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
                                    per class (``-large`` outside ``make
                                    test``)
test-top-crt-target                 One RSA-2048 CRT job alone, its span
                                    against the required 180,000 cycles
test-top-crt-chosen, -full          Messages -1, R^-1, all ones and near zero
                                    in the Montgomery domain, chosen A_M, zero
                                    runs in d_p, d_q and the message, p < q,
                                    a 2,047-bit modulus in class 4 with five
                                    of the nine messages (all nine in
                                    ``-full``, outside ``make test``)
test-top-crt-malformed, -full       Every public code and the order, secret
                                    checks and an inconsistent pair giving
                                    CHECK_FAILED, all with a valid job's span,
                                    at class 1, and the first case of each
                                    code at class 2 (every case in ``-full``,
                                    outside ``make test``)
test-top-dh-classes, -5             Classes 1 to 4 and 5 (``-5`` outside
                                    ``make test``)
test-top-dh-malformed, -full        Public codes, secret checks, the pair
                                    half updated by a cut-short write, at
                                    class 1, and the first case of each code
                                    at class 2 (every case in ``-full``,
                                    outside ``make test``)
test-top-private-retry              READ_BUS on the message, key and pair,
                                    the old pair kept, a retry refreshing it
test-top-private-pair-cut           SLVERR on the last pair burst of an
                                    RSA_PRIVATE_CRT job, then CHECK_FAILED
                                    and zeros from the next job on that key
test-top-private-entropy            ENTROPY_STALL from a silent DRBG, then
                                    retries
test-top-private-entropy-fail       ENTROPY_FAIL from two equal consecutive
                                    DRBG words while a job waits for its
                                    words, for RSA_PRIVATE_CRT and
                                    DH_MODEXP, zeros and the pair kept, then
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
test-top-ecc-ecdh, -full            P-256, P-384 and P-521 with random d and
                                    peer points, one job with an inline and
                                    one with a slot key per curve (two each
                                    on P-256 in ``-full``, outside ``make
                                    test``)
test-top-ecc-x25519, -full          Random k and u, one job with an inline
                                    and one with a slot key (three and two in
                                    ``-full``, outside ``make test``), the
                                    RFC 7748 vectors of sections 5.2 and 6.1
                                    (``rfc7748_vectors.txt`` in
                                    ``dv/tests/fixtures``), bit 255 of u set,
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
test-top-ecc-reject-wide, -full     P-384 and P-521: x at or above p inside
                                    the field bytes, d = n, and Q off the
                                    curve with an inline key in ``-full``
                                    (outside ``make test``)
test-top-ecc-spans, -full           Per curve a rejected input with a slot
                                    key, and for P-256 and X25519 also a slot
                                    of another curve (KEY_SLOT), valid inputs
                                    with both key sources, a rejected input
                                    with an inline key and a slot scalar of
                                    n: one span per opcode and curve.
                                    ``-full``, outside ``make test``, adds
                                    the slot of another curve on P-384 and
                                    P-521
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
                                    P-256 ECDH or an X25519 job: the ladder,
                                    the word multiply-accumulate during
                                    each formation of the blinded scalar,
                                    for X25519 a table entry of the
                                    inversion and x before its store, and
                                    for ECDH x after the on-curve check,
                                    the conversion product, x before its
                                    store and the store buffer, each
                                    ending with CHECK_FAILED and zeros
test-top-ecc-trace                  P-256 ECDH with d = 1, n - 1 and a
                                    random d, X25519 with k = 0 and all ones
                                    before clamping and a random k: the same
                                    span and the same sequencer commands to
                                    the arithmetic complex and to the file,
                                    field by field and cycle by cycle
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

The signature with x(R) in [n, p) is built backwards. A point R with x in
[n, p) is found by decompressing random x, s and e are random, and
Q = u2^-1 (R - u1 G) with u1 = e s^-1 and u2 = r s^-1 mod n, so that
u1 G + u2 Q = R. OpenSSL and the model must agree with the expected codes.
The case exists on P-521 as well, since n is below p there, but is not run
for time.

``test-top-ecc-trace`` runs on the fault-injection build, which reads the
sequencer's command ports through the simulator's access interface. The swap
rails carry the scalar bits by design and are left out of the comparison.

``test-top-ecc-upsets`` runs on the fault-injection build. Each line of the
list gives a name, a register path below ``rpk_top``, a bit, a cycle offset
from the sequencer's start (t0 + T_FILL + 1) and the expected code, and may
add the expected alarm cause, in a column of its own or as "cause 0xNN" in
the description. A round runs one P-256 ECDH job, or an X25519 job for a line
whose name starts with ``x25519_``, inverts the bit in that cycle and checks
the code and zeros at DST. A FAULT line must raise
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
test-top-ecdsa-sign-p521            The same on P-521, one each, outside
                                    ``make test``
test-top-ecdsa-sign-target          One P-256 signature alone, its span
                                    against the required 90,000 cycles
test-top-ecdsa-verify, -full        P-256: an OpenSSL signature (OK), a
                                    flipped bit in r, s and the digest
                                    (BAD_SIGNATURE), in y of Q (BAD_POINT),
                                    another key's Q, x(R) in [n, p) with
                                    r = x(R) - n (OK) and with r = x(R)
                                    (BAD_SIGNATURE). ``-full``, outside
                                    ``make test``, adds a second signature
                                    and a flipped bit among the digest's low
                                    7 bits
test-top-ecdsa-verify-reject, -full P-256: r = 0 and s = n (BAD_SIGNATURE),
                                    x or y of Q at p, Q off the curve with
                                    r = 0 (BAD_POINT first). ``-full``,
                                    outside ``make test``, adds s = 0 and
                                    r = n
test-top-ecdsa-verify-p384, -full   P-384: a flipped bit in Q, s = n, and
                                    both x(R) in [n, p) cases. ``-full``,
                                    outside ``make test``, adds OK and a
                                    flipped bit in the digest
test-top-ecdsa-verify-p521          P-521: OK, a flipped bit in the digest
                                    and one among its low 7 bits (OK, below
                                    e), outside ``make test``
test-top-ecdsa-edges                P-256 digests of 0, n - 1, n and all
                                    ones, d of 0, n and all ones
                                    (BAD_SCALAR), d of 1 and n - 1
test-top-ecdsa-edges-p521           P-521 digest fields of all ones (above n
                                    in their top 521 bits), of n and with
                                    the low 7 bits set, d = n (BAD_SCALAR),
                                    outside ``make test``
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
test-top-ecdsa-entropy-fresh        A signature stalled with six words
                                    buffered, then a retry whose nonce the
                                    bench finds among the words delivered
                                    after those six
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
keys-crt-blinding   Each passed RSA_PRIVATE_CRT job on a slot squares its
                    stored pair once, a failed job leaves it (see below)
keys-reset          Reset with a load half taken and jobs on two rings, a key
                    word and a DRBG word valid in the first cycle after reset,
                    no word taken before ZEROIZED, every slot empty after
                    reset, twice
keys-pair-refused   RSA_PRIVATE_CRT jobs on slots 0 (class 1) and 1 (class
                    8) while SLOT_ZEROIZE of slots 2 and 3 is written every
                    128 cycles, so that the allowance runs out in the class 8
                    job's write-back: each job posts OK with the model's
                    result and leaves the model's refreshed pair in its slot,
                    or posts KEY_SLOT with zeros and the pair unchanged. The
                    class 8 job, with its slot locked in its sequencer, and
                    the job behind it post KEY_SLOT, and two jobs after the
                    zeroizations pass
keys-random-N       Seed N: slot-key jobs of classes 1 and 2 on two rings,
                    with bursts of SLOT_ZEROIZE requests every 128 cycles,
                    each with six to twelve jobs queued, most of them on its
                    group, and reloads of slots that no queued job names and
                    ring aborts at random cycles. Each job is judged by the
                    rule above, KEY_SLOT only after a change of its slot or a
                    zeroization of its group. Seed 1 runs in ``make ci`` and
                    seeds 2 to 5 in ``make test-long``
keys-fault          One injection per line of ``dv/tests/cases/fault_points.txt``
                    at the moment the line names, in an RSA_PUBLIC,
                    RSA_PRIVATE_CRT or ECDH job, with another job prefetched
                    (``ecdh-seq`` is the ECDH job in mid-sequencer)
keys-fault-drain    The first fault point while the running job drains
keys-fault-span     One injection per line of ``dv/tests/cases/span_points.txt``:
                    a lane busy bit of the exponent sequencer in the ladder of
                    RSA_PRIVATE_CRT and of the ECC sequencer in the ladder of
                    P-256 ECDH, each ending in SPAN exactly two cycles after
                    the sequencer done was due, and the exponent sequencer's
                    program counter, whose complement raises STATE first
keys-fault-place    One upset per line of ``dv/tests/cases/place_points.txt``
                    in an RSA_PRIVATE_CRT job on slot 1: INTEGRITY, or FAULT
                    with the listed cause, zeros over the destination and no
                    key word on the bus; ``keys-fault-place-count`` does the
                    same for the write path's queue pointers and counts,
                    control state, burst length, latency line bits, burst
                    marks, command and burst addresses, rings and tags and
                    the response's code, tag, valid bit and bus error mark,
                    the flush hold and its complement, and in the fill the
                    read path's queues, control state, marks, addresses,
                    length, tags and response
                    (``place_count_points.txt``), each ending in FAULT with
                    COUNTER or STATE and no burst outside the destination.
                    An upset of the response in the cycle that delivers it
                    keeps the acknowledged result, compared with OpenSSL
keys-zeroize-shared SLOT_ZEROIZE of slot 1, written again every 300 cycles,
                    while two rounds of RSA_PRIVATE_CRT jobs on slots 0, 2 and
                    3 copy their keys and write back their pairs: every job
                    passes with the OpenSSL signature, each slot's pair select
                    moves once per job, and the sweeps gave way at least once
keys-fault-window   RSA_PRIVATE_CRT class 1 with an inline key and bit 5 of
                    the ECC sequencer's up-counter flipped in the cycle of
                    the last pair beat and a cycle at a time later, so the
                    alarm rises one, two and three cycles after the last
                    write response: zeros over the destination and the
                    refreshed pair for one and two, the result and the
                    refreshed pair for three, FAULT with cause COUNTER
drain-integrity     Bit 0 of every entry of the write beat buffer flipped
                    after the first result beat of an RSA_PUBLIC job of class
                    4: INTEGRITY, zeros over the destination, no alarm, and
                    the next job passes
=================== ==========================================================

The blinding pair of a slot is read from the key store's RAM model after
each job, through a bound module of ``dv/checkers`` that exports the stored
words and the slot's bank select to the harness. Slot 1 runs a passing job,
a second one, a job with c = N that fails with BAD_OPERAND, and a fourth
that passes. After each job the bank the next job reads must hold A_M and B_M
squared once for every passed job, computed with OpenSSL, and slot 2, which
runs nothing, must keep its loaded pair.

Fault injection uses a second build of the top, ``$(BUILD)/top-fault``, in
which the signals listed in ``dv/top/keys_fault.vlt`` are public. A name that
a list or the harness uses must be added there, or it does not resolve and its
test fails with a message that names the signal and that file. The harness
inverts the listed bits of a
register, or of one word of a memory, through the simulator's VPI, which
changes the model's state and leaves the RTL as it is. Each point is flipped
where its register is in use (a key store word before the key copy reads it,
a write burst's gate or keep rail while its beats are written, a busy bit
while the multiplier runs a ladder), so that each cause is raised by the
check that guards it. ``keys-zeroize-shared`` runs on the same build, because
it reads the key store's pair select bits, and so does ``drain-integrity``,
which flips the write beat buffer. A round then checks:

* the alarm rises within 2,100 cycles of the flip, with the listed cause on
  ``alarm_cause``, in ALARM and in STATUS, and holds until reset,
* every store in ``dv/tests/cases/zeroize_probes.txt`` reads zero 2,100
  cycles after the alarm, and every slot reads empty; the DMA beat buffers
  are read on their data words, and the write beat buffer without the
  entries of completion records,
* both jobs in flight post FAULT, each with zeros over its destination when
  it had begun its fill at the alarm and with the destination unchanged
  otherwise, and a job that was draining rewrites its whole destination
  with zeros,
* the master then goes idle with DMA_IDLE set, no descriptor is fetched
  after the alarm, and a reset brings the engine back.

A list entry whose name does not resolve in the built model fails the run.
Entries named ``?`` are causes whose registers the design has not yet named.

``private-upsets-ladder`` and ``private-upsets-blinding`` run on the same
build, one class 1 job a round. The first runs a DH_MODEXP job without a
flip, which must pass, and then flips multiplier 0 in mid-ladder: lane 1's
product in the cycle the accumulator takes it, in a group 0 row once setting
and once clearing a bit (FAULT with cause COUNTER from the low word check)
and in a group 1 row, an accumulator column and a YA store word
(CHECK_FAILED from the ladder check without an alarm). The second flips the carry of the word multiply-accumulate in each
formation of a blinded exponent, a buffer word of lane 0 while its first
MODSUB writes c', and a bit of lane 0's write register, held at 1 from the
first MODSUB of c' to the compare on lane 1, for RSA_PRIVATE_CRT and
DH_MODEXP, each ending in FAULT with cause COUNTER. The held bit must change
at least one word of c', or the round fails. Every round checks zeros over
the destination and an unchanged pair area.

``private-upsets-late`` runs an RSA_PRIVATE_CRT job of class 1 a round and
flips a register of a unit that the job leaves idle, a set number of cycles
after the last write response of its destination and pair area: bit 0 of
multiplier 1's memory enable 13 cycles after it, whose access meets the
clear of the job's bank (cause CMD), and bit 5 of the ECC sequencer's
up-counter 35 cycles and 1 cycle after it (cause COUNTER). Both of the longer
distances give the cycle of the campaign's upsets. The flip of multiplier 1
breaks an invariant of the operand memory's bound checker, so the checkers
are turned off from that flip on. Each round checks the cause, an alarm at
least three cycles after the response (exactly three for the 1-cycle flip),
FAULT, c^d mod N from OpenSSL in the destination and the refreshed pair in
the pair area. An alarm within two cycles of the response, which rewrites the
destination with zeros over the refreshed pair, is the case of
``keys-fault-window``.

``keys-fault-place`` runs on the same build. Each line of
``dv/tests/cases/place_points.txt`` names a register on the way between a
word's place and the arithmetic or the bus (the drain's read address and
bank select, the address of the operand-memory port, the bank selects of the
read returns), the bits to
flip, the outcome, and a register and value that arm the flip once the job
has reached its fill's end or its release. The job runs alone, and a round
checks that it posts INTEGRITY without the alarm, or FAULT with the listed
alarm cause, that its destination reads zeros, and that the bench's scan of
every write beat finds no slot-key or entropy word. The bound checkers are
turned off from the flip to the next reset, because these upsets break the
handshake and count invariants that they hold.

The tests read the specification as follows where it leaves a point open:

* The erase that precedes a load's first key field ends within 2,100 cycles,
  so a load behind a tenant must finish within one job's span, 2,100 cycles,
  one cycle a word and two key commands of 294 cycles.
* TYPE and CLASS after a failed load are not checked.
* An X25519 scalar loaded over the key port is k read as a little-endian
  number, so word 0 holds bytes 0 to 7 of k.
* A job holds an operand bank from its first operand read command, two
  cycles ahead of its read address, so a job that issued no operand read by
  two cycles after the alarm rose held no bank and writes nothing. A
  draining job's destination is written again from its first beat.
* The 512-cycle allowance counts the cycles in which a sweep gave way to a
  key copy or a pair write-back, so a class 1 job uses 61 of them and a class
  8 job 481, and it starts again once no zeroization of the group is
  pending. One slot's sweep takes at least 481 cycles, so a request every 128
  cycles keeps a zeroization of the group pending.
* A refused write-back and a refused key copy give the same code, the same
  zeros, the same pair and the same span. ``keys-pair-refused`` therefore
  takes from the counts which job meets which. The class 8 job's copy ends
  at cycle 414 of the allowance and its write-back would end at 542, so that
  job posts KEY_SLOT for its write-back and the job behind it for its copy.
  The test also requires slot 1 to read LOCKED in the class 8 job's
  sequencer, the sign that its secret fields were copied.

Abort, integrity, pair-area and span rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These targets run on the fault-injection build and take the rule of each row
at its word, with the section of the specification it comes from. The
registers that they set beyond ``dv/top/keys_fault.vlt`` are made public in
that build by ``dv/top/rules_pair.vlt``. A done or a start is raised by
setting a state register and its complement together to a valid pair, so
that the state checks see nothing and only the watchdog can tell.

============================== ===================================================
Target                         Rule (section) and check
============================== ===================================================
test-top-rules-abort-banks     "ABORTING clears when the master is idle, the
                               arithmetic has finished and both operand banks
                               are cleared" (Ordering and contention, engine
                               abort). Both banks hold words at the abort, with an
                               RSA_PRIVATE_CRT job in mid-sequencer and another
                               filled or in mid-fill, or an RSA_PUBLIC job of
                               class 4 draining and another filled. STATUS is
                               read back to back, and at the first response with
                               ABORTING clear both banks must read zero through
                               the operand memory entries of
                               ``zeroize_probes.txt``, with DMA_IDLE set and no
                               record posted
test-top-engine-abort-banks    The same rule, with the engine abort's response
                               placed on one cycle per run from a fresh reset,
                               around the start and the end of each operand bank
                               clear that Job timing gives (three cycles after the
                               last result response, or after the other clear,
                               for 386 cycles). One RSA_PUBLIC job of class 1,
                               then three on ring 0 with the third rung while the
                               second runs its sequencer, so that the third holds
                               the first bank when the second's clear starts. The
                               cycles come from a run without an abort. ABORTING
                               must clear within the bursts outstanding, the
                               remaining T_VAL + T_SEQ of the jobs in flight and
                               two clears, both banks must read zero then, no
                               assertion may fire, and the ring enabled again
                               runs every job and one more to the model's result.
                               ``test-top-engine-abort-banks-full`` takes every
                               cycle from t0 + 16 to the end of the last clear, in
                               ``make test-long``
test-top-rules-integrity-beats "Its beat and the rest of the command carry zeros,
                               the job ends with INTEGRITY, and its destination
                               is rewritten with zeros" (Error codes). A word
                               read from its neighbour's place or a SECDED error
                               in the write beat buffer, in RSA_PUBLIC of class 5
                               (two bursts) and in the destination of
                               RSA_PRIVATE_CRT of class 2: every beat of the
                               command up to the failing one carries the model's
                               data, the failing beat leaves after the upset,
                               every later beat carries zeros, the destination is
                               rewritten with zeros, no alarm, and the pair beats
                               go out with no strobes over the input pair
test-top-rules-integrity-pair  The same rule with "The pair area is never written
                               with zeros" (Private operations), the upsets met
                               while the refreshed pair of RSA_PRIVATE_CRT of
                               class 1 goes out. A_M and B_M are commands of
                               their own: from the failing beat to the end of its
                               field the beats carry zeros with no strobes, a
                               later field goes out refreshed or with no strobes,
                               and memory holds the refreshed pair where it went
                               out and the input pair elsewhere. A pair beat
                               with a strobe clear counts as the failing one
test-top-rules-keep-pair       "A pair that is not complementary raises the alarm
                               and keeps memory, so no single upset of them
                               writes zeros or an unchecked result over a pair
                               area or a destination" (Private operations). Each
                               rail of the keep pairs of the write command, the
                               burst reader and the last register before the
                               write data, flipped while the refreshed pair of an
                               RSA_PRIVATE_CRT job with an inline key goes out:
                               GATE, FAULT, zeros over the destination, no pair
                               beat with a strobe other than the refreshed pair,
                               and every pair beat in memory old or refreshed
test-top-rules-pair-cut        "A write error on the pair area itself comes back
                               after the pair's beats have gone out with their
                               strobes, so memory holds the refreshed pair except
                               in the failed burst, and the job posts WRITE_BUS.
                               A pair area whose write is cut short by a fault,
                               an abort or a write error is therefore left partly
                               old and partly new" (Private operations), and the
                               engine abort row of Ordering and contention. The
                               key block sits so that a page boundary splits the
                               pair into two bursts. A ring abort and an engine
                               abort after the first pair beat, with the write
                               channel slowed, and SLVERR and DECERR on each
                               burst: the code, the pair area beat by beat, no
                               strobed pair beat other than the refreshed pair,
                               and the destination
test-top-rules-span            "Cause SPAN is raised by a done before or after
                               its due cycle, ..., by a done of the sequencer
                               that does not run the job, by a done while no job
                               runs, and by a validator start while the previous
                               job's sequencer done is still due" (Reset,
                               zeroization and interrupts). An early done of the
                               validator, of the exponent sequencer and of its
                               private program, a done while a job fills and
                               while none is in flight, a done of the ECC
                               sequencer in an RSA_PUBLIC job and of the exponent
                               sequencer in an X25519 job, and the running job's
                               table entry moved from its sequencer to its drain
                               so that the prefetched job's validator starts: the
                               watchdog's SPAN fault, the alarm before the
                               sequencer done is due with cause SPAN (or a lower
                               cause raised in the same cycle), FAULT and zeros
                               for every job in flight
============================== ===================================================

Where the specification leaves a point open, these tests take every outcome
it allows, each whole:

* A ring abort that arrives while a released job writes its pair may leave
  the job alone (OK, the result and the refreshed pair) or end it with
  ABORTED and zeros over its destination.
* After an engine abort or a write error on the pair area, the destination
  may hold the result or zeros.
* A lower cause raised in the same cycle as SPAN is reported in its place, so
  a done of the other sequencer passes with that cause when the watchdog's
  SPAN fault rose one cycle ahead of the alarm.

Alarm, zeroization and key port rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run on the fault-injection build, one or more rounds each, and
raise the alarm with the parity upset of ring 0's base register from
``dv/tests/cases/fault_points.txt`` (cause PARITY). Each runs in a few
seconds in ``make test``, except ``rules-alarm-read-register-wide``, which
takes about a minute and runs in ``make test-long``. A register write counts
as requested in the cycle of its write response, since the slave changes
nothing before it answers.

============================== ================================================
Target                         Rule (section of the specification) and check
============================== ================================================
rules-monitor-refault          "A fault of the fault monitor's own state after
                               the alarm zeroizes the stores again" and "The
                               alarm ... stays high until reset" (Reset,
                               zeroization and interrupts). After the alarm's
                               zeroization a bit is set in words of the key
                               store, the operand memory and the multipliers,
                               then bit 0 of one rail of the monitor (alarm,
                               zeroize, hold and cause, true and complement) is
                               flipped. ``alarm`` must stay high in every
                               cycle, ``alarm_cause`` must keep the first cause
                               unless a cause rail was flipped, every store of
                               ``zeroize_probes.txt`` must read zero 2,100
                               cycles after the flip, every slot must read
                               empty with its generation advanced once more,
                               and ``s_key_ready``, high before the flip, may
                               rise again only with the zeroize and the key
                               store sweeps idle and every store zero. A round
                               without a flip shows that the set words stay set
rules-monitor-refault-during   The same with each rail flipped 1,000 cycles
                               into the alarm's zeroization, after bits were
                               set in words of the key store and the operand
                               memory that its sweeps had passed. The stores
                               must read zero 2,100 cycles after the flip, so
                               the zeroization must start again
rules-cause-order              "When faults of several causes arrive in one
                               cycle, the lowest code is reported" (Reset,
                               zeroization and interrupts). In an RSA_PUBLIC
                               job of class 1, the exponent sequencer's state
                               complement (STATE) with the parity upset, its
                               up-counter (COUNTER) with the parity upset, the
                               descriptor fetch's state complement with the
                               up-counter, and the first three together. Runs
                               of each upset alone give the cycle in which its
                               fault reaches the monitor, and the upsets are
                               then timed to arrive in one cycle. The alarm
                               must then rise in that cycle with the lowest
                               cause. With the higher cause one cycle ahead,
                               its cause must be kept
rules-rewrite-timing           "Once the zeroization has ended and the master
                               is idle, each job that holds an operand bank
                               writes zeros over its whole destination" (Reset,
                               zeroization and interrupts). The alarm meets an
                               RSA_PUBLIC job of class 4 at its first result
                               beat, or in its fill with reads outstanding. The
                               fault monitor's zeroize must fall within 2,100
                               cycles of the alarm, the first write address of
                               the zeros must be valid only after it has fallen
                               and after the last read or write response, every
                               store of the probe list must read zero then, and
                               the destination must end as zeros with the job's
                               FAULT record. Two of the rounds hold every write
                               response, or every read beat, from the alarm
                               until 400 cycles after the zeroization bound, so
                               that the master is the later of the two
rules-fault-abort              "When a job meets several causes, the code
                               reported is the first in this order: FAULT,
                               ABORTED, ..." (Error codes). The alarm 200
                               cycles into a ring abort of a running RSA_PUBLIC
                               job of class 4 with a job prefetched and two
                               descriptors queued, after which both fetched
                               jobs must post FAULT. The alarm 1 and about 200
                               cycles into an engine abort of the same pair of
                               jobs, after which no job may post ABORTED, and a
                               job that posts must post FAULT
rules-key-ready                "The key port holds ``s_key_ready`` low until
                               every zeroization is complete" (Zeroization),
                               after SLOT_ZEROIZE of slot 1 followed by slots 2
                               and 5, after an engine abort with every slot
                               loaded and after the alarm. ``s_key_ready`` must
                               be low from the cycle after the request (and in
                               the cycle the alarm rises), and in the first
                               cycle it is high again every slot the requests
                               named must read zero over its 512 words, no key
                               store sweep may be active and, after the alarm,
                               every store of the probe list must read zero
                               with the monitor's zeroize low. A key load
                               offered from the request on must then complete
rules-alarm-read-register      "On the alarm the engine ... zeroizes these
                               stores: ... and the SRAM read registers.
                               Zeroization starts in the cycle the alarm rises
                               and ends within 2,100 cycles" (Reset,
                               zeroization and interrupts). Slots 1 and 6 hold
                               RSA keys of class 1, the last word of every slot
                               holds data, as the last word of a class 8 key's
                               shadow B_M does, and so does the last word of
                               each operand bank. Every slot and every store of
                               the probe list, the SRAM read registers
                               included, must read zero 2,100 cycles after the
                               alarm
rules-alarm-read-register-wide The same with real data, outside ``make test``.
                               Slots 0 to 3 hold one RSA key of class 8, and a
                               passed job on slot 3 fills its shadow pair bank
                               up to the slot's last word, the last word that
                               the sweep of its RAM passes
rules-slot-bounds              "Its storage, including the shadow pair, is
                               overwritten with zeros ... within 2,100 cycles
                               of the request ... when it comes from an engine
                               abort ... and within 2,612 cycles when it comes
                               from SLOT_ZEROIZE" (Zeroization). RSA keys of
                               class 1 in every slot, and a passed job on one
                               slot of each group, so that both its pair banks
                               hold a pair. The requests are SLOT_ZEROIZE of
                               slots 0 to 2 and then slot 3, which waits for
                               three sweeps, SLOT_ZEROIZE of slots 5 and 6 and
                               then 7 as a job on slot 4 copies its key,
                               SLOT_ZEROIZE of slots 0 to 2 as a class 8 job on
                               slot 3 copies its key, and an engine abort with
                               a slot job in its sequencer. The sweeps must
                               give way to each key copy at least once. A bit
                               is set in the last word of each slot, so that
                               only a sweep over the whole slot clears it. Each
                               slot's 512 words must be non-zero in the key
                               fields and in each filled pair bank before its
                               request and zero at its bound, and the class 1
                               job beside the sweeps must pass
============================== ================================================

The key store RAM is read through the probes of ``zeroize_probes.txt``, slot
s at words 512 (s mod 4) to 512 (s mod 4) + 511 of the RAM of its group, the
pair banks at words 256 and 384 of the slot (``rpk_defs.vh``). The tests read
the specification as follows where it leaves a point open:

* A job prefetched when its ring is aborted, and still in flight when the
  alarm rises, holds an operand bank but never started. It may write zeros
  over its whole destination, as a job that holds a bank at the alarm, or
  nothing, as a job that never started because its ring was aborted. It
  posts FAULT either way. A descriptor never fetched may post ABORTED or
  nothing.
* A job that an engine abort has dropped before the alarm rises is no longer
  in flight and posts nothing.
* An upset of the cause rails themselves may change ``alarm_cause``.

Alarm against a completion record
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These targets run on the fault-injection build and raise the alarm with the
same parity upset, one run from a fresh reset for each cycle of the alarm.
The job is RSA_PUBLIC of class 1 or one with an undefined opcode
(BAD_OPCODE), alone on ring 0 with the IRQ flag set. Each job runs with the
memory free, with ``m_axi_wready`` held low for 12 cycles from the record's
write address, and with the write response held for 12 cycles after the
record's beat. A run of each without the alarm must pass and gives the
cycles of the record's address, which must come at the model's span, of its
beat and of its response. ``test-top-alarm-record`` takes about 90 seconds
and ``test-top-alarm-record-sent`` about 20.

============================== ================================================
Target                         Rule (section of the specification) and check
============================== ================================================
test-top-alarm-record          "A completion record that the AXI4 master has
                               taken but not yet seen answered when the alarm
                               rises is flushed like every other write after
                               the alarm. Its beat, if it had not been
                               presented, goes out with every strobe clear,
                               and its job is counted as CPL_BUS and posts no
                               FAULT record. A record whose beat was already
                               presented or taken is written and counts under
                               its own code" (Error codes). The alarm rises in
                               each cycle from four before the record's
                               address to six after its response. The error
                               counters must name the outcome that the cycle
                               gives: a FAULT record or CPL_BUS before the
                               address, CPL_BUS from the address until the
                               beat is presented, and the own code once the
                               beat is presented at the rise or has gone out
                               before it. TAIL must read 1 and IRQ_STATUS must
                               match the outcome. A record beat after the
                               alarm must carry zeros with no strobes, except
                               the beat presented when it rose and the FAULT
                               record, whose address must follow the fall of
                               the monitor's zeroize, and the record area must
                               hold what the strobed beats wrote, the
                               placeholder when the record counts as CPL_BUS.
                               The alarm and its cause must show on the port
                               and in ALARM and STATUS with DMA_IDLE, no
                               request may be on the bus in the last 200
                               cycles, a descriptor rung after the alarm must
                               not be fetched, and the destination must keep
                               the result
test-top-alarm-record-sent     The same rule and checks for the cycles from
                               the first cycle of the record's beat to the
                               cycle before its response, where the beat is
                               presented or out and the record must count
                               under its own code
============================== ================================================

The master holds the record from the first cycle of its write address at the
latest, and the cycle in which it takes the record before that is not
specified, so before the address both a FAULT record and CPL_BUS are taken.
DONE is not required for a record counted as CPL_BUS.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, two at a time,
each under a wall-clock limit of 900 seconds, and prints one line a proof with
its result. A proof passes only on its own PASS status. A time-out, an error or
an induction step that does not close is a failure. Every proof is unbounded,
by k-induction with the smtbmc engine and Yices or by property-directed
reachability with ``abc pdr``, and the whole run takes about two CPU-minutes.

Each proof reads the shipped RTL modules into a harness that drives their
inputs freely, with reset in the first cycle and the assumptions listed
below. The harnesses write every property as an immediate assertion, which is
what the proof flow accepts. The same properties are written again as
concurrent assertions in bound checkers, which the top-level builds compile
from ``dv/checkers``, so they run in every top-level test in Verilator and in
the team simulator. Each harness assumption that the design itself must keep
is one of those checked assertions as well.

============== ===================== =================================== ===========
Proof          Modules               Environment                         Engine
============== ===================== =================================== ===========
gate_decision  ``rpk_job_release``   Every input free                    k-induction
gate_beats     ``rpk_dma_wr_data``,  A job chosen during reset whose     PDR
               ``rpk_release_gate``, words all carry the field kind pair
               ``rpk_fifo``,         and a gate pair that is not OPEN,
               ``rpk_dma_unpack``,   every other input free, the slave's
               SECDED coders         ready included
order          ``rpk_job_ctrl`` and  A claim only for a free slot, a     PDR
               its submodules,       record response only for an
               ``rpk_cpl``           outstanding record write and oldest
                                     first
zeroize_opmem  ``rpk_opmem``         SRAM macros cut, their outputs free k-induction
zeroize_keys   ``rpk_keystore_mem``  SRAM macros cut, no access write    k-induction
                                     into a slot that is being cleared,
                                     no erase while the store is busy
zeroize_fault  ``rpk_fault_mon``     Fault flags and the stores' busy    PDR
                                     flag free
============== ===================== =================================== ===========

All six pass, unbounded, in ``make formal``.

The properties are these.

* gate_decision: the release pair is OPEN only when the code is OK and the
  job has no fault, abort, read error, validator error, key error, entropy
  stall or failure, poison or sequencer error, and the sequencer's own pair
  is OPEN. The checker is ``rpk_release_props_chk``.
* gate_beats: a field beat presented on the write channel behind a gate pair
  that is not OPEN carries zero data or no strobes, and so does every beat of
  the closed job, whatever flushes, zeroizes and backpressure come between.
  The checker is ``rpk_wr_gate_props_chk``.
* order: a claim never lands on a job whose record is not yet written,
  records leave in claim order, once each, with the ring and sequence number
  of their claim, and every record response counts exactly one completion of
  its ring in the next cycle, with no completion otherwise. An engine abort
  drops the jobs in flight, which post no record, and the proof starts over
  from it. The checkers are ``rpk_order_props_chk`` and
  ``rpk_cpl_props_chk``.
* zeroize_opmem: the round that follows reset or a rising zeroize ends within
  ``RPK_ZEROIZE_BOUND`` cycles, and when it ends a word of a bank, both chosen
  freely, was last written with zero. A zeroize that rises during a pass
  only moves the pass's end, so each round ends at the word before the one
  the sweep was at when its zeroize rose, 2,049 cycles after it at most.
* zeroize_keys: a slot's sweep after reset or after its forced request ends
  within ``RPK_SLOT_ZEROIZE_BOUND`` cycles (2,612), and when the request is
  met a word of the slot, chosen freely, was last written with zero. A
  request is met when the slot stops clearing, or earlier when a younger
  request for the whole RAM left a tail, at the word that the older one
  needed last. The worst
  case is a request that arrives as another sweep of its RAM starts, with the
  two other slots of that RAM pending as well, four sweeps of 512 words, two
  cycles and the ``RPK_KS_YIELD`` cycles (512) in which the sweep gives way
  to key reads of the RAM's other slots, 2,562 cycles in all, however many
  other requests arrive. Key reads are free in the harness, so the proof
  does not show the 2,100 cycles of an abort, alarm or reset, which rest on
  the key store taking no key command while every slot clears.
* zeroize_fault: the first fault raises the alarm and the zeroize in the
  next cycle, the alarm always carries a cause, and the zeroize stays high
  while any store is busy and for at most three cycles after the last one is
  idle. The checker is ``rpk_fault_zeroize_chk``, and those of the two stores
  are ``rpk_opmem_zeroize_chk`` and ``rpk_keystore_zeroize_chk``.

The two store proofs close by induction on invariants asserted in their
harnesses. For the operand memory, the cycle count since the request is at
most the sweep address plus one, and every word below the sweep address
reads zero. For the key store, the count plus the cycles still needed, the
rest of the current sweep and 512 for each slot between the current one and
the watched slot, plus the cycles the RAM may still give way, is at most
2,562, a pending slot is a forced one, and the current slot is never pending
again.

The zeroization bound of the specification follows from these proofs. The
alarm and the zeroize rise in the same cycle. The operand memory is zero
2,050 cycles later and every key slot at most 2,562 cycles later when key
reads go on, and the fault monitor holds the zeroize
until the stores report idle. The key store turns the rising zeroize into
every slot's request in the same cycle, in logic outside the proof. The
proofs do not cover the DMA beat buffers,
whose last stage clears once a beat already presented is accepted, the
multiplier stores, the field register file and the entropy buffer, which
clear in the cycle of the zeroize, or the SRAM read registers. The fault
injection tests measure those.

The order proof starts at the claim. That the claims of one ring follow its
HEAD order is left to the top-level tests. The gate_beats proof starts at the
gate pair that the write command carries into ``rpk_dma_wr_data``. The copy
of the job's pair into that command is checked only by the top-level tests
and ``rpk_dma_chk``.

The operand-memory port of the arithmetic unit is not proved to serve one
client a cycle. The sequencers' programs rely on the fixed latencies of the
multipliers for some of their overlaps, so not every program entry that uses
the port waits for every other unit that can use it, and a proof would have
to carry the multipliers' timing. ``a_one_memory_client`` in
``rpk_arith_chk`` checks the rule in simulation.

Each concurrent property was seen to fire in a negative run, on copies of the
tree outside the repository with these deliberate test bugs planted in the
RTL: a release pair tied OPEN, a write gate that passes the data and strobes
of a closed field, a record with the other slot's sequence number, a lost and
an extra completion, a record tag that names the other slot, a descriptor
fetch that ignores a busy slot, both stores sweeping at half rate, an alarm
zeroize that starts a cycle late and never ends, and a key port that takes
words while a slot is cleared. The runs were ``rsa-malformed``, ``ordering``
and ``keys-fault`` in Verilator, and ``rsa-malformed`` and ``ordering`` in the
team simulator's build, where the write gate and claim checkers fired as well.
On the same copies every proof of ``make formal`` failed on the bugs planted
in its modules.

Welch t-test
------------

``make welch`` runs 2,000 RSA_PRIVATE_CRT jobs of class 1 on one key in slot
2, one job at a time on ring 0. Half of the jobs take one fixed message and
half take a fresh random message each, in an order drawn from the seed
(``WELCH_SEED``, 1 by default). The pair refresh, the message and exponent
blinding and the entropy port run as in service, and the DRBG model gives
fresh words. Every result is compared with OpenSSL and with the model, and
every span with the model, as in the other top-level tests.

The leakage probe ``dv/probes/rpk_leak_probe.sv`` is bound into both
multipliers of a separate build, ``$(BUILD)/welch``. It reads the registers
that the specification names for the leakage test:

=================== ===========================================================
Register            Contents
=================== ===========================================================
``op_x_reg``        X operand
``op_y_reg``        Y operand
``op_t_reg``        Operand fed to the tiles
``acc_sum_reg``     Accumulator sum
``acc_carry_reg``   Accumulator carry
=================== ===========================================================

Each cycle the probe adds the Hamming distance of each register to its value
in the previous cycle. The specification's probe section names no command
boundary, so the probe takes the issue and the end of each multiplier command
from the ``cmd_valid`` and ``done`` ports of ``rpk_mm``, paired in issue
order. An operation's sample is the sum over the cycles after its issue up to
and including its done. The samples of one job are the operations of both
multipliers in issue order, and the bench fails a job whose list of
multiplier, command, length and issue offset differs from the first job's.
A class 1 job has 764 operations. 53 of them, all LOAD or LOADW, change none
of the probed registers.

``dv/top/welch_t.py`` computes Welch's t between the fixed and the random
traces at every operation index. An index where both classes are one and the
same constant gets t = 0, and one where they are different constants gets an
unbounded t. The script prints the largest ``|t|`` with its index and
operation, the ten largest, and the largest over the ladder steps. Before it
reads the traces it checks itself on generated data, where equal classes must
stay below 4.5 and a planted difference at one index must cross it. A missing or
repeated job, a trace of another length, a class count other than half, a
negative sum or a trace without any register change fails the run.

The campaign runs as six processes (``WELCH_SHARDS``), each taking a range
of job indices of the same order, with the same key and fixed message. Each
process loads the key with a blinding pair of its own, and seeds the DRBG
model, the key loader and its placement of the fields from the seed and its
first index. All processes start from the random register state of the
campaign seed.

``make welch-negative`` runs the same campaign on a copy of the RTL made by
``dv/top/welch_blinding_off.sh`` from ``dv/top/welch_blinding_off.tsv``.
These are deliberate test bugs, applied to the copy only:

==== ===========================================================================
Row  Change in the RSA_PRIVATE_CRT program of ``rpk_expseq_prog.v``
==== ===========================================================================
B1   The message, not m A, is the input of both CRT ladders
B2   d_p is blinded with the constant 1 in place of the entropy word
B3   d_q is blinded with the constant 1 in place of the entropy word
B4   MM0 unblinds with R mod N, the Montgomery one, in place of B_M'
B5   MM1 unblinds with R mod N in place of B_M'
==== ===========================================================================

Results, spans and checks stay right on the copy, so only the blinding
differs. The target passes when the largest ``|t|`` reaches 4.5.

``test-top-welch-short``, part of ``make test-long``, runs 40 jobs of the
same campaign in one process and applies every check of the analysis, but
does not judge ``|t|``. It needs the campaign's own build, so it stays
outside ``make ci`` with the campaign.

The figures of the last runs of both campaigns are in ``results.rst``.

Fault-injection campaign
------------------------

``make faults`` injects 5,000 single-bit upsets into the datapath and
sequencer registers during private operations and classifies each by what
the job wrote and posted. The harness is ``dv/top/faults.cpp`` on the
top-level bench, built into ``$(BUILD)/faults`` with the simulator's VPI.
The configuration file ``dv/top/faults.vlt`` makes the ``*_reg`` registers
of the modules in scope public, so the ordinary build keeps its speed. This
build leaves out the bound checkers and ``--assert``, because a failed
assertion would stop the process that holds the other upsets. The upset is
the testbench's own: it reads the register with ``vpi_get_value``, inverts
one bit and writes it back with ``vpi_put_value``. The RTL has no switch for
it.

Registers and draw
~~~~~~~~~~~~~~~~~~

At start the harness walks the built model's scope table and takes every
public register whose name ends in ``_reg`` under the scopes below. Each
word of an unpacked array and each generated copy of a register counts as
one register. The unit of a register is the first row its path matches.

======================== ==================================================== =========
Unit                     Scope                                                Registers
======================== ==================================================== =========
MM0, MM1                 ``u_arith.u_mm0``, ``u_arith.u_mm1``                 829 each
Arithmetic               the rest of ``u_arith``: operand routes, lanes       203
                         and constant unit of the modular arithmetic unit
Field register file      ``u_ecc.u_frf``                                      260
ECC sequencer            the rest of ``u_ecc``                                66
Exponentiation sequencer ``u_expseq``                                         76
Validator                ``u_validator``                                      14
Release gate             ``gate_reg`` and ``gate_n_reg`` of                   11
                         ``u_job.u_table``, and the ``w_gate``,
                         ``w_kind``, ``w_keep``, ``fault_gate`` and
                         ``gate_fault`` registers of ``u_dma.u_wr.u_data``
DMA data path            the rest of ``u_dma.u_wr.u_data``, the beat FIFO     54
                         of ``u_dma.u_rd`` and its ``pk_`` and ``rdd_``
                         registers
======================== ==================================================== =========

The run prints how many public registers fall outside these scopes (57: the
command, address, field and response registers of the DMA's read side, and
the FIFOs of the entropy buffer and of the DMA's other queues), and none of them is
drawn. The operand memory and the key store are SRAM macros with SECDED,
not registers, and the job controller, descriptor unit, register file, key
store and fault monitor are outside the requirement's list.

Upset i takes a generator seeded from the run's seed and i. It draws the job
kind by weight, then one register with equal weight for every register,
one bit of it with equal weight, and a point of the job's span from t0 (the
descriptor read) to the completion.

============================== ====== =========
Job kind                       Weight Span
============================== ====== =========
RSA_PRIVATE_CRT, class 1       48.0%  15,466
DH_MODEXP, class 1             30.0%  37,564
X25519                         6.0%   108,534
ECDH P-256                     6.0%   137,927
ECDSA_SIGN P-256               6.0%   146,703
ECDH P-384                     2.4%   274,844
ECDH P-521                     1.6%   529,759
============================== ====== =========

The weights favour the short jobs to keep the cost of the run down. Every job
has an inline key, and its inputs and key are made once per kind from the
seed.

Runs and verdicts
~~~~~~~~~~~~~~~~~

Each job kind runs in rounds of ten upsets. A round builds a fresh bench
with the bench seed, so the engine's random initial state, the memory
latencies and the DRBG words are the same in every round of the kind. It
places the job, and when the descriptor is fetched it takes the model's
prediction of the destination and pair area, and checks it against OpenSSL
(c^d mod N, g^x mod P, x(d Q), X25519, or ``ECDSA_do_verify`` of r and s).
It then runs the fault-free job and forks the process at the cycle of each
upset. The child flips the bit and runs the job to its completion, or to the
rest of the span plus 60,000 cycles. The parent runs on and must end with the
predicted outputs and no check of the bench failing, so every round also
checks the fault-free run against the model and OpenSSL.

========== ================================================================
Verdict    Outcome of the upset
========== ================================================================
Unchanged  OK, with the destination fields and the pair area equal to the
           fault-free run
Detected   An error code (FAULT after the alarm, or a check's code), zeros
           in every destination byte, and the pair area as before the job,
           or FAULT with the destination fields and the pair area equal to
           the fault-free run when the alarm rose after the job had given up
           its operand bank
Missed     OK with another destination or pair, an error with a non-zero
           destination byte or a changed pair area, or no completion within
           the bound (a hang, which is never a detection)
========== ================================================================

The second kind of detection is the specified end of a job that has given up
its operand bank when the alarm rises (see "Reset, zeroization and
interrupts" in the interface specification). The fault is flagged and no
wrong data is left, so it counts as detected. The cycles of the alarm's rise
and of the last response are the bench's own, and the alarm cause column of
the lists is the bench's sample of ``alarm_cause``.

The figure is the detected upsets over those that changed the outcome
(detected and missed), against the requirement's 99.5%. Each process writes
one line per upset to ``$(BUILD)/faults/seed-N/shard-M.tsv`` and prints each
miss with its register, bit, cycle from t0 and job. ``dv/top/faults_report.py``
merges the lists, prints every miss and the totals by unit and by job, and
fails when an upset is missing from the lists or the figure is below the
target. ``make faults FAULTS_SEED=N`` runs another seed.

``test-top-faults-short`` in ``make test-long``, which needs the campaign's
own build, checks the machinery in about ten seconds: 20 upsets on RSA_PRIVATE_CRT class 1, a flip of bit 0 of the
exponentiation sequencer's state register in the middle of the job, which
must not come out unchanged, and the verdicts of made-up outcomes (a changed
result byte with OK, zeros with CHECK_FAILED, FAULT with the result left and
no alarm, a hang, FAULT over the fault-free outputs with the alarm three
cycles after the last response (detected) and two cycles after it (missed),
the same with a changed result byte, and a changed pair after an error).

Results
~~~~~~~

The figures of both seeds, the tables by job and by unit, every miss and the
changes that followed are in ``results.rst``.

Directed upsets of the misses
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five targets repeat a campaign's miss at its register, bit and cycle, and
flip the same registers at other points of their jobs. Three repeat the
seed 2 misses of the place FIFO's count, of bit 1 of MM0's pending marks and
of MM0's quotient context. The fourth repeats a seed 1 miss of the campaign
run after the start count gained its complement, bit 1 of MM0's row
operation, and the fifth the seed 1 miss of the next run, bit 1 of the
exponentiation sequencer's unit register. They run on the fault-injection build of the key tests
(``$(BUILD)/top-fault``), one job a round with an inline key as in the
campaign, but with the bench's own inputs. The rows are read from
``dv/tests/cases/miss_upsets.txt``, and each names the job, the register and
bits, the cycle (counted from t0, from the sequencer start or from the
sequencer done), an optional register value that the flip then waits for,
and the code the job must post. Two more targets,
``test-top-upsets-eccjob`` and ``test-top-upsets-prog``, repeat the seed 2
miss of bit 2 of the ECC sequencer's scalar word count in a P-256
ECDSA_SIGN job and upset the program table of the exponentiation
sequencer. A register keeps its flipped bits. A net of logic (a name that
does not end in ``_reg``, forceable in ``dv/top/keys_fault.vlt``) is forced
to its flipped value across one clock edge and then released, as a
transient of its driver. An arm condition may join several register values
with commas, all of which must hold in one cycle. The signature of a sign
job is checked with OpenSSL's verify against the public point.

A round checks the model's fault-free result against OpenSSL when the
descriptor is fetched, flips the bits, and then requires the row's code,
the alarm with the row's cause for FAULT and no alarm otherwise, zeros over
the destination and an unchanged pair area. A job that posts nothing within
the rest of its schedule, four zeroization bounds and 20,000 cycles is a hang
and fails the round. The bound checkers are turned off from the flip to the
next reset, because the flipped register breaks the invariants they hold.
A flip must come after the end of the fill, since a job that the alarm meets
earlier may hold no operand bank and then writes nothing to its destination.

======================== =========================================== =========
Target                   Rows                                        Outcome
======================== =========================================== =========
test-top-upsets-place    RSA_PRIVATE_CRT class 1: the campaign's     FAULT,
                         flip (count bit 3 at t0 + 9,612, in         COUNTER
                         mid-ladder), the count raised from 0 in
                         mid-ladder, and in the drain the count
                         raised from 1 to 3 and to 9 and lowered
                         from 1 and from 2 to 0, the read pointer
                         moved by one and four entries, the write
                         pointer by one and two, and one voted copy
                         each of the count and both pointers
test-top-upsets-pending  The campaign's flip (bit 1 at t0 + 31,369   FAULT,
                         of DH_MODEXP class 1), bits 1 and 0 at the  CMD
                         first, a middle and the last step of the
                         DH ladder and of the RSA_PRIVATE_CRT
                         ladder, and bit 1 cleared while its load
                         waits in P-256 ECDH
test-top-upsets-quotient The campaign's flip (bit 0 at t0 + 90,980   FAULT,
                         of X25519), and flips early, in the middle  COUNTER
                         and late in the X25519 inversion and in the
                         P-256 ECDH ladder, each in a cycle in which
                         the first quotient stage is valid
test-top-upsets-rowop    The campaign's flip (bit 1 of MM0's row     FAULT,
                         operation at t0 + 31,291 of DH_MODEXP       CMD
                         class 1), the row operation at the first,
                         a middle and the last DH ladder step, bits
                         0 and 2, each stage's operation and
                         write-back cycle and their complements,
                         a step of MM1, the pair refresh, the
                         ladder pair out, the unblinding and the
                         conversion out on both multipliers, and
                         the row operation in the RSA_PRIVATE_CRT
                         ladder and unblinding and the P-256 ECDH
                         ladder
test-top-upsets-cmd      The campaign's flip (bit 1 of the           FAULT,
                         exponentiation sequencer's unit register    STATE
                         at t0 + 11,056 of DH_MODEXP class 1, on
                         seed 4), and in RSA_PRIVATE_CRT class 1
                         the length of a squaring, the operation of
                         the reduced message's product out, the
                         store selects of a ladder setup load, the
                         skip and the unit of MM0's ladder step, the
                         destination of the Garner product, the swap
                         select of a check-ladder step, the
                         complement of the unblinding product's unit
                         and the check slot of the last lane command
test-top-upsets-eccjob   P-256 ECDSA_SIGN: the campaign's flip (bit  FAULT,
                         2 of the ECC sequencer's scalar word count  STATE
                         at t0 + 66,679, late in the nonce ladder),
                         the same count at seq + 20, the field word
                         count in the ladder, the complements of
                         the scalar word count and of the pair
                         period, the sign flag of the codes and the
                         kind of the last probe
test-top-upsets-prog     The exponentiation sequencer's table        FAULT,
                         output at the fetch of the RSA_PRIVATE_CRT  STATE
                         ladder step (a unit bit) and of a ladder
                         setup load (an address bit), and of the DH
                         ladder step (its parity bit), and a bit of
                         the table's address at the fetch of each
                         ladder step
======================== =========================================== =========

On the design before the job parameters gained their complements the
campaign's row of ``test-top-upsets-eccjob`` ended OK with a wrong
signature and no alarm, the early flip of the scalar word count ended in
FAULT with cause COUNTER and the flip of the field word count with cause
CMD. Before the table gained its parity, the table output rows ended in
FAULT with cause SPAN (the unit) and in CHECK_FAILED without the alarm (the
address base), and both address rows in FAULT with cause COUNTER.

The campaign's miss in ``test-top-upsets-cmd`` needs the dropped ladder
step's swap bit clear, so its target runs on seed 4, whose first DH job
gives that bit as the campaign's job did. On the design before the fetched
fields gained their complements the flip ended OK with a wrong result on
seeds 4 and 5 and CHECK_FAILED on seeds 1 to 3. The target takes about 13
CPU-seconds.

The DMA's command fields, the read packer's field state and marks, the write
reader's field state and the engine abort register are upset by
``make test-top-dma-upsets-read``, ``-pack``, ``-write``, ``-strobes`` and
``-abort``, from the rows of ``dv/tests/cases/dma_upsets.txt``, on the same
build. The jobs are RSA_PUBLIC of class 1, with SLVERR on a message beat or
DECERR on a modulus beat for the rows that turn a bus error into OK, and each
row ends in FAULT with cause COUNTER or STATE, or in the job's own error, with
the destination zeroed. The abort rows clear the engine abort during an
abort and check that no beat with a strobe leaves between the upset and the
alarm. ``test-top-dma-upsets-p521`` moves the strobes of the last beat of a
P-521 ECDH result by a byte count upset and stays in ``make test-long``. On
the design before the copies, the read command and packer rows ended OK with
a wrong result or a false READ_BUS, the cleared error marks turned SLVERR and
DECERR into OK, a cleared strobe count and the P-521 byte count posted OK
with wrong strobes, and the abort upset in its first cycle let one beat with
data out.

``make test-top-dma-upsets-records`` upsets the record registers of the
write command and of the burst being read, the command's kind and the kind
of the burst being read, while the result's command or burst is held, and
each row must end in FAULT with a zeroed destination. On the design before
their copies the two record upsets ended OK with no alarm, and the kind of
the command or of the burst turned a record ended INTEGRITY with no alarm
and the destination's beats not written once each. ``make test-top-dma-upsets-counts`` upsets each voted
counter of both directions (beats and bursts of the command being split,
bursts outstanding, write address credits, write responses and read bursts
received) and the response counts of the fill and the drain. Each of these
counters is voted, so each row ends in FAULT with cause COUNTER and a
zeroed destination.

The job controller's order pointers, slot fields, operand bank marks, fill
and drain marks and record fields are upset by ``make
test-top-job-upsets-order``, ``-slot``, ``-marks`` and ``-record``, from the
rows of ``dv/tests/cases/job_upsets.txt``, on the same build. Two or three RSA_PUBLIC jobs of class 2 are queued on one ring,
and each flip goes into the run of the first, most in the middle of its
sequencer while the second waits filled. Each row must end in FAULT with
cause STATE, the first job's destination zeroed (or kept, where the alarm
comes after its last output response), a FAULT record from every job fetched
before the alarm and no stray write. On the design before the copies, the
running job's operand bank posted OK over zeros, and the record turn sent a
one-beat write outside every job's fields and left the second job without a
record. The claim pointer, the scrub mark, the drain's issued mark and a held
read command hung the queue. The executing slot raised SPAN 2,120 cycles
later, and a slot's bank or bank mark and a bank's busy mark raised CMD after
more than 2,000 cycles. A dirty mark turned the waiting job into BAD_MODULUS,
the drain's error and rewrite marks posted OK over zeros, and the error marks
of the table and the fill turned OK into the error they name. The oldest
slot, the scrub's bank and length, the entropy and live marks and the drain's
early mark changed no outcome in these queues.

Multiplier 0 holds no pending mark in DH_MODEXP or RSA_PRIVATE_CRT, so each
flip there sets a mark while no load waits, as the campaign's did. A
quotient context flipped while its stage is valid sends that row's
quotient to the other context's product, whose dropped low word is then not
zero. The targets take about 32 (place), 32 (pending), 78 (quotient) and
79 (rowop) CPU-seconds each in ``make test-top-upsets-place``, ``make
test-top-upsets-pending``, ``make test-top-upsets-quotient`` and ``make
test-top-upsets-rowop``.

Coverage
--------

Every Verilator test model is built once, with line coverage and the cover
points compiled in, and ``make test`` runs on those builds. Each run writes
its counts into a folder of its own under ``build/coverage/data``, and
``make coverage`` merges them with ``verilator_coverage`` and reports line
and branch coverage of the shipped RTL (``rtl/*.v``) per unit and in total.
It runs no test itself, so it follows ``make test`` inside ``make ci``. The
target is 90% of lines and 90% of branches. Branches are the branch points
of Verilator's lcov output, the two arms of every ``if`` and ``?:``, and the
arms of every ``case``. ``dv/coverage/units.tsv`` assigns each RTL file to
its unit. ``make coverage`` fails when a test target left no data, when the
total misses the target, when a cover point is missed, and when a shipped
file is compiled by no coverage model. The compiled files are read from the
simulator's file list of each coverage build (``V*__verFiles.dat``). A file
that is compiled but holds continuous assignments alone has no line point,
and the report names it on a ``NO-POINTS`` line (``rpk_cmd_mux.v``,
``rpk_dma_window.v``, ``rpk_mm_rows.v``, ``rpk_mm_tiles.v`` and
``rpk_mul16.v``).

Exclusions sit in ``dv/coverage/exclusions.tsv`` alone, one source line
each with its reason, and an exclusion that matches no coverage point fails
the report. The macro models in ``rtl/macros`` are simulation stand-ins for
the PDK's RAMs and are not counted. The uncovered points of the last run are
listed in ``build/coverage/holes.txt``.

A make rule that builds a Verilator test model adds ``$(call
cover_flags,TOP)``, with TOP the model's top module, to the Verilator command
and ``$(COVER_DEPS)`` to the model's prerequisites. A top-level case joins
``TOP_CASES`` and runs on ``$(TOP_BIN)``, which already has both. A test
target that runs no such model is added to ``COVERAGE_NONE``, so that the
report does not wait for its data.

The cover points are named cover properties in the bound modules of
``dv/coverage/rpk_*_cov.sv``, and the report gives each as hit or missed,
counted over every test model that contains its unit.

============================= ===============================================
Cover point                   Condition
============================= ===============================================
c_done_rsa_public,            The exponent sequencer ends a job of each of
c_done_rsa_crt,               its opcodes
c_done_dh_modexp
c_done_ecdsa_sign,            The ECC sequencer ends a job of each of its
c_done_ecdsa_verify,          opcodes
c_done_ecdh, c_done_x25519
c_code_*                      A completion record posts each code it can
                              carry, all but UNSUPPORTED, which no defined
                              opcode ends with, and CPL_BUS, which is counted
                              in a register
c_ring_abort, c_engine_abort  A ring abort clears its ring, an engine abort
c_read_slverr,                SLVERR and DECERR on a read beat and on a write
c_read_decerr,                response of the master
c_write_slverr,
c_write_decerr
c_read_address_stall,         Backpressure on the read address, the write
c_write_data_stall,           data, the register read data and the entropy
c_register_read_stall,        input
c_entropy_backpressure
c_irq, c_alarm                An interrupt line and the alarm are raised
c_final_keep,                 Both outcomes of the multiplier's final
c_final_subtract              subtraction: z kept on a final borrow, z - N
                              taken otherwise
c_ladder_swap, c_ladder_keep  A LADDER command with and without the swap
c_entropy_reserve,            The entropy buffer takes a reservation, a
c_entropy_cancel,             cancel, a stall at the bound and a zeroize
c_entropy_stall,
c_entropy_zeroize
c_key_load_done,              A key load completes, the key port waits, a
c_key_load_stall,             slot and every slot are zeroized, a load
c_key_zeroize_slot,           fails, and a blinding pair is committed and
c_key_zeroize_all,            dropped
c_key_error, c_pair_commit,
c_pair_drop
c_opmem_scrub,                The operand memory scrubs a bank, is zeroized,
c_opmem_zeroize,              corrects a single-bit error and reports an
c_opmem_corrected,            uncorrectable one
c_opmem_uncorrectable
c_fault_alarm,                The fault monitor raises the alarm, zeroizes,
c_fault_zeroize,              and sees a state, SECDED, swap-rail and span
c_fault_state, c_fault_ecc,   fault
c_fault_swap, c_fault_span
c_grant_ring0 to              The scheduler grants each ring
c_grant_ring3
============================= ===============================================

Mutants
-------

``dv/mutants/mutants.tsv`` holds the one-line RTL mutants, drawn with
``dv/mutants/draw.sh`` from a fixed seed, with the test that must catch each.
These are deliberate test bugs. ``dv/mutants/run.sh`` applies each to a copy
of the committed tree and runs its test there. A test target that only groups
other tests (``test-top-core``) is run one member at a time, and it stops at
the first member that fails. A shorter test named for the mutant in
``dv/mutants/first.tsv`` runs first, and the row's test runs only when that
one passes. The copies of one run share compiled objects whose compile
command and preprocessed source are unchanged, and a copy that needs an
object another copy is compiling waits for it, so the rows of one model
compile its unchanged files once. The first row of each model starts ahead
of the other rows, the top-level model's first, and a model's other rows
start after every first row. A build error or a time-out is reported as such and never counts as a
kill. The copies are built without coverage and at -O1.

A mutant with a folder under ``dv/mutants/proofs/`` is first proved
equivalent to the committed design there by ``prove.sh``. The folder holds
``ID.eqy``, and eqy proves it, with the scripts of that file reading the
unit from both trees. Only eqy's own PASS counts, and a failed, undecided
or timed-out run is no proof.

=== ============== ============================================ ===========
Row Unit           Why the mutant is equivalent                 Proof
=== ============== ============================================ ===========
M04 modarith       The constant unit's A address is loaded at   eqy
                   every accepted command and read only while a
                   command runs
M06 opmem          The scrub address is loaded with zero        eqy
                   whenever a scrub starts and used only while
                   one runs
M09 entropy        The stall timer is cleared with the          eqy
                   reservation, read only while one is held,
                   and loaded with one by every reservation
M18 sequencer      The true-rail exponent bits are loaded at    eqy
                   every public start, and the ladder is
                   reached only through such a start
M33 keystore       The wider zero padding of ``job_l`` is       eqy
                   truncated to its width on assignment
=== ============== ============================================ ===========

M33 differs from the design in no gate once Yosys has read it, and eqy
proves every partition of the key store combinationally, with the key
store's field and memory units as black boxes whose inputs it compares.

eqy matches registers by name and proves each partition from matched
values, so a register whose reset value differs must be left unmatched, and
the registers that guard its use must sit in its partition. M04's proof
reads the constant unit, gives every register its value after one reset
cycle as its initial value, and leaves the A address, the read address
formed from it, the phase register and the signals decoded from the phase
unmatched. Each partition that reads them then holds both copies of that
logic, and the sby strategy proves it from the reset state with ABC's pdr,
among them the partition of the port address. A proof of the constant unit
holds for the modular arithmetic unit, which instantiates it.

The proofs of M04, M06, M09 and M18 keep only the outputs in the fan-out of the
mutated register, found by Yosys in each tree. An output outside that
fan-out is driven by the same logic in both trees, so it needs no proof, and
the partitions that would hold the phase or state logic for those outputs
are not built. Each script stops when the register is missing or reaches no
output, so a renamed register cannot leave an empty proof. M06's script
turns the operand memory's RAM instances into ports, so both copies share
read data and their RAM inputs are compared, and it merges the partitions of
the scrub flags and both RAM addresses, because the scrub busy flag is also
an output and eqy would otherwise cut it. M18's partition of ``cmd_swap_t``
holds both copies of the public sequence's state and step registers.

M09's mutated register is a 12-bit counter that is equal in the two copies
only while the reservation flag is set. Its proof turns the entropy buffer
instance into ports, as M06's does with the RAMs, and leaves the timer and
the reservation flag unmatched. A matched flag would become a free input of
its partition, and a free flag could be raised while the two timers differ.
The partitions of every signal that reads the flag are merged into one.
pdr alone was still adding frames past the 1,300th after three minutes on
that partition and was stopped without a verdict. The sby strategy therefore
runs ABC's signal correspondence (``scorr``) ahead of pdr. It proves by induction from the reset state that the flag-gated timer
bits agree in both copies, which leaves every output of the partition
constant. ``M09.eqy`` was also run by hand against two copies that do
differ, one whose reservation loads the timer with the bound and one that
loads it with two. The first failed in the SAT strategy, and the second had
no verdict when it was stopped after 400 s, so neither passed.

M17 was equivalent until the validator gained its one-cycle ECC program,
which reports the modulus flag without running the modulus check. Its proof
was then removed, and its row names ``test-validator``, which runs ECC jobs
through the validator.

Rows leave the table only when their line is gone, and then move to
``dv/mutants/retired.tsv`` with the reason (M03, M29 and M30, whose lines went
when the constant unit was rebuilt and the job controller was split, M13 and
M11, whose lines went when the DMA's burst counters and then its read control
state were voted). Later
draws add rows for the key store (M31 to M34), the fault monitor (M35 to
M38), the constant unit (M39), the job drain (M40, M41), the ECC sequencer
(M42 to M44), its microcode (M45, M46), the field register file (M47,
M48), the span watchdog (M49 to M51) and, with seed 2612, the route's move
queue (M52, M53), the capture arms (M54), the multiplier controller (M55),
the ECC and exponentiation sequencers (M56, M57) and the DMA (M58, M59), and
ids keep counting over the
retired rows. M46 changes the ECDSA
signing program, so its row names ``test-top-ecdsa-sign``. The seven ECC
rows were run on their own when they were drawn and were all killed, M42 once
the ECC unit bench checked that no fault flag is high while zeroize or reset
is held, and M44 by the bench's cycle watchdog, which now ends the run.

``make mutants`` runs every row and fails unless each is killed, proved
equivalent or waived in ``dv/mutants/waivers.txt``. The last full run of all
52 rows, in a clean-clone run of ``make ci``, killed 47 and proved 5
equivalent (M04, M06, M09, M18 and M33) by eqy, with no waiver.
