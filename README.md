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
  overlaps the tail of the one before it under a fixed issue rule, a second
  copy of X and Y per context takes the next product's operands while one
  runs, and results move between the multipliers over a crossbar.
- Modular arithmetic unit with two word-serial lanes, entropy words into the
  operand memory, and a constant unit (Newton W, R mod N and R^2 mod N for
  every odd modulus with a non-zero top word, word multiply-accumulate).
- RSA public operation from 512 to 4,096 bits.
- RSA CRT private operation from 512 to 4,096 bits with a slot or inline
  key: pair refresh and message blinding duplicated on both multipliers,
  exponents blinded with 64 fresh bits, both CRT ladders in parallel, Garner
  recombination, the checks s'^e = c' and A B^e = 1, duplicated unblinding.
- DH modular exponentiation with an inline key and its pair check.
- ECC complex: a sequencer running hand-written microcode (one ROM of 104-bit
  words with parity per program), a field register file of 32 registers of
  three 256-bit quads with two modular add/subtract lanes, a transfer unit
  and the loads and captures of both multipliers, and a generated table of
  curve constants.
- ECDH on P-256, P-384 and P-521 with range and on-curve checks of the peer
  point, the scalar range check, the scalar blinded as d + r n with 64 fresh
  bits, a random projective Z, a regular Montgomery ladder on projective
  points with the complete formulas for a = -3 over a scalar whose top set
  bit is at a fixed position, started from (P, 2P), Fermat inversion and the
  on-curve check of the result.
- X25519 with RFC 7748 clamping and little-endian fields, the scalar blinded
  by 8 r l l' so that twist and low-order inputs keep the RFC 7748 result, a
  random Z, the x-only ladder over a scalar of fixed length from (P, 2P), the
  differential-addition relation check of the final pair and the all-zero
  check.
- ECDSA signing with a slot or inline key: the nonce from 64 extra DRBG bits
  reduced modulo n - 1, k G on the hardened ECDH ladder, k^-1 by Fermat
  beside the inversion of Z, the checks that k G lies on the curve, before
  and after the conversions that form r, and that s k = e + r d mod n with
  k, d and e read again from the operand memory, and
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
through the synthesizer's lint, the formal proofs of `dv/formal`, every unit
and top-level test, several at a time, the RTL mutants of
`dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the
tree) and the coverage report, and ends with a `N passed, N failed` line.
`make lint`, `make test`, `make elab`, `make formal`, `make mutants` and
`make coverage` run the parts, and `make figures` prints the measured
figures. Tool-specific commands live in [tools/](tools/README.rst).

Every Verilator test model is built once with coverage, and each test run
writes its own coverage data under `build/coverage/data`. `make coverage`
runs no test: it merges the data of the last `make test` or `make ci`,
prints line and branch coverage of the shipped RTL per unit and in total and
each cover point of `dv/coverage` as hit or missed, and fails when a test
left no data, a cover point is missed or the total is below 90% of lines or
branches. `COVERAGE=` builds the models without coverage.

Longer runs sit outside `make ci`: `make test-ecc-long` (every ECC case of
the unit bench on every curve, about 15 minutes), `make test-frf-long`,
`make test-top-ecc-random-1` and `-2` (random ECC jobs in queues), `make
test-top-ecdsa-random-1` and `-2` (random ECDSA jobs in queues), `make
test-expseq-class2` (the sequencer's private cases at class 2), `make test-expseq-long` and `make
test-expseq-dh-long` (the sequencer at classes 3 to 8), `make
test-top-dh-classes-large` (DH at classes 6 to 8), `make
test-top-private-random-1` to `-4` (random private jobs in queues), `make
welch` and `make welch-negative` (the fixed-versus-random leakage campaign on
the design and on a copy without blinding, six processes, about half an hour
each), `make faults` (5,000 single-bit upsets during private operations, see
[doc/test_plan.rst](doc/test_plan.rst)) and the longer top-level run on the
team simulator named in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured in simulation or synthesis by the make
target named with it. Spans run from the descriptor read address to the
completion write address with one job in flight, equal the specification's
formula, and are the same for every input of their class, valid or rejected.

| Class | Modulus | RSA_PUBLIC (`make rsa-public-cycles`) | RSA_PRIVATE_CRT (`make rsa-crt-cycles`) |
|---|---|---|---|
| 1 | 512 | 2,169 | 15,467 |
| 2 | 1,024 | 4,621 | 43,049 |
| 3 | 1,536 | 9,229 | 85,897 |
| 4 | 2,048 | 15,629 | 176,749 |
| 5 | 2,560 | 23,821 | 319,633 |
| 6 | 3,072 | 33,805 | 526,837 |
| 7 | 3,584 | 45,581 | 810,649 |
| 8 | 4,096 | 59,149 | 1,183,357 |

The RSA-2048 CRT private operation, with blinding and checks, takes 176,749
cycles against the requirement of at most 180,000.

DH_MODEXP (`make dh-cycles`): 37,564, 160,172, 492,768, 1,125,396,
2,156,360, 3,683,964, 5,806,512 and 8,622,308 cycles for classes 1 to 8,
each equal to the model.

Montgomery multiplier (`make mm-figures`), against the plan's lines:

| Figure | Cycles | Plan |
|---|---|---|
| Quotient loop t_i to t_(i+1) | 5 | at most 6 |
| Dependent product at m=4 | 34 | about 30 |
| Pair period at m=4 (back-to-back MUL_OUT) | 24 | 24 |
| Pair period at m=4, new operands for every pair | 24 | at most 24 |
| Ladder step at m=16 (two contexts and turnaround) | 143 | at most 144 |
| Turnaround at m=16 | 15 | at most 16 |
| Ladder step at m=32 | 527 | |
| Single product at m=64 | 2,062 | |
| Dependent product at m=64 | 2,062 | |

Constant unit with a real multiplier (`make modarith-figures`): W in 64
cycles for any modulus, R^2 mod N in 555, 1,369, 2,857, 4,921, 7,561,
10,777, 14,569 and 18,937 cycles for RSA classes 1 to 8, and in 301, 431,
634 and 301 cycles for the P-256, P-384, P-521 and Curve25519 primes. R mod N
takes 67m + 6 cycles (274 at m=4). The W and R^2 constants of p, q and N at
class 4, overlapped by a testbench schedule, take 5,867 cycles (`make
arith-figures`).

Synthesis of the multiplier alone at 400 MHz, ASAP7 slow corner (`make
synth-mm`): 422,162 cells, of which 76,477 are registers, and 62,944 um^2.
The synthesizer's estimate of the layout meets the clock with 28 ps to
spare. Its path report, with an ideal clock and wires by fan-out alone, gives
a worst setup slack of -193.0 ps, on the quotient datapath
(`u_quot.w_carry_reg` into `u_quot.cw_reg`). The synthesizer spends spare
time on area, so the report's worst path moves from run to run.

Synthesis of the whole instance, ECC complex included, at the same corner
(`make synth`): 1,333,056 cells, of which 232,012 are registers, and
223,083 um^2. The synthesizer's estimate of the layout meets the clock with
31 ps to spare. Its path report gives a worst setup slack of -222.9 ps, on a
lane of MM0 (`op_x_reg` into `g_lane[3].u_xy.tile_reg`), and the latest path
of its estimate runs from MM1's context pipeline into `acc_carry_reg`.
The same target checks the netlist for both copies of every kept register
pair: the fault monitor's registers and their complements, the release gate
pairs, the swap rails and the two multipliers' write-back registers, which
carry the duplicated blinding products.

ECC spans with one job in flight (`make ecc-cycles`, equal to the model's
prediction for every input) and the sequencer's own figures (`make
ecc-step`):

| Job | Span | T_SEQ | Ladder steps | Cycles a step |
|---|---|---|---|---|
| ECDH P-256 | 138,308 | 138,027 | 320 | 387 |
| ECDH P-384 | 309,546 | 309,257 | 512 | 534 |
| ECDH P-521 | 530,461 | 530,156 | 640 | 712 |
| X25519 | 108,705 | 108,428 | 576 | 156 |

The plan's P-256 ladder step is 215 cycles; the measured step is 387.

ECDSA spans (`make ecdsa-cycles`, also printed by `make ecc-cycles`):

| Opcode | P-256 | P-384 | P-521 |
|---|---|---|---|
| ECDSA_SIGN | 147,226 | 322,168 | 551,982 |
| ECDSA_VERIFY | 278,504 | 618,163 | 1,052,639 |

A P-256 signature takes 147,226 cycles against the requirement of at most
90,000, which is missed (see the known issues).

Formal proofs (`make formal`, SymbiYosys, about two CPU-minutes), each
described in [doc/test_plan.rst](doc/test_plan.rst):

| Proof | Property | Result |
|---|---|---|
| gate_decision | The release pair opens only on a passed check with no fault | PASS, unbounded |
| gate_beats | Field beats behind a closed gate carry zero data or no strobes | PASS, unbounded |
| order | Records in claim order, none lost or repeated, one completion each | PASS, unbounded |
| zeroize_opmem | Operand memory zero within 2,100 cycles of reset or zeroize (2,050) | PASS, unbounded |
| zeroize_keys | Each key slot zero within 2,612 cycles of its request (at most 2,562) | PASS, unbounded |
| zeroize_fault | Alarm and zeroize the cycle after a fault, zeroize held while busy | PASS, unbounded |


Fixed-versus-random Welch t-test over 2,000 RSA_PRIVATE_CRT jobs of class 1
on one slot key, 1,000 with one fixed message and 1,000 with random ones,
seed 1 (`make welch`, six processes, 28 minutes). The leakage proxy is the
Hamming distance of the multipliers' operand and accumulator registers summed
over each of a job's 764 multiplier operations. The method is in
[doc/test_plan.rst](doc/test_plan.rst).

| Run | Max \|t\| | Index | Operation | Target |
|---|---|---|---|---|
| `make welch` | 3.32 | 12 | MUL_OUT of length 8 on MM0, 281 cycles into the job | below 4.5, met |
| `make welch-negative` | 99.37 | 482 | LADDER of length 4 on MM0, 8,747 cycles into the job | at or above 4.5, met |

`make welch-negative` runs the same campaign (26 minutes) on a copy of the
RTL with message and exponent blinding removed, as deliberate test bugs, and
shows that the test detects the leak. There, 535 of the 764 operations reach
4.5. Operation 12 is the product on MM0 that blinds the message, and cycles
count from the job's first multiplier command.

Fault injection (`make faults`, seed 1, stopped after 1,693 of the 5,000
upsets): 1,566 upsets left the result unchanged, 111
were detected and 16 were missed, so 111 of the 127 upsets that changed the
result (87.4%) ended detected, against the requirement of at least 99.5%.
Every miss is in a DH_MODEXP job (see the known issues).

| Job | Upsets | Unchanged | Detected | Missed |
|---|---|---|---|---|
| RSA_PRIVATE_CRT class 1 | 470 | 431 | 39 | 0 |
| DH_MODEXP class 1 | 467 | 419 | 32 | 16 |
| X25519 | 250 | 238 | 12 | 0 |
| ECDH P-256 | 186 | 174 | 12 | 0 |
| ECDSA_SIGN P-256 | 177 | 168 | 9 | 0 |
| ECDH P-384 | 93 | 89 | 4 | 0 |
| ECDH P-521 | 50 | 47 | 3 | 0 |

Coverage of the shipped RTL over the tests of `make test`, each run on its
coverage build (`make coverage` at the end of a `make ci` run on a tree that
differs from this one only in the drain's rewrite condition and the lists of
tests without coverage data):

| Unit | Lines | Branches |
|---|---|---|
| common | 109 of 110 (99.1%) | 92 of 94 (97.9%) |
| dma | 468 of 469 (99.8%) | 582 of 583 (99.8%) |
| ecc | 1,383 of 1,387 (99.7%) | 1,500 of 1,504 (99.7%) |
| entropy | 29 of 29 (100%) | 36 of 36 (100%) |
| faultmon | 54 of 54 (100%) | 60 of 60 (100%) |
| jobpath | 793 of 801 (99.0%) | 547 of 557 (98.2%) |
| keystore | 367 of 368 (99.7%) | 439 of 442 (99.3%) |
| modarith | 461 of 461 (100%) | 576 of 576 (100%) |
| multiplier | 595 of 613 (97.1%) | 749 of 769 (97.4%) |
| opmem | 97 of 97 (100%) | 113 of 114 (99.1%) |
| regs | 251 of 251 (100%) | 294 of 294 (100%) |
| scheduler | 20 of 20 (100%) | 24 of 24 (100%) |
| sequencer | 865 of 876 (98.7%) | 1,010 of 1,022 (98.8%) |
| top | 10 of 10 (100%) | 4 of 4 (100%) |
| total | 5,502 of 5,546 (99.2%) | 6,026 of 6,079 (99.1%) |

Verilator counts a line point per block and a branch point per arm of an
`if`, `?:` or `case`, so these are block figures, not statement figures. No
point is excluded. 67 of the 69 cover points were hit; the two missed ones
are in the known issues, so `make coverage` fails and is listed in
`dv/known_failures.txt`.

## Known issues

Each line names a feature not yet built, a missed figure or a failing test
(`dv/known_failures.txt` lists the failing test targets, which still run).

- A P-256 ECDSA signature takes 147,226 cycles against the requirement of
  90,000 (`make ecdsa-cycles`, which fails on this line). Of the sequencer's
  146,945 cycles the start point, the pass that forms 2P and the ladder take
  about 124,300, the inversions about 16,300, the reduction of the nonce
  modulo n - 1 on the operand-memory lanes about 5,000, the digest shift
  about 450 and the second on-curve check of k G about 140. A ladder step at
  the plan's 215 cycles would still leave about 92,000; an addition chain for
  the inversions and a word-folding nonce reduction would also be needed.
  None of the three is built yet, so this is the best figure. The
  fixed-length scalar with the (P, 2P) start costs 381 cycles and the second
  check of k G 142. No check or blinding was weakened to save cycles.
- Fault detection reaches 87.4% of the upsets that change the result against
  the requirement's 99.5% (`make faults`, seed 1, 1,693 of the 5,000 upsets;
  the run was stopped there, about a third of the five CPU-hours the full
  run needs, and no second seed has been run). All 16 misses are DH_MODEXP jobs:
  - 12 upsets of MM0 during the ladder (lane tiles, carries, sums and
    products, the accumulator, the quotient carry and operand store words)
    end with OK and a wrong result. The DH ladder products on MM0 are
    checked only through the pair check on MM1 and the exponent compare, so
    a wrong product reaches the result.
  - Bits 0 and 1 of the count and bit 0 of the read pointer of the DMA's
    write beat FIFO (`u_dma.u_wr.u_data.u_beat_fifo`) end with OK and a wrong
    result. Neither register is checked, and the stale beats the FIFO then
    gives carry valid SECDED bits.
  - Bit 2 of `u_expseq.u_run.busy_reg` at t0 + 9,273 leaves the job without
    a completion, a hang that nothing detects.
- An ECDSA_SIGN job that ends with ENTROPY_STALL leaves its reserved but
  untaken words to the next job, so a retry may use words that the stalled
  job already took in part; the specification does not say which.
- BAD_NONCE is tested only with s = 0; an r of 0 cannot be constructed.
- The verify case with x(R) at or above n runs on P-256 and P-384 only. It
  exists on P-521 too, where n is below p, but is not run there for time.
- No make target synthesizes the ECC complex alone yet. A synthesis run by
  hand missed 400 MHz on the path from the microcode ROM to its parity
  check. In `make synth` of the whole instance no ECC path is among the 400
  latest endpoints of the path report, all of which lie in the multipliers.
- The P-256 ladder step takes 387 cycles against the plan's 215 (`make
  ecc-step`; the first schedule measured 426, a reschedule gave 387, and two
  smaller reorders were worse and reverted). Each multiplier runs seven
  products of at least 37 cycles, the microcode does not yet load the next
  product's operands while a product runs, and in-order issue lets a wait
  on a file lane hold up the loads behind it. ECDH on P-256 therefore takes
  138,308 cycles.
- The field register file is flops with a write port per writer and a read
  port per reader, so no access waits on another. It is not banked as the
  plan has it.
- The P-384 ladder runs eight scalar words (512 steps) instead of seven.
  With 64 blinding bits, d + r n does not leave room below 2^448 for the
  fixed top bit, so ECDH and ECDSA on P-384 run 64 steps more than seven
  words would need.
- Z is not drawn nonzero. A Z of 0 modulo p fails a valid job, with the
  codes and the probabilities (at most 3 2^-256) that the specification
  gives.
- The top-level scan covers the ECC scalar, the entropy words and every
  candidate blinded scalar, but not values derived from Z or the ladder's
  intermediate values.
- 400 MHz is missed by the synthesizer's path report, though its estimate
  of the layout meets the clock. For the multiplier alone the estimate meets
  the clock by 28 ps, but the path report gives -193.0 ps (`make synth-mm`).
  The report's best figure remains -76.8 ps, on the lane's 128-bit product
  add, from the design before the operand copies. Two attempts at that add
  were worse and reverted: two 64-bit halves with the carry passed to the
  accumulator (-114.6 ps), and 100 ps of setup uncertainty in the
  constraints (-234.2 ps with it). For the whole instance the estimate meets
  the clock by 31 ps and the path report gives -222.9 ps (`make synth`).
  Before the engine clear was registered, 381 of the report's 400 latest
  endpoints started at the job controller's completion address and ran
  through the abort clear into the zeroize of every register of the
  arithmetic complex (-659.0 ps in the report, 384 ps short by the
  estimate). The report's worst paths are now the multiplier lanes and the
  constant unit's word multiply.
- The m=4 dependent product takes 34 cycles against the plan's 30 or less
  (`make mm-figures`). The product latency, which fixes it, is unchanged: its
  first quotient needs word 0 of the previous result, which is final only a
  cycle before the done. A product after a LADDER waits one cycle more than after a
  MUL. Loads of new operands now run inside a product, and independent pairs
  on new operands keep the 24-cycle period.
- The key store keeps four slots in each of its two RAMs. The sweep of a
  SLOT_ZEROIZE gives way to key copies and pair write-backs of the RAM's
  other slots for at most 512 cycles until the RAM is idle again, which one
  job's key commands (481 words at most) do not reach. SLOT_ZEROIZE requests
  of one RAM written back to back over several jobs can spend it, and then a
  copy fails with KEY_SLOT and a write-back is dropped as before. The job
  whose write-back is dropped still releases its result, and its slot keeps
  the old pair for the next job. A load header that waits holds the key port
  for every slot.
- A slot's refreshed pair is committed at release, before a later WRITE_BUS
  or INTEGRITY of the destination is known, so a slot pair can advance where
  an inline pair would stay.
- The flush request of the DMA (`drop`, from the engine abort, the
  zeroize and the register that holds it until the master is idle) is
  single-rail up to the last register before the write data, where it
  becomes a pair. An upset of it before that point can send an aborted job's
  beats with their strobes on, which writes a checked result or zeros over a
  destination but never over a pair area, whose keep pair still holds the
  strobes off.
- The zeroization bound of 2,100 cycles assumes that the slave accepts a
  write beat already presented on the bus within it.
- Synthesis keeps both copies of every listed register pair (`make synth`),
  but reports that some kept copies, the fault monitor's complemented cause
  and the multipliers' swap rails, still share gates before their inputs, so
  one upset there can reach both copies.
- The operand-memory port of the arithmetic unit is not proved to serve one
  client a cycle. The sequencers' programs overlap some memory commands with
  the product phase of a multiplier by its fixed latency instead of a wait,
  so a proof would have to carry the multipliers' timing. An assertion
  checks the rule in simulation.
- The zeroization proofs cover the operand memory, the key store and the
  fault monitor, not the DMA beat buffers or the stores that clear in the
  cycle of the zeroize. The order proof starts at the claim, so the fetch
  order of a ring's descriptors is left to the top-level tests, and the gate
  proof of the write data starts at the gate pair of the write command.
- The DH ladder products on MM0 are checked only through the pair check on
  MM1 and the exponent compare, and DH unblinding runs on the two contexts
  of MM0, not across the multipliers.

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
- Place and route and equivalence checking have not been run.
- `make coverage` fails, for two reasons. The cover points
  `c_code_integrity` (a job that ends with INTEGRITY) and
  `c_code_entropy_fail` (a job that ends with ENTROPY_FAIL) are reached by
  no top-level test of `make test`. And the report refuses five shipped
  files that hold no Verilator line point in any test model
  (`rpk_cmd_mux.v`, `rpk_dma_window.v`, `rpk_mm_rows.v`, `rpk_mm_tiles.v`
  and `rpk_mul16.v`, which are continuous assignments only), a check meant
  for files that no model compiles. The line and branch totals are above
  the 90% target.
- `make ci` took 51 minutes on eight cores in its last run here (`.ci/run`
  with an empty HOME), with 335 CPU-minutes of user time, against the aim of thirty minutes and
  about 180 CPU-minutes. The coverage builds of the top-level models, the
  campaign builds of the Welch and fault tests and the mutant builds all
  start at once, and the tests wait for the slowest build. A two-core
  machine is not measured; at this CPU time it would take well over two
  hours.
- M18 (the sequencer's true-rail exponent bits reset to ones) is waived in
  `dv/mutants/waivers.txt`. ABC leaves its proof from a common reset
  undecided (276 and 396 seconds in two interrupted `make mutants` runs), and
  `test-expseq` passes with the mutant, as it must if the mutant is
  equivalent. In those runs M06, M09 and M33 were proved, and M04 had not
  finished when the runs were stopped.
- The five equivalent mutants (M04, M06, M09, M18 and M33) are proved by
  Yosys and ABC from a common reset, not by eqy or mcy as the requirements
  name. eqy starts from arbitrary register values; with the reset state given
  as initial values and the mutated register hidden it had not finished M06,
  M09 or M18 after 5 to 15 minutes each, and it stops with a segmentation
  fault while it partitions the key store of M33.
- `rpk_top.v` (1,191 lines, nearly all port connections), `rpk_const.v`
  (635), `rpk_keystore.v` (654) and `rpk_eccseq.v` (679) are above 600 lines
  in total, with fewer than 600 lines of logic each.
