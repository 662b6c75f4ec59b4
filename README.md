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

The specification is [doc/interface.rst](doc/interface.rst), the internal
structure is in [doc/microarchitecture.rst](doc/microarchitecture.rst), and
the review findings are in [doc/design_review.rst](doc/design_review.rst).
The software view is [sw/rpk_regs.h](sw/rpk_regs.h).

## Building and testing

```
make ci
```

runs lint (Verilator `-Wall` and slang on each shipped build), elaboration
through the synthesizer's lint, the formal proofs of `dv/formal`, the unit
and top-level tests of `make test`, several at a time, the RTL mutants of
`dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the
tree) and the coverage report, and ends with a `N passed, N failed` line.
`make lint`, `make test`, `make elab`, `make formal`, `make mutants` and
`make coverage` run the parts, `make test-long` runs the long runs listed
below, and `make figures` prints the measured figures. Tool-specific commands
live in [tools/](tools/README.rst).

Every Verilator test model is built once with coverage, and each test run
writes its own coverage data under `build/coverage/data`. `make coverage`
runs no test: it merges the data of the last `make test` or `make ci`,
prints line and branch coverage of the shipped RTL per unit and in total and
each cover point of `dv/coverage` as hit or missed, and fails when a test
left no data, a cover point is missed, a shipped file is compiled by no
coverage model or the total is below 90% of lines or branches. A file that a
coverage model compiles but that holds continuous assignments alone has no
line point, and the report names it as such. `COVERAGE=` builds the models
without coverage.

Layouts, equivalence checks and gate-level tests also sit outside `make ci`.
`make pnr` lays out a lane of the multiplier, the key store, the
multiplier's quotient datapath and the operand memory in turn with the stock
OpenROAD-flow-scripts on ASAP7, from a netlist that synthesis writes for the
layout: the slow (WC) and fast (BC) corners, four cores, one layout at a
time. Each block has its own `config.mk` and `constraint.sdc` in `syn/pnr`,
with minimum and maximum delays on every port, and results stay under
`build/pnr`. The script `syn/pnr/check_reports.py` then reads the flow's
reports and fails on a missing report, section or figure, on a router DRC
violation, an unrouted net, a slew, capacitance or fan-out violation, or on
negative setup or hold slack at either corner. `make equiv` proves each
routed netlist equal to its RTL, and an undecided proof fails. `make test-
gate` runs the gate-level tests of the netlist of `make synth`: the reset
from unknown values in four states, the check of its cells as the top-level
cases simulate them, and two cases of the top-level harness,
three RSA_PRIVATE_CRT jobs at class 1 and one ECDH job on P-256. The
multiplier and the other units are laid out apart: `make pnr-rpk_mm` lays
out the whole multiplier and writes its abstract and timing model, and `make
pnr-rpk_top` then lays out the rest of the instance with both multipliers as
hard macros and the RAM macros at full size. Neither has yet run to its end
(see the known issues).

`make test` measures the requirements' two cycle targets at the ports:
`test-top-crt-target` runs one RSA-2048 CRT job against 180,000 cycles and
`test-top-ecdsa-sign-target` one P-256 signature against 90,000 cycles.

### CPU budget

`make ci` should stay near 180 CPU-minutes, so that a two-core machine
finishes it within the 120 minutes that CI allows, and near 30 minutes on
eight cores. `dv/run_tests.sh` writes each target's wall and CPU seconds to
`build/logs/TARGET.rc`, those of the shared test models to
`build/logs/prereqs.cpu`, and ends with the CPU seconds of all targets. It
starts the longest targets first, by their wall seconds in the last run, or in
a fresh clone by those of `dv/test_seconds.txt`, which `dv/test_seconds.sh`
writes from the logs of a run. The last run of `.ci/run` here, on a clean
clone of commit 406ae2d with an empty HOME, under `/usr/bin/time -v` on
eight cores shared with a fault campaign of sixteen processes and a
synthesis run (a load of about 25), passed every target but the listed
known failure, `make coverage` among them (132 passed, 0 failed), and took:

| Part of `make ci` | CPU-minutes | Wall |
|---|---|---|
| Shared test models (the two top-level coverage models, the flat fault model and the unit benches) | 24.4 | 7.8 minutes |
| `make mutants` | 25.4 | 9.7 minutes, after the models |
| Unit and top-level tests, lint, elaboration, formal and coverage | 124.6 | beside the mutants |
| All of `.ci/run` (user time) | 170.3 | 36.7 minutes |

The parts count user and system time, the total user time alone. On a
machine that busy the wall time is long and the CPU figures somewhat high.
The largest targets were `test-expseq` (338 CPU-seconds, its own model build
included), `test-ecc` (321), `test-top-keys-pair-refused` (304), `test-ecdsa`
(298) and `test-ecdsa-verify` (281), and the largest mutant rows M28 (163)
and M46 (125). `make formal` took 110 CPU-seconds, nearly all of them in the
pdr proofs of `gate_beats` and `order`, which have no depth to lower.

The top-level tests and `test-topsmoke` share one coverage model,
`build/top`, and the smoke harness is linked against its objects. The tests
that write registers through VPI share a second one, `build/top-fault`, in
which only the signals listed in `dv/top/keys_fault.vlt` are public. Every
test model compiles its run-once code (constructors, coverage points and the
initial settle) at -O0 and the rest at `SIM_OPT` (-O2), and the simulator is
told not to join a model's C++ files. The flat model of `test-topfault` and
the arithmetic unit's model, whose tests run for seconds, compile at
`QUICK_OPT` (-O1), which took their builds from 275 and 112 CPU-seconds to
90 and 79 (`/usr/bin/time` around each model's make target) at a few seconds
more of run. The campaigns' own builds of the top
(`build/welch`, `build/faults`) are not built by `make ci`. The mutant copies
are built without coverage and at -O1, copies built side by side compile
each unchanged object once, and a mutant named in `dv/mutants/first.tsv`
runs that shorter test ahead of its row's test. In a mutant run
(`RPK_FIRST_FAIL` set) the top-level, ECC and sequencer harnesses stop at
their first failed check, which decides the kill, so a killed row no longer
runs its remaining cases. The repeated cases that left `make ci` are listed
below.

### Runs outside make ci

`make test-long` runs these targets, which check what follows and no
longer run in `make ci`:

| Target | What it runs | Checked in `make ci` by |
|---|---|---|
| `test-top-crt-classes-large` | RSA_PRIVATE_CRT at classes 7 and 8 | nothing at these classes |
| `test-top-dh-classes-5` | DH_MODEXP at class 5 | `test-top-dh-classes` at classes 1 to 4 |
| `test-top-ecdsa-sign-p521` | ECDSA_SIGN on P-521 at the top level | `test-ecdsa` (P-521 signatures in the ECC unit bench) |
| `test-top-ecdsa-verify-p521`, `test-top-ecdsa-edges-p521` | ECDSA_VERIFY and edge digests on P-521 at the top level | nothing on P-521 |
| `test-top-random-mix-3`, `-4` | the random mix on seeds 3 and 4 | seeds 1 and 2 |
| `test-top-keys-random-2` to `-5` | slot-key jobs beside zeroizations, loads and ring aborts on seeds 2 to 5 | seed 1 |
| `test-top-welch-short` | 40 jobs through the leakage campaign's probe and analysis, on the campaign's build | nothing, as it checks the campaign's machinery |
| `test-top-faults-short` | a short fault campaign on its own build | nothing, as it checks the campaign's machinery |
| `test-top-decoder-all-classes` | RSA_PRIVATE_CRT from an empty slot (KEY_SLOT after the full span) at classes 1 to 8 | `test-top-decoder` at classes 1 and 2, and `test-top-crt-classes` for the spans of classes 1 to 6 |
| `test-top-crt-chosen-full` | 2 R^-1, all ones R^-1, a zero run and 1 as messages on the 2,047-bit modulus | `test-top-crt-chosen` (these messages at class 1, five others on the short modulus) |
| `test-top-crt-malformed-full`, `test-top-dh-malformed-full` | every malformed case at class 2 | the same tests (every case at class 1, the first case of each code at class 2) |
| `test-top-ecc-ecdh-full`, `test-top-ecc-x25519-full` | a second P-256 job with each key source, two more random X25519 inline jobs and a second from the slot | the same tests (one random job with each key source per curve) |
| `test-top-ecc-reject-wide-full` | a point off the curve with an inline key on P-384 and P-521 | `test-top-ecc-spans` (off the curve with a slot key on both) |
| `test-top-ecc-spans-full` | KEY_SLOT from a slot of another curve on P-384 and P-521 | the same test on P-256 and X25519, with the span of every curve |
| `test-top-ecdsa-verify-full` | a second OpenSSL signature and a flipped bit among the digest's low 7 bits on P-256 | the same test (one signature, a flipped digest bit) |
| `test-top-ecdsa-verify-reject-full` | s = 0 and r = n on P-256 | `test-top-ecdsa-verify-reject` (r = 0, s = n) and `test-ecdsa-verify` (all four in the unit bench) |
| `test-top-ecdsa-verify-p384-full` | a valid signature and a flipped digest bit on P-384 | `test-top-ecdsa-verify-p384` (OK and BAD_SIGNATURE with x(R) in [n, p)) |
| `test-topsmoke-full` | ECDH on P-521 and second P-384 and X25519 jobs in the smoke harness | `test-topsmoke` (P-256 twice, P-384 and X25519) and `test-top-ecc-ecdh` (P-521) |

It also runs the long runs that were already outside `make ci`:
`test-ecc-long` (every ECC case of the unit bench on every curve, about 15
minutes), `test-ecdsa-long`, `test-frf-long`, `test-expseq-class2` (the
sequencer's private cases at class 2), `test-expseq-long` and
`test-expseq-dh-long` (the sequencer at classes 3 to 8),
`test-top-dh-classes-large` (DH at classes 6 to 8),
`test-top-private-random-1` to `-4`, `test-top-ecc-random-1` and `-2` and
`test-top-ecdsa-random-1` and `-2` (random jobs in queues).

The campaigns have targets of their own: `make welch` and `make
welch-negative` (the fixed-versus-random leakage campaign on the design and
on a copy without blinding, six processes, about half an hour each), `make
faults` (5,000 single-bit upsets, see [doc/test_plan.rst](doc/test_plan.rst))
and the longer top-level run on the team simulator named in
[tools/README.rst](tools/README.rst).

## Measured results

Every figure below was measured in simulation, synthesis or layout by the
make target named with it. Spans run from the descriptor read address to the
completion write address with one job in flight, equal the specification's
formula, and are the same for every input of their class, valid or rejected.

| Class | Modulus | RSA_PUBLIC (`make rsa-public-cycles`) | RSA_PRIVATE_CRT (`make rsa-crt-cycles`) |
|---|---|---|---|
| 1 | 512 | 2,169 | 15,615 |
| 2 | 1,024 | 4,621 | 43,285 |
| 3 | 1,536 | 9,229 | 86,221 |
| 4 | 2,048 | 15,629 | 177,161 |
| 5 | 2,560 | 23,821 | 320,133 |
| 6 | 3,072 | 33,805 | 527,425 |
| 7 | 3,584 | 45,581 | 811,325 |
| 8 | 4,096 | 59,149 | not measured |

The RSA-2048 CRT private operation, with blinding and checks, takes 177,161
cycles against the requirement of at most 180,000 (`make rsa-crt-cycles`,
and `test-top-crt-target` in `make test`). Of these, 206 go to the
second formation of d_p' and d_q' and its compare, and another 206 to the
second formation of c' and its compare. Each runs after the first formation
and does not overlap other work. Class 8 has not been measured since the
second formation of c' was added, which lengthens it by 398 cycles by the
specification's formula. `make rsa-crt-cycles` measured 1,183,723 cycles
before it.

DH_MODEXP (`make dh-cycles`): 38,162, 161,388, 494,992 and 1,128,948
cycles for classes 1 to 4, each equal to the model. Classes 5 to 8 have not
been measured since the ladder check, the second formations of x' and c'
and the unblinding on both multipliers were added, which lengthen every
class.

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

Synthesis at 400 MHz (a clock of 2,500 ps) at the ASAP7 slow corner. The
figure that counts is the worst setup slack of the synthesizer's path
report, which takes the clock as ideal and wires by fan-out alone. Synthesis
works to its estimate of the layout with a derate of 15%, so that it builds
for the report's timing too (see [tools/README.rst](tools/README.rst)). The
clock in the constraints is unchanged.

| Target | Unit | Cells | Registers | Area (um^2) | Worst slack | Worst path of the report |
|---|---|---|---|---|---|---|
| `make synth-mm` | Multiplier | 452,514 | 76,923 | 66,368 | +162.4 ps | input `cmd_m` into `u_ctrl.final_count_reg` |
| `make synth-ecc` | ECC complex | 295,742 | 34,999 | 41,832 | +230.0 ps | input `unit_done` through the fetch and the microcode ROM into the parity bit of `u_seq.ir_reg` |
| `make synth` | Whole instance | 1,479,403 | 234,940 | 239,642 | -96.7 ps | the DMA read path's voted ring (`u_dma.u_rd.cmd_ring_t_reg`) through the window select and compare into the end queue's count |

The estimate of the layout, with the derate, meets the clock with 47 ps to
spare for `make synth-mm` and 86 ps for `make synth-ecc`, and misses it by
26 ps for `make synth`. The figures were measured on the RTL of commit
5e5450a, with keep lists that name every duplicated, voted and complemented
register, and every copy was kept. Synthesis took 1.3 minutes and at most
1.7 GB for `make synth-mm`, 0.9 minutes and 1.3 GB for `make synth-ecc` and
5.5 minutes and 5.3 GB for `make synth`, on four threads of a shared
machine. The path that misses in `make synth` is new with the DMA read
path's votes: the vote of the command's ring now lies before the select of
the ring's window, which drives 72 loads, and the window compare and the
push into the end queue follow (see the known issues). On the RTL of commit
7fbc0d0, before those votes, `make synth` met the clock by 34.9 ps (1,411,073
cells, 231,964 um^2, worst path in MM0's quotient datapath), and `make
synth-mm` missed it by 8.3 ps on its port path from `cmd_m`, which the run
on the current RTL meets. The multiplier and the ECC complex alone are
timed with their ports at the constraints' input and output delays of
500 ps.

Before the lane operand copies and the derate, `make synth-mm` gave 422,162
cells and 62,944 um^2 with a worst slack of -193.0 ps (`u_quot.w_carry_reg`
into `u_quot.cw_reg`), and `make synth` 1,333,056 cells and 223,083 um^2
with -222.9 ps (MM0's `op_x_reg` into `g_lane[3].u_xy.tile_reg`). The copies
alone brought `make synth-mm` to -146.6 ps (443,542 cells, on `op_x_reg`
into `g_lane[0].u_xy.tile_reg`). With a derate of a tenth, `make synth-mm`
gave +41.4 ps (441,561 cells and 65,048 um^2) and `make synth` -84.1 ps
(1,375,194 cells and 228,645 um^2, nine endpoints short, all in MM1's
`g_lane[0].u_tn.tile_reg` behind `op_t_reg`).

Each synthesis target checks the netlist for every copy of the registers
that its keep list names: the fault monitor's registers and their
complements, the release gate pairs, the span watchdog's phase, the swap
rails, the two multipliers' write-back registers, which carry the
duplicated blinding products, the four copies of each multiplier's X and T
lane operands, the multipliers' start counts and pending marks, the
complemented state of the sequencers, the validator, the descriptor fetch,
the job table and the key store, the voted fill and drain counters, and the
DMA's complemented and voted registers and queue entries. The last runs
found every copy, on 129 lines in `make synth`, 9 in `make synth-mm` and 13
in `make synth-ecc`. Without these lines synthesis joins true copies: in a
run of the synthesis script on the DMA alone it kept one copy of each
response queue entry and one of the three copies of four write marks.
The lines for the key store's two refusals and their complements, the three
copies of the DMA's command and burst addresses, rings, tags, read lengths
and response codes and tags, and its flush hold and complement were added
to the same list after that run, with the RTL that they name, and no
synthesis run has checked them yet.

Layouts at 400 MHz (2,500 ps) with the slow (WC) and fast (BC) corners
(`make pnr`, four cores). Cells are the standard cells after layout, taps
and buffers included and fill left out; the area counts cells and macros;
the run time is the sum of the flow's steps on a machine shared with other
jobs. The targets are every net routed, no router DRC violation and no
negative setup or hold slack at either corner.

| Layout | Cells | Macros | Area (um^2) | Utilization | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Router DRC | Run time |
|---|---|---|---|---|---|---|---|---|---|---|
| `rpk_mm_lane` (one of the multiplier's 16 lanes) | 10,730 | 0 | 1,483 | 53.9% | 227.4 | 64.4 | 1,148.0 | 29.1 | 0 | 9.4 min |
| `rpk_keystore` (key store with its RAM macros) | 9,314 | 4 | 14,396 | 40.8% | 1,041.8 | 55.0 | 1,331.0 | 22.4 | 0 | 3.4 min |
| `rpk_mm_quot` (the multiplier's quotient datapath) | 60,609 | 0 | 8,271 | 54.0% | 204.8 | 66.6 | 1,148.5 | 31.7 | 0 | 20.3 min |
| `rpk_opmem` (operand memory with its RAM macros) | 7,291 | 4 | 14,084 | 40.6% | 961.6 | 98.0 | 1,421.5 | 43.7 | 0 | 1.3 min |
| `rpk_mm` (the whole multiplier), misses its targets | 549,733 | 0 | 73,030 | 56.0% | -148.2 | 7.7 | 915.7 | -0.9 | 0 | 111.3 min |

Every net is routed in each layout. The lane, the key store and the
quotient datapath met every target at their first run. The operand memory
met them at its third run, on two cores, with its ports timed against a
virtual clock whose source latency of 150 ps stands for the clock tree at
the registers that drive and receive them in the instance. The value lies
within the insertion delay of the layout's own tree (139 ps at its
registers, 160 ps at its RAM macros). Its first two runs timed the ports
against the ideal clock and missed hold at the fast corner, by 12.8 ps on
the paths from the write data inputs to the RAM macros' data pins, and by
43.3 ps with a hold margin of 30 ps for repair. The quotient datapath
holds the worst path of the synthesizer's path report for the multiplier
(`u_quot.w_carry_reg` into `u_quot.cw_reg`, -193.0 ps in `make synth-mm`),
and after layout, with a propagated clock and routed wires, it meets the
slow corner by 204.8 ps. Its ports carry the
constraints' input and output delays of 500 ps, not the timing of its
neighbours in the multiplier. The whole multiplier misses setup at WC and
hold at BC, and the rest of the instance was not laid out (see the known
issues).

Equivalence of netlist and RTL, where only a proof passes and an undecided
check fails:

| Netlist | Target | Result |
|---|---|---|
| `rpk_mm_lane`, routed | `make equiv` | proved |
| `rpk_keystore`, routed, the four macros compared at their pins | `make equiv` | proved |
| `rpk_mm_quot`, routed | `make equiv` | proved |
| `rpk_opmem`, routed, the four macros compared at their pins | `make equiv` | proved |
| `rpk_mm`, synthesized whole (422,162 cells) | `make equiv-syn-rpk_mm` | no answer within 3,000 s, a failure |
| `rpk_mm` unit by unit, each synthesized alone: `rpk_mm_ctrl` (2,367 cells), `rpk_mm_store` (16,757), `rpk_mm_lane` (9,266), `rpk_mm_accum` (35,528), `rpk_mm_quot` (52,276), `rpk_mm_fin` (72,558), and the top with these six as boxes (63,360) | `make equiv-units-rpk_mm` | all seven proved |

Gate-level reset (`make test-gate-reset`): the netlist of `make synth` on
the current RTL (1,479,403 cells) starts from unknown values in four states,
is held in reset for 16 cycles with idle inputs, and is checked for 2,200
cycles. It passes, with every control output known in every cycle and the
alarm low. Run by hand on an earlier netlist, before the current keep lists,
with the reset never asserted, the same test failed with every control
output unknown.

The top-level cases run on the netlist rewritten with each cell as the
function of its Liberty entry and the inverters and buffers of internal nets
folded into their readers (`dv/gate/flatten_netlist.py`). `make
test-gate-cells` compares that rewrite with the kit's model for each of the
92 cell types of the netlist, over every input value of a combinational
cell and 64 clocks of random data for a flip-flop (2,738 vectors), and
passes. The rewrite stops when a macro pin reads a net that the rewritten
netlist does not declare. On the netlist of the current RTL both cases pass
(seed 1, zero delay): `make test-gate-crt-class-1`, three RSA_PRIVATE_CRT
jobs at class 1 with the span of 15,615 cycles (3,149 checks in 49,185
cycles), and `make test-gate-ecc-ecdh-p256`, one ECDH job on P-256 with the
span of 103,325 cycles (2,938 checks in 105,588 cycles), each equal to the
model. Their build took about 4 minutes and 9.0 GB. Neither is in `make
test`.

ECC spans with one job in flight (`make ecc-cycles`, each equal to the
model's prediction) and the sequencer's own figures (`make ecc-step`):

| Job | Span | T_SEQ | Ladder steps | Cycles a step |
|---|---|---|---|---|
| ECDH P-256 | 103,325 | 103,044 | 320 | 288 |
| ECDH P-384 | 233,944 | 233,655 | 512 | 410 |
| ECDH P-521 | 414,004 | 413,699 | 640 | 574 |
| X25519 | 102,073 | 101,796 | 576 | 156 |
| ECDSA_SIGN P-256 | 104,944 | 104,663 | 320 | 288 |
| ECDSA_SIGN P-384 | 235,571 | 235,282 | 512 | 410 |
| ECDSA_SIGN P-521 | 415,650 | 415,345 | 640 | 574 |
| ECDSA_VERIFY P-256 | 207,403 | 207,118 | 640 | 288 |
| ECDSA_VERIFY P-384 | 468,489 | 468,194 | 1,024 | 410 |
| ECDSA_VERIFY P-521 | 827,365 | 827,050 | 1,280 | 574 |

The ECDSA spans are those of `make ecdsa-cycles`. The plan's P-256 ladder
step is 215 cycles; the measured step is 288. A P-256 signature takes
104,944 cycles against the requirement of at most 90,000, which is missed
(see the known issues).

The inversion loops and the nonce (`make ecc-step` with the unit bench's
`+pcs` print, see [doc/microarchitecture.rst](doc/microarchitecture.rst)):

| Curve | Z0^(p-2) | Sign, p and n side by side | Verify, s^(n-2) |
|---|---|---|---|
| P-256 | 9,928 | 10,579 | 10,572 |
| P-384 | 22,414 | 22,809 | 22,802 |
| P-521 | 44,534 | 44,615 | 43,656 |
| Curve25519 | 10,944 | | |

Both P-256 inversions meet the plan's 11,000 cycles. The P-256 nonce, from
the fold of c to the conversion of Z, with both formations of k + r n, takes
343 cycles against the plan's 1,000.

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

Fault injection (`make faults`, 5,000 upsets on each seed, eight processes a
seed). The figure counts as result-changing every upset whose job did not end
unchanged, so an upset that only tripped a check counts as detected. Both
seeds ran in full on the current design (commit 406ae2d), seed 2 in 3,338 s
of wall time beside a CI run and seed 1 in 1,353 s, and both meet the
requirement's 99.5%.

| Seed | Unchanged | Detected | Missed | Detected of the upsets that changed the result | Target |
|---|---|---|---|---|---|
| 1 | 4,503 | 496 | 1 | 496 of 497 (99.80%) | 99.5%, met |
| 2 | 4,498 | 502 | 0 | 502 of 502 (100.00%) | 99.5%, met |

Seed 1 missed one upset: bit 1 of the exponentiation sequencer's unit
register (`u_expseq.u_run.unit_reg`) at t0 + 11,056 of a DH_MODEXP job of
class 1, which ended OK with a wrong result (see the known issues). One
upset of each seed ended with FAULT after the job's outputs had been
written, which the classifier counts as detected because the outputs equal
the fault-free run (see below). The tables by job and by unit
below are those of the run before, on commit 7fbc0d0, which had four
misses. That run took four processes a seed, 5,291 s (seed 1) and 3,760 s
(seed 2) of wall time on a machine shared with other work. Its design had
the DMA write queues voted, the multipliers' pending marks and start counts
held with their complements and the X25519 result checks, and both of its
seeds met the requirement's 99.5%.

| Seed | Unchanged | Detected | Missed | Detected of the upsets that changed the result | Target |
|---|---|---|---|---|---|
| 1 | 4,500 | 498 | 2 | 498 of 500 (99.60%) | 99.5%, met |
| 2 | 4,561 | 437 | 2 | 437 of 439 (99.54%) | 99.5%, met |

So 2 of the 5,000 upsets of each seed were missed.

| Job | Seed 1 upsets | Detected | Missed | Seed 2 upsets | Detected | Missed |
|---|---|---|---|---|---|---|
| RSA_PRIVATE_CRT class 1 | 2,409 | 201 | 1 | 2,340 | 179 | 2 |
| DH_MODEXP class 1 | 1,467 | 181 | 1 | 1,508 | 177 | 0 |
| X25519 | 279 | 20 | 0 | 343 | 19 | 0 |
| ECDH P-256 | 312 | 33 | 0 | 281 | 13 | 0 |
| ECDSA_SIGN P-256 | 312 | 37 | 0 | 305 | 33 | 0 |
| ECDH P-384 | 128 | 15 | 0 | 138 | 9 | 0 |
| ECDH P-521 | 93 | 11 | 0 | 85 | 7 | 0 |

| Unit | Seed 1 upsets | Detected | Missed | Seed 2 upsets | Detected | Missed |
|---|---|---|---|---|---|---|
| MM0 | 1,865 | 139 | 1 | 1,833 | 122 | 0 |
| MM1 | 1,869 | 122 | 0 | 1,925 | 110 | 1 |
| Arithmetic | 348 | 27 | 1 | 328 | 26 | 0 |
| Field register file | 451 | 16 | 0 | 445 | 9 | 0 |
| ECC sequencer | 126 | 58 | 0 | 113 | 38 | 1 |
| Exponentiation sequencer | 121 | 61 | 0 | 135 | 67 | 0 |
| Validator | 24 | 10 | 0 | 18 | 4 | 0 |
| Release gate | 16 | 1 | 0 | 12 | 1 | 0 |
| DMA data path | 180 | 64 | 0 | 191 | 60 | 0 |

Every miss, with its register, bit, cycle from the descriptor read (t0) and
job, and the change made since:

| Seed | Job | Register, bit, cycle | Outcome | Since |
|---|---|---|---|---|
| 1 | RSA_PRIVATE_CRT | `u_arith.u_modarith.u_lane0.fault_swap_reg`, bit 0, 15,562 | FAULT, destination and pair area as written | alarm after the last write response, now specified and counted as detected |
| 1 | DH_MODEXP | `u_arith.u_mm0.u_ctrl.row_op_reg`, bit 1, 31,291 | OK, wrong result | operation and write-back cycle of each controller stage held with their complements (CMD) |
| 2 | RSA_PRIVATE_CRT | `u_arith.u_mm1.mem_en_reg`, bit 0, 15,555 | FAULT, destination and pair area as written | as the first row |
| 2 | RSA_PRIVATE_CRT | `u_ecc.u_seq.up_reg`, bit 5, 15,577 | FAULT, destination and pair area as written | as the first row |

Three of the four misses are of one kind. The upset raised the alarm 13 to
37 cycles after the job's last write response of its destination and pair
area, when the job no longer held its operand bank, so it posted FAULT over
the checked result and the refreshed pair, which equal the fault-free run.
The campaign counted that as missed because the destination was not zero.
The specification now says what such a job leaves (FAULT, its outputs as
written), and the campaign's classifier counts it as detected when the
outputs equal the fault-free run. Replayed one at a time on the campaign's
build with that classifier, the two seed 2 upsets end detected. The figures
above are those of the full runs, with the classifier of their time.
`test-top-private-upsets-late` repeats the two seed 2 upsets at the
campaign's cycles. The run above, on commit 406ae2d, has these changes.

The fourth miss turned a ladder step on MM0 into LOADW, which writes nothing
back, and a skipped step whose swap bit is clear keeps R1 = R0 b', so the
ladder check held and the job ended OK with a wrong result. Each
multiplier's controller now holds a product's operation and write-back cycle
with their complements in all three of its stages, and a mismatch raises
cause CMD. `test-top-upsets-rowop` repeats that upset, flips each stage and
complement, and flips the row operation in the other products of the DH,
RSA_PRIVATE_CRT and P-256 ECDH programs, and each job ends in FAULT with
cause CMD.

The run before, on commit 6b1d338, detected 426 of 430 upsets (99.07%) on
seed 1 and 373 of 384 (97.14%) on seed 2. Its 15 misses, ten of the DMA
write path's beat and place queues, three of the multipliers' pending marks
and start count and two of the X25519 inversion, led to the voted write
queues, the complements of the pending marks and the start count and the
X25519 result checks. `test-top-keys-fault-place-count`,
`test-top-private-upsets-ladder`, `test-top-private-upsets-start`,
`test-top-ecc-upsets`, `test-top-upsets-place`, `test-top-upsets-pending`
and `test-top-upsets-quotient` repeat them on the current design, and each
job ends in FAULT with the alarm cause of the register's check.

Coverage of the shipped RTL over the tests of `make test`, each run on its
coverage build (`make coverage` at the end of the last `.ci/run`, on commit
406ae2d):

| Unit | Lines | Branches |
|---|---|---|
| common | 127 of 128 (99.2%) | 111 of 113 (98.2%) |
| dma | 579 of 580 (99.8%) | 715 of 716 (99.9%) |
| ecc | 2,208 of 2,212 (99.8%) | 2,335 of 2,339 (99.8%) |
| entropy | 29 of 29 (100%) | 36 of 36 (100%) |
| faultmon | 56 of 56 (100%) | 62 of 62 (100%) |
| jobpath | 897 of 987 (90.9%) | 658 of 752 (87.5%) |
| keystore | 379 of 379 (100%) | 453 of 454 (99.8%) |
| modarith | 461 of 461 (100%) | 576 of 576 (100%) |
| multiplier | 645 of 663 (97.3%) | 804 of 824 (97.6%) |
| opmem | 110 of 110 (100%) | 127 of 127 (100%) |
| regs | 251 of 251 (100%) | 294 of 294 (100%) |
| scheduler | 20 of 20 (100%) | 24 of 24 (100%) |
| sequencer | 891 of 901 (98.9%) | 1,036 of 1,047 (98.9%) |
| top | 10 of 10 (100%) | 4 of 4 (100%) |
| total | 6,663 of 6,787 (98.2%) | 7,235 of 7,368 (98.2%) |

Verilator counts a line point per block and a branch point per arm of an
`if`, `?:` or `case`, so these are block figures, not statement figures. No
point is excluded, and all 70 cover points were hit. Five shipped files hold
continuous assignments alone and so no line point (`rpk_cmd_mux.v`,
`rpk_dma_window.v`, `rpk_mm_rows.v`, `rpk_mm_tiles.v` and `rpk_mul16.v`).
The job path's branch figure is below 90% on its own, the total is above.

Mutants (`make mutants`, in the last `.ci/run`): 41 of the 46 rows of
`dv/mutants/mutants.tsv` are killed by their tests and the other 5 are
proved equivalent, so the score is 46 of 46 with no row waived
(`dv/mutants/waivers.txt` is empty). M11 moved to `dv/mutants/retired.tsv`
when its line went with the votes of the DMA read path.

Five mutants of `dv/mutants/mutants.tsv` survive their tests and are proved
equivalent to the design by eqy, each with the `ID.eqy` of its folder under
`dv/mutants/proofs/`, whose README gives the reason. A failed, undecided or
timed-out proof counts as a surviving mutant. The CPU seconds include the
row's copy of the tree. M09's figure was measured alone, the others in the
`make mutants JOBS=3` run of the CPU budget.

| Row | Unit | eqy strategy | CPU seconds | Target |
|---|---|---|---|---|
| M04 | modarith | SAT, then ABC's pdr | 78 | `make mutants JOBS=3` |
| M06 | opmem | SAT, then ABC's pdr | 57 | `make mutants JOBS=3` |
| M09 | entropy | SAT, then ABC's signal correspondence (scorr) and pdr | 14 | `make mutants MUTANTS=M09` |
| M18 | sequencer | SAT, then ABC's pdr | 12 | `make mutants JOBS=3` |
| M33 | keystore | SAT | 29 | `make mutants JOBS=3` |

## Known issues

Each line names a feature not yet built, a missed figure or a failing test
(`dv/known_failures.txt` lists the failing test targets, which still run).

- A P-256 ECDSA signature takes 104,944 cycles against the requirement of
  90,000 (`make ecdsa-cycles`, which fails on this line, as does
  `test-top-ecdsa-sign-target` in `make test`, which is listed in
  `dv/known_failures.txt`). Of the sequencer's 104,663 cycles (`make
  ecc-step`), the start point, the pass that forms 2P and the ladder take
  92,535, the shared inversion loop 10,579, the nonce from the first fold to
  the conversion of Z 343, the digest shift 448 and the rest 758. A ladder
  step at the plan's 215 cycles would bring the span to about 81,600. No
  check or blinding was weakened to save cycles.
- Every blinded scalar is formed twice on the same word multiply-accumulate
  with the same inputs. An upset of one formation is caught, but a fault that
  gives the same wrong words both times is not. The two formations and their
  compare add 72 cycles ahead of the P-256 ECDH ladder.
- An upset of the nonce fold itself goes unseen. It gives another nonce,
  which the sign checks accept because s is formed and checked with the
  nonce as stored, or one that fails those checks.
- One upset of the current design's fault campaign (`make faults`, seed 1)
  ends OK with a wrong result: bit 1 of the exponentiation sequencer's unit
  register (`u_expseq.u_run.unit_reg`) flipped at t0 + 11,056 of a
  DH_MODEXP job of class 1. The register is not held with a complement, and
  the cause of the wrong result (which command went to which unit, and why
  the ladder, pair and unblinding checks agreed) has not been traced. The
  campaign found it at the end of the work on this design, and it has no
  directed test yet.
- The span watchdog watches a job from its validator's start to its
  sequencer's done. A hang before the validator starts (a fill whose read
  responses never come) or after the release decision (a drain or a
  completion write that never ends) is not detected by it. No formal proof
  covers the watchdog; `make test-watchdog` and `make
  test-top-keys-fault-span` test it in simulation.
- The ECC T_SEQ figures are held twice, in the specification's table and as
  named constants in `rtl/rpk_job_spans.v`. A change to the ECC microcode
  must update both. `make test-watchdog` fails while the two differ, and
  an ECC job whose sequencer no longer meets the constant ends in the SPAN
  alarm.
- c' is formed on lane 0 from the products of multiplier 0 and again on
  lane 1 from those of multiplier 1, and lane 1 compares the two. Both lanes
  read and write through the arithmetic unit's one memory port, so a lasting
  fault of its read or write data outside the SECDED code bends both
  formations alike, and this compare does not catch it. `make test-expseq`
  and `make test-top-private-upsets-blinding` hold a bit of lane 0's write
  register at 1 through both formations, and `make test-expseq` also a bit
  of its read register. No test holds a bit of the shared port.
- The place fold checks a read against the place it was issued for. An
  upset of the issuing state itself (the job controller's active bank, an
  address counter of the arithmetic, the first word that the drain list
  gives a command) reads a word whose fold matches the place issued, and the
  fold does not catch it. The drain's expected bank comes from the job
  table's complement rail, so an upset of the job's bank register is caught.
- Eight check bits hold 128 folds, so some places share one: word addresses
  that differ in bits 0, 1 and 6, for example. A read that an upset moves to
  such a place is not caught by the fold. Places one or two bits apart, or
  less than 56 words apart, never share a fold.
- A word with a single-bit data error that is also read from another place
  leaves an odd syndrome, which can match a data column, and the arithmetic
  port then corrects it into a wrong word without a flag. This takes two
  faults in one word.
- The DMA's write direction votes the pointers and counts of its queues,
  the first mark and length of each queued burst, its response entries, its
  control state and every burst mark, and also the command's address, ring
  and tag, the address and tag of the burst presented, and the code, tag and
  valid bit of its response register. A single upset of these neither moves
  a beat, nor sends a burst to another address, nor posts a response with
  another tag or code, and the job ends with the alarm (`make
  test-top-keys-fault-place-count`). The burst's tag reaches only
  `wr_aw_tag`, which the top leaves open. An upset of the response in the
  cycle that delivers it raises the alarm after the job has given up its
  bank, so the job posts FAULT and its destination keeps the checked result
  already acknowledged, as the specification has it for a job that holds no
  bank. The write command's byte count, first word, bank and byte order and
  the reader's field state stay single. The place check ends an upset of the
  word, bank or order, or of a byte count that changes the number of words,
  with INTEGRITY, but a byte count that changes only within the last word
  can move the strobes of the command's last beat by a few bytes, which was
  found by reasoning and is not tested. The read direction votes its
  control state, the pointers, counts
  and entries of its context, end and beat queues (all but the data words),
  the command's address, ring and tag, the burst's address, length and tag,
  the first, token and descriptor marks and the response, so a single upset
  of these neither reads another address nor loses, repeats or cuts short a
  read burst, and the job ends with the alarm (the fill rows of the same
  test). The packer's field state is single: the word address, index and
  count, bank and byte order of the command being packed, and its error
  and flush marks. An upset there can write a word of the fill to another
  place in the job's bank or leave one unwritten, and can turn a bus error
  into OK, which was found by reasoning and is not tested.
- The place queue's vote is the only guard of its count and pointers. On a
  copy of the design built without the vote, five rows of
  `test-top-upsets-place` (the count lowered, the read pointer moved, the
  write pointer moved by two, all in the drain of RSA_PRIVATE_CRT) ended
  with a record that reads OK over a wrong destination instead of
  INTEGRITY. For the lowered count the destination and the record itself
  were written as zeros (DONE 0, TAG 0) and the pair area went without
  strobes. The count raised to 8 or 9 left the job without a record. In the
  design this takes the same upset in two of the three copies.
- An alarm that rises one or two cycles after a job's last write response
  of its destination and pair area still finds the job draining. Its
  destination is rewritten with zeros and its pair area keeps the refreshed
  pair, which the specification allows. The fault campaign counts that end
  as missed (pair area changed), and the bench expects the pair's beats
  without strobes after FAULT, so both are stricter than the specification
  there. This was found by reasoning from the RTL, and no test raises the
  alarm in that window. `make test-top-private-upsets-late` covers the
  alarm from the third cycle on, where the job keeps its outputs.
- BAD_NONCE is tested only with s = 0; an r of 0 cannot be constructed.
- The verify case with x(R) at or above n runs on P-256 and P-384 only. It
  exists on P-521 too, where n is below p, but is not run there for time.
- `make synth-ecc` synthesizes the ECC complex alone. Its worst path is the
  one from the microcode ROM to its parity check that a run by hand had seen
  miss, now from field lane 0's `done_reg` through the fetch into the parity
  bit of `u_seq.ir_reg`. It meets the clock by 350.2 ps with the synthesis
  derate. No run of this target without the derate has been made, so its
  margin without it is not known.
- The P-256 ladder step takes 288 cycles against the plan's 215 (`make
  ecc-step`). Every product of the step moves its result to the field
  register file, and such a product reports done 37 cycles after its issue
  (`RPK_T_MM_MOVE(4)`) with one move per multiplier at a time, so the seven
  products a multiplier runs in a step take 259 cycles whatever the order.
  The other 29 cycles are the turn between steps, where the final additions,
  the swaps of X and Z and the first loads run while the multipliers wait.
  Two schedules were tried against the 215 cycles. The one built orders the
  in-order program so that the next product's operands are loaded into the
  operand copies while a product runs (288 cycles, from 387). The other runs
  the addition's first products on the pair before its swap, since they do
  not depend on it. It was measured only in a cycle model of the issue
  rules, at 288 and 308 cycles for two orders, and was not built. Reaching
  215 cycles needs the multipliers to start a product whose result moves
  about every 24 cycles, as MUL_OUT products do, which the arithmetic
  complex does not offer. ECDH on P-256 therefore takes 103,325 cycles (`make
  ecc-cycles`). The X25519 step, bound by its chain of three dependent
  products, takes 156.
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
- The path report meets 400 MHz only with the synthesis derate of 15% on the
  layout estimate (`tools/synth.tcl`). Without it, the multiplier alone still
  missed by 146.6 ps after the lane operand copies (`make synth-mm`), and with
  a derate of a tenth the whole instance missed by 84.1 ps (`make synth`),
  both on earlier RTL. The synthesizer's choices move from run to run, so a
  small change elsewhere can move a margin of tens of picoseconds either way.
  The quotient datapath's carry word, the constant unit's word multiply and
  the lane's 128-bit product add are unchanged, and the word multiply is no
  longer among the 20 worst endpoints. The lane operand copies cost about
  21,000 cells and 2,300 um^2 a multiplier, because each copy gets its own
  select of the X or T word.
- `make synth` misses 400 MHz by 96.7 ps on the current RTL. The path
  starts at a copy of the DMA read command's ring, runs through its vote,
  the select of the ring's window base and limit (72 loads), the compare of
  the command's first and last beat against the window and the refusal, and
  ends in the count of the read end queue. Before the read path's votes the
  same path took the ring from one register, and `make synth` met the clock
  by 34.9 ps. The fix that keeps the cycle count is to select the window at
  the command's intake into registers held three times and voted, so that
  the compare starts from a register. It has not been made. The 20 worst
  endpoints all lie on this path and miss by 47.7 ps or more.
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
  copy fails with KEY_SLOT, and so does a job whose pair write-back into
  another slot of that RAM is turned away. Such a job writes zeros over its
  destination and its slot keeps the old pair for the next job (`make
  test-keystore`). Zeroizes of some slots of a RAM can therefore fail the
  jobs of its other slots, with KEY_SLOT, which may be retried. A load
  header that waits holds the key port for every slot.
- A slot's refreshed pair is committed at release, before a later WRITE_BUS
  or INTEGRITY of the destination is known, so a slot pair can advance where
  an inline pair would stay.
- The flush request of the DMA (`drop`) comes from the engine abort, the
  zeroize and the register that holds it until the master is idle. The hold
  register keeps a complement that follows its own rail, so the request
  reaches the last register before the write data as a true and a
  complement rail, either of which is obeyed, and a hold pair that splits
  raises STATE (`make test-top-keys-fault-place-count`). The zeroize is the
  OR of the fault monitor's two rails, so no single upset lowers it. The
  engine abort is one register of the register file with a parity copy. An
  upset that clears it during an abort raises PARITY, and the zeroize of
  the alarm takes over the flush two cycles later, but in those two cycles
  the DMA can issue a burst and load beats with their strobes on, which
  writes a checked result or zeros over a destination but never over a pair
  area, whose keep pair still holds the strobes off. The parity copy is not
  taken as the complement rail, because an upset of it would then hold the
  flush until reset and keep the failed jobs from writing zeros and posting
  FAULT. This was found by reasoning and is not tested.
- The zeroization bound of 2,100 cycles assumes that the slave accepts a
  write beat already presented on the bus within it.
- Synthesis keeps every copy of every listed register (`make synth`), but
  reports that the copies of the second modular lane's swap rail and 20 more
  share gates before their inputs, and that its search for shared gates was
  cut short for the first multiplier's next swap rail and 105 more, so one
  upset there can reach more than one copy. `make synth-ecc` reports shared
  gates for the second field lane's swap rail and two more. The report names
  only the first register of each group, so the others are not known by
  name. Its self-check of `make synth` proved the netlist step by step except
  for 622 of 11,986 word rewrites, which it only simulated, and no
  equivalence check of the whole instance has been run.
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

- The top-level scan cannot see the blinded exponents, because the ports do
  not show which entropy words a job took. The entropy words themselves are
  scanned.
- The sequencer testbench injects the directed upsets of the private
  operations (blinding product, pair, swap rail, exponent bit, loop counter).
  At the top level the fault points of `dv/tests/cases/fault_points.txt` are
  injected on RSA_PUBLIC, RSA_PRIVATE_CRT and ECDH jobs, one upset each. The
  keep, flush and integrity rails of the write channel, both rails of the key
  store's command refusal, the complement rail of its pair refusal, one burst
  counter of each direction and the fill and drain counters are upset once
  each there.
  The other DMA counters (beats and bursts of the command being split, write
  address credits and responses, read bursts received) and the response
  counters of the fill and drain are voted in the same way but not upset at
  the top level. The upsets of `dv/tests/cases/place_points.txt` (`make
  test-top-keys-fault-place`) run with the bound checkers off from the flip,
  because they break the invariants that the checkers hold.
- The whole multiplier's layout (`make pnr-rpk_mm`) misses its timing
  targets after two attempts. The first, of 422,162 cells, was stopped in
  global placement after 34 minutes with the machine's load near 30. The
  second, of the 443,542 cells that synthesis now gives, placed them without
  the placer's timing- and routability-driven modes and skipped the repair
  after global routing (`syn/pnr/rpk_mm/config.mk`). Every net is routed
  with no router DRC violation, but the report check fails on -148.2 ps of
  setup slack at WC, -0.9 ps of hold slack at BC and one slew violation
  (figures in the layout table). Global placement took 13.2 min, the clock
  tree and its repair 26.6, global routing 12.0 and detailed routing 38.0,
  on four cores with the machine's load between 18 and 39 and at most
  8.3 GB. The repair after the clock tree had met setup and hold with
  placement wires alone, with 24,158 hold buffers, because the tree reaches
  the registers 430 to 438 ps late while the ports' minimum input delay of
  50 ps is taken against the ideal clock. A port clock latency as in the
  operand memory's constraints and the repair after global routing are not
  yet tried. The abstract and timing model had not been written when the run
  was stopped for the time there was, and the routed netlist has not been
  checked for equivalence. `make pnr` lays out the lane and the quotient
  datapath of the multiplier instead, each synthesized alone.
- The rest of the instance, with both multipliers as hard macros
  (`syn/pnr/rpk_top`, `make pnr-rpk_top`), was not laid out, since it needs
  the multiplier's abstract, which neither attempt at the multiplier
  reached. `make pnr` lays out the key store and the
  operand memory, each with its four RAM macros at full size, in its place;
  the DMA, sequencers, ECC complex, modular arithmetic, register slave and
  job controller have no layout.
- The equivalence check of the whole multiplier's netlist
  (`make equiv-syn-rpk_mm`) ends with no answer after 3,000 seconds; the
  machine ran out of memory once in that run and stopped its search process
  at 4.5 GB, which the checker started again. The units are proved one
  by one instead (`make equiv-units-rpk_mm`), each synthesized alone, not in
  the netlist that synthesis of the whole multiplier writes.
- The top-level cases on the netlist (`make test-gate-crt-class-1` and `make
  test-gate-ecc-ecdh-p256`) run one seed each, at zero delay, outside `make
  ci`, and their build needs about 9 GB. Both used to fail with an alarm of
  cause ECC early in the first job. The fault lay in the rewrite of the
  netlist (`dv/gate/flatten_netlist.py`), which took the nets whose drivers
  it must keep from the text of each macro pin's connection, so the nets of
  a bus, connected as a concatenation, were folded like any other. The
  inverters and buffers that drive 17 address and 62 write data nets of the
  four operand memory macros were dropped, and the simulator's build took
  those nets as undriven implicit wires. With the rewrite corrected both
  cases pass. The unit harnesses of the multiplier and the key store read
  internal signals, so they do not run on a netlist.
- `make ci` meets its CPU aim with little room. Its last run here
  (`.ci/run` on eight cores shared with a fault campaign) took 170
  CPU-minutes of user time against about 180 and 36.7 minutes of wall
  against the aim of thirty, at a load of about 25. A two-core machine is
  not measured. At this CPU time it would need at least 85 minutes, and the
  top-level coverage model, whose build takes about 6 CPU-minutes, holds
  back every top-level test. Tests added to `make test` spend the remaining
  margin of about 10 CPU-minutes.
- `make ci` no longer runs RSA_PRIVATE_CRT at classes 7 and 8, ECDSA_VERIFY
  and the edge digests on P-521 at the top level, or the short runs of the
  leakage and fault campaigns, and nothing shorter in it checks them. They
  run in `make test-long` (see "Runs outside make ci").
- `rpk_top.v` (1,191 lines, nearly all port connections), `rpk_const.v`
  (635), `rpk_keystore.v` (657) and `rpk_eccseq.v` (679) are above 600 lines
  in total, with fewer than 600 lines of logic each.
