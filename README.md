# Richmond-PKA

Richmond-PKA is a hardened public-key engine in Verilog-2005. Jobs arrive as
64-byte descriptors in four rings in system memory. The engine fetches them
and their operands over a 128-bit AXI4 master into a two-bank operand memory
with SECDED, runs them on two radix-2^64 Montgomery multipliers and a modular
arithmetic unit, and writes the result and a completion record back. A job's
cycle count depends only on its opcode and length class, and a job whose
checks fail writes zeros over its destination. This release runs RSA_PUBLIC,
RSA_PRIVATE_CRT, DH_MODEXP, ECDSA sign and verify and ECDH on P-256, P-384
and P-521, and X25519, with the key store and the fault monitor.

```
   s_axil ──► rpk_regs ──► ring_sched ──► rpk_desc ──► rpk_job_ctrl ──► rpk_cpl
                 ▲                                         │ grant, release
   s_key ──► rpk_keystore ◄──── key commands ──┐           │
                                               │   validator, expseq, rpk_ecc
   m_axi  ◄──► rpk_dma (rd, wr, pack, window, release gate)│ command port
                   │                                       ▼
                   ▼                      rpk_arith: MM0, MM1, modarith
               rpk_opmem (2 x 2048 x 72) ◄──►  (lanes, constant unit)
                                                  ▲ load, results
                                                  ▼
                                  rpk_ecc: sequencer, microcode, field
                                  register file, curve table
   s_entropy ─► rpk_entropy ──► LANE_ENT
   every unit's fault flags ──► rpk_fault_mon ──► alarm, alarm_cause, zeroize
```

## Features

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
  keep their SECDED bits up to that register.
- Operand memory of two banks of 2048 x 72 bits (ASAP7 fakeram7_2048x39
  macros behind a RAM wrapper) with SECDED.
- Two Montgomery multipliers (radix-2^64 FIOS, eight 64x64 lanes of 16x16
  tiles, dedicated quotient datapath, two interleaved contexts, branch-free
  final subtraction, masked ladder swap with a dual-rail mask). A product
  overlaps the tail of the one before it under a fixed issue rule, and
  results move between the multipliers over a crossbar.
- Modular arithmetic unit with two word-serial lanes, entropy words into the
  operand memory, and a constant unit (Newton W, R mod N and R^2 mod N for
  every odd modulus with a non-zero top word, word multiply-accumulate).
- RSA public operation from 512 to 4,096 bits.
- RSA CRT private operation from 512 to 4,096 bits with a slot or inline
  key: pair refresh and message blinding duplicated on both multipliers,
  exponents blinded with 64 fresh bits, both CRT ladders in parallel, Garner
  recombination, the checks s'^e = c' and A B^e = 1, duplicated unblinding.
- DH modular exponentiation with an inline key and its pair check.
- ECC complex: a sequencer running hand-written microcode (a ROM of 104-bit
  words with parity), a field register file of 32 registers of three 256-bit
  quads with two modular add/subtract lanes, a transfer unit and the loads
  and captures of both multipliers, and a generated table of curve
  constants.
- ECDH on P-256, P-384 and P-521 with range and on-curve checks of the peer
  point, the scalar range check, the scalar blinded as d + r n with 64 fresh
  bits, a random projective Z, a regular Montgomery ladder on projective
  points with the complete formulas for a = -3, Fermat inversion and the
  on-curve check of the result.
- X25519 with RFC 7748 clamping and little-endian fields, the scalar blinded
  by 8 r l l' so that twist and low-order inputs keep the RFC 7748 result, a
  random Z, the x-only ladder, the differential-addition relation check of
  the final pair and the all-zero check.
- ECDSA signing with a slot or inline key: the nonce from 64 extra DRBG bits
  reduced modulo n - 1, k G on the hardened ECDH ladder, k^-1 by Fermat
  beside the inversion of Z, the checks that k G lies on the curve and that
  s k = e + r d mod n with k, d and e read again from the operand memory, and
  BAD_NONCE for r or s of zero in the same cycles.
- ECDSA verification with range and on-curve checks of r, s and Q, u1 G +
  u2 Q on a fixed schedule with the complete formulas, and the completion
  code as its only output.
- Consumed exponent bits compared with a second read from SECDED storage, up
  and down loop counters, complemented state registers.
- Key store of eight write-only slots in SECDED macros, with load
  generations, a lock from key copy to job end, atomic pair write-back and
  zeroization by command, abort, alarm and reset. A slot's zeroization gives
  way to the key commands of the other slots in its RAM.
- Fault monitor with a sticky alarm and cause, zeroization of every store
  and FAULT completions for every job in flight.

The specification is [doc/interface.rst](doc/interface.rst), the internal
structure is in [doc/microarchitecture.rst](doc/microarchitecture.rst), and
the review findings are in [doc/design_review.rst](doc/design_review.rst).
The software view is [sw/rpk_regs.h](sw/rpk_regs.h).

## Building and testing

```
make ci
```

runs lint (Verilator `-Wall` and slang on each shipped build), elaboration
through the synthesizer's lint, every unit and top-level test, several at a
time, and the RTL mutants of `dv/mutants/mutants.tsv` (deliberate test bugs,
each applied to a copy of the tree), and ends with a `N passed, N failed`
line. `make lint`, `make test` and `make elab` run the parts, and `make
figures` prints the measured figures. Tool-specific commands live in
[tools/](tools/README.rst).

Longer runs sit outside `make ci`: `make test-ecc-long` (every ECC case of
the unit bench on every curve, about 15 minutes), `make test-frf-long`,
`make test-top-ecc-random-1` and `-2` (random ECC jobs in queues), `make
test-top-ecdsa-random-1` and `-2` (random ECDSA jobs in queues), `make
test-expseq-class2` (the sequencer's private cases at class 2), `make test-expseq-long` and `make
test-expseq-dh-long` (the sequencer at classes 3 to 8), `make
test-top-dh-classes-large` (DH at classes 6 to 8), `make
test-top-private-random-1` to `-4` (random private jobs in queues) and the
longer top-level run on the team simulator named in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured in simulation or synthesis by the make
target named with it. Spans run from the descriptor read address to the
completion write address with one job in flight, equal the specification's
formula, and are the same for every input of their class, valid or rejected.

| Class | Modulus | RSA_PUBLIC (`make rsa-public-cycles`) | RSA_PRIVATE_CRT (`make rsa-crt-cycles`) |
|---|---|---|---|
| 1 | 512 | 2,169 | 15,466 |
| 2 | 1,024 | 4,621 | 43,048 |
| 3 | 1,536 | 9,229 | 85,896 |
| 4 | 2,048 | 15,629 | 176,748 |
| 5 | 2,560 | 23,821 | 319,632 |
| 6 | 3,072 | 33,805 | 526,836 |
| 7 | 3,584 | 45,581 | 810,648 |
| 8 | 4,096 | 59,149 | 1,183,356 |

The RSA-2048 CRT private operation, with blinding and checks, takes 176,748
cycles against the requirement of at most 180,000.

DH_MODEXP (`make dh-cycles`): 37,564, 160,172, 492,768, 1,125,396,
2,156,360, 3,683,964 and 5,806,512 cycles for classes 1 to 7. The class-8
job stops on a checker assertion (see the known issues).

Montgomery multiplier (`make mm-figures`), against the plan's lines:

| Figure | Cycles | Plan |
|---|---|---|
| Quotient loop t_i to t_(i+1) | 5 | at most 6 |
| Dependent product at m=4 | 34 | about 30 |
| Pair period at m=4 (back-to-back MUL_OUT) | 24 | 24 |
| Ladder step at m=16 (two contexts and turnaround) | 143 | at most 144 |
| Turnaround at m=16 | 15 | at most 16 |
| Ladder step at m=32 | 527 | |
| Single product at m=64 | 2,062 | |

Constant unit with a real multiplier (`make modarith-figures`): W in 64
cycles for any modulus, R^2 mod N in 555, 1,369, 2,857, 4,921, 7,561,
10,777, 14,569 and 18,937 cycles for RSA classes 1 to 8, and in 301, 431,
634 and 301 cycles for the P-256, P-384, P-521 and Curve25519 primes. R mod N
takes 67m + 6 cycles (274 at m=4). The W and R^2 constants of p, q and N at
class 4, overlapped by a testbench schedule, take 5,867 cycles (`make
arith-figures`).

Synthesis of the multiplier alone at 400 MHz, ASAP7 slow corner (`make
synth-mm`): 361,395 cells, 53,407 um^2, and a worst setup slack of -76.8 ps
(a carry into the 128-bit product add of lane 1).

Synthesis of the whole instance at the same corner (`make synth`): 905,029
cells, of which 162,767 are registers, 159,824 um^2, and a worst setup slack
of -639.3 ps, on the final subtraction of MM0 (`u_fin.sub_index_reg` into
`d_b_reg`). The synthesizer reports the clock as out of reach for this build,
so it does not optimize the other paths to the clock either.

ECC spans with one job in flight (`make ecc-cycles`, equal to the model's
prediction for every input) and the sequencer's own figures (`make
ecc-step`):

| Job | Span | T_SEQ | Ladder steps | Cycles a step |
|---|---|---|---|---|
| ECDH P-256 | 137,927 | 137,646 | 320 | 387 |
| ECDH P-384 | 274,844 | 274,555 | 448 | 534 |
| ECDH P-521 | 529,759 | 529,454 | 640 | 712 |
| X25519 | 108,534 | 108,257 | 576 | 156 |

The plan's P-256 ladder step is 215 cycles; the measured step is 387.

ECDSA spans (`make ecdsa-cycles`, also printed by `make ecc-cycles`):

| Opcode | P-256 | P-384 | P-521 |
|---|---|---|---|
| ECDSA_SIGN | 146,703 | 287,265 | 551,002 |
| ECDSA_VERIFY | 277,730 | 548,745 | 1,051,218 |

A P-256 signature takes 146,703 cycles against the requirement of at most
90,000, which is missed (see the known issues).

The requirements' targets for the Welch t-test and fault detection are not
measured yet, because the campaigns are not built.

## Known issues

Each line names a feature not yet built, a missed figure or a failing test
(`dv/known_failures.txt` lists the failing test targets, which still run).

- A P-256 ECDSA signature takes 146,703 cycles against the requirement of
  90,000 (`make ecdsa-cycles`, which fails on this line). Of the sequencer's
  146,422 cycles the start point and the ladder take about 123,900, the
  inversions about 16,300, the reduction of the nonce modulo n - 1 on the
  operand-memory lanes about 5,000 and the digest shift about 450. A ladder
  step at the plan's 215 cycles would still leave about 91,500; an addition
  chain for the inversions and a word-folding nonce reduction would also be
  needed. No check or blinding was weakened to save cycles.
- `test-top-ecdsa-upsets-verify` fails: its row `ecdsa_verify_ladder_z1`
  (a bit of file register 9 in the u1 G ladder of a P-256 verify) ends with
  OK where the list expects BAD_SIGNATURE. The register is probably not live
  at that cycle of the verify program; this is not analysed yet.
- `make test-top-ecdsa-random-1` (outside `make ci`) fails on three fills
  that start one cycle before the bench's bound for a bank freed by an
  ECDSA_VERIFY job, whose exact release cycle the specification does not
  give. Codes, results and spans are right.
- An ECDSA_SIGN job that ends with ENTROPY_STALL leaves its reserved but
  untaken words to the next job, so a retry may use words that the stalled
  job already took in part; the specification does not say which.
- BAD_NONCE is tested only with s = 0; an r of 0 cannot be constructed.
  The verify path with x(R) at or above n is not exercised.
- An upset of the affine x of an ECDSA k G after its on-curve check and
  before its conversions is not caught by a check.
- No make target synthesizes the ECC complex alone yet. A synthesis run by
  hand missed 400 MHz on the path from the microcode ROM to its parity
  check, and the ECC complex has not been through `make synth`.
- The P-256 ladder step takes 387 cycles against the plan's 215 (`make
  ecc-step`; the first schedule measured 426, a reschedule gave 387, and two
  smaller reorders were worse and reverted). Each multiplier runs seven
  products of at least 37 cycles, a load of new operands needs an idle
  multiplier, and in-order issue lets a wait on a file lane hold up the
  loads behind it. ECDH on P-256 therefore takes 137,927 cycles.
- The field register file is flops with a write port per writer and a read
  port per reader, so no access waits on another. It is not banked as the
  plan has it.
- The ECC ladder starts with R0 at the point at infinity (0 : 1 : 0), which
  the random Z does not reach, so the steps before the top set bit of the
  blinded scalar run on fixed values. Their number shows the bit length of
  d + r n (about 56 of 640 steps on P-521 in the unit bench).
- A product on a multiplier context that a program does not load runs on
  the stores left by the previous job. The result is not used, but the
  previous job's values enter the multiplier again.
- A random Z that is 0 modulo p makes a valid ECC job fail, with
  CHECK_FAILED, or with BAD_NONCE for ECDSA_SIGN (its x, and so r, comes out
  0). The unit bench accepts either code for its Z = p cases.
- The ECC complex's `zeroize_busy` is left out of the fault monitor's busy
  set and counts for STATUS.ZEROIZED only. Its file clears every register in
  the first cycle of a zeroize.
- The top-level scan covers the ECC scalar, the entropy words and every
  candidate blinded scalar, but not values derived from Z or the ladder's
  intermediate values.
- 400 MHz is missed. The multiplier alone misses by 76.8 ps (`make
  synth-mm`, best of this round's baseline and two attempts, one in the
  synthesis settings and one in the RTL, both worse and reverted), and the
  whole instance by 639.3 ps (`make synth`, run once).
- The m=4 dependent product takes 34 cycles (plan about 30). The 24-cycle
  pair period holds for back-to-back MUL_OUT commands on stored operands;
  a load of new operands still needs an idle multiplier, and a product after
  a LADDER waits one cycle more than after a MUL.
- The key store keeps four slots in each of its two RAMs. The sweep of a
  SLOT_ZEROIZE gives way to key copies and pair write-backs of the RAM's
  other slots for at most 512 cycles until the RAM is idle again, which one
  job's key commands (481 words at most) do not reach. SLOT_ZEROIZE requests
  of one RAM written back to back over several jobs can spend it, and then a
  copy fails with KEY_SLOT and a write-back is dropped as before. A load
  header that waits holds the key port for every slot.
- A slot's refreshed pair is committed at release, before a later WRITE_BUS
  or INTEGRITY of the destination is known, so a slot pair can advance where
  an inline pair would stay.
- A release-gate protocol error of the sequencer's gate pair ends the job
  with FAULT but is not reported to the fault monitor, so it raises no
  alarm. The DMA's own gate and kind pair errors do.
- The flush request of the DMA (`drop`, from the engine abort, the
  zeroize and the register that holds it until the master is idle) is
  single-rail up to the last register before the write data, where it
  becomes a pair. An upset of it before that point can send an aborted job's
  beats with their strobes on, which writes a checked result or zeros over a
  destination but never over a pair area, whose keep pair still holds the
  strobes off.
- The synthesis figures above predate the paired write controls, the voted
  DMA, fill and drain counters and the key store's yield counter. `make
  synth` has not been run since.
- The zeroization bound of 2,100 cycles assumes that the slave accepts a
  write beat already presented on the bus within it.
- The synthesis script sets no keep attribute on complemented registers, so
  a register and its complement may be merged in a netlist.
- The sequencer's programs keep the operand-memory port to one client a
  cycle by their wait sets. An assertion checks it in simulation; it is not
  proved.
- The DH ladder products on MM0 are checked only through the pair check on
  MM1 and the exponent compare, and DH unblinding runs on the two contexts
  of MM0, not across the multipliers.
- The validator checks the RSA_PRIVATE_CRT public exponent on its first
  word only.
- `test-top-keys-crt-blinding` fails. It observes the blinding-pair refresh
  of a slot through a pair with an error f (f = -1 mod p, f = 1 mod q) that a
  message p k hides, and expects those jobs to pass. The sequencer now checks
  the input pair (A B^e = 1 mod N), as the specification says, so those jobs
  end with CHECK_FAILED. The test needs another way to observe the refresh.
- The top-level scan cannot see the blinded exponents, because the ports do
  not show which entropy words a job took. The entropy words themselves are
  scanned.
- The sequencer testbench injects the directed upsets of the private
  operations (blinding product, pair, swap rail, exponent bit, loop counter).
  At the top level the fault points of `dv/tests/cases/fault_points.txt` are
  injected on RSA_PUBLIC, RSA_PRIVATE_CRT and ECDH jobs, one upset each. The
  keep, flush and integrity rails of the write channel, one burst counter of
  each direction and the fill and drain counters are upset once each there.
  The other DMA counters (beats and bursts of the command being split, write
  address credits and responses, read bursts received) and the response
  counters of the fill and drain are voted in the same way but not upset at
  the top level.
- DH_MODEXP at class 8 stops on the sequencer checker's fixed-span assertion
  in `make test-top-dh-classes-large` and `make dh-cycles`, outside `make ci`.
  Built without the checkers, the job completes with the exact span and the
  right result. The cause is not found yet.
- Line and branch coverage, formal proofs, the Welch t-test, the
  fault-injection campaign, place and route and equivalence checking have
  not been run.
- `rpk_top.v` (1,191 lines, nearly all port connections), `rpk_const.v`
  (635), `rpk_keystore.v` (654) and `rpk_eccseq.v` (669) are above 600 lines
  in total, with fewer than 600 lines of logic each. `rpk_ecc_ucode.v`
  (1,308 lines) holds one instruction per line for four programs and is not
  split.
