# Richmond-PKA

Richmond-PKA is a hardened public-key engine in Verilog-2005. Jobs arrive as
64-byte descriptors in four rings in system memory. The engine fetches them
and their operands over a 128-bit AXI4 master into a two-bank operand memory
with SECDED, runs them on two radix-2^64 Montgomery multipliers and a modular
arithmetic unit, and writes the result and a completion record back. A job's
cycle count depends only on its opcode and length class, and a job whose
checks fail writes zeros over its destination.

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

- RSA_PUBLIC and RSA_PRIVATE_CRT (512 to 4,096 bits), DH_MODEXP, ECDH and
  ECDSA sign and verify on P-256, P-384 and P-521, and X25519.
- AXI4-Lite register slave, four rings with weighted round-robin, per-ring
  windows and interrupts, parity on every configuration register.
- AXI4 master, 128-bit data, 48-bit addresses, eight reads and eight writes
  outstanding, a release gate held as complementary pairs and voted counters.
- Operand memory of two banks of 2048 x 72 bits with SECDED and each word's
  place folded into its check bits.
- Two radix-2^64 FIOS Montgomery multipliers with a masked ladder swap on a
  dual-rail mask, and a constant unit for W, R mod N and R^2 mod N.
- ECC complex with a microcoded sequencer, a field register file and a
  generated curve table, running regular ladders on blinded scalars.
- Blinding of messages, exponents and scalars with fresh entropy, blinded
  exponents and scalars formed twice, and result checks before release.
- Key store of eight write-only slots with zeroization by command, abort,
  alarm and reset, and a fault monitor with a sticky alarm and span watchdog.

The specification is [doc/interface.rst](doc/interface.rst), the internal
structure [doc/microarchitecture.rst](doc/microarchitecture.rst), the tests
[doc/test_plan.rst](doc/test_plan.rst), the review findings
[doc/design_review.rst](doc/design_review.rst) and the measured figures and
known issues in full [doc/results.rst](doc/results.rst). The software view is
[sw/rpk_regs.h](sw/rpk_regs.h).

## Building and testing

```
make ci
```

`.ci/run` installs the packages it needs, checks for the open tools and runs
`make ci`, which ends with a `N passed, N failed` line. It runs these parts,
each also a target of its own.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | the unit and top-level tests, several at a time, on coverage builds |
| `make elab` | elaboration through the lint of synthesis |
| `make coverage` | line, branch and cover-point report of the data of the last `make test` (runs no test) |
| `make formal` | the proofs of `dv/formal` |
| `make mutants` | the RTL mutants of `dv/mutants/mutants.tsv`, each applied to a copy of the tree |

`COVERAGE=` builds the test models without coverage. `dv/known_failures.txt`
lists the failing targets, which still run. Synthesis, the router, the
simulator and the equivalence checker are reached through make includes in
[tools/](tools/README.rst), which names the tools.

### Runs outside make ci

| Target | What it runs | Checked in `make ci` by |
|---|---|---|
| `make synth-mm`, `synth-ecc`, `synth` | synthesis at 400 MHz of the multiplier, the ECC complex and the whole instance, with the reset timed as an input, failing on a negative worst slack, an untimed or failing reset path or a lost kept copy | `make elab` (elaboration only) |
| `make pnr` | a layout of every unit, one after the other, from one configuration and one constraint file (`syn/pnr`), with the report check (`make pnr-check` alone, `make pnr-<unit>` for one unit); paths between units are timed by `make synth` on the whole instance | nothing |
| `make pnr-rpk_mm` | the multiplier over its units' abstracts (not routed, see the known issues) | nothing |
| `make equiv`, `equiv-units-rpk_mm` | equivalence of every routed netlist with its RTL, and of the multiplier's units and its top with the units as boxes | nothing |
| `make test-gate` | `test-gate-reset`, `test-gate-cells`, `test-gate-crt-class-1` and `test-gate-ecc-ecdh-p256` on the netlist of `make synth` | nothing on a netlist (the same jobs on the RTL in `test-top-crt-classes` and `test-top-ecc-ecdh`) |
| `make welch`, `welch-negative` | the fixed-versus-random leakage campaign on the design and on a copy without blinding | nothing |
| `make faults` | 5,000 single-bit upsets a seed (`FAULTS_SEED=N`) | the directed upsets of earlier misses (`test-top-upsets-*`, `test-top-private-upsets-*`), not the rate |
| `make figures` | the figure targets `rsa-public-cycles`, `rsa-crt-cycles`, `dh-cycles`, `ecc-cycles`, `ecdsa-cycles`, `ecc-step`, `mm-figures`, `modarith-figures`, `arith-figures` | every span against the model in the top-level tests, and the two cycle targets in `test-top-crt-target` and `test-top-ecdsa-sign-target` |
| `make test-top-second-sim-long` | the RSA_PUBLIC chosen and rejected operands on the second simulator | `test-top-second-sim` (the rejected operands) |
| `make test-long` | the long runs below | see each row |
| `test-top-crt-classes-large` | RSA_PRIVATE_CRT at classes 7 and 8 | nothing at these classes |
| `test-top-dh-classes-5`, `test-top-dh-classes-large`, `test-expseq-dh-long` | DH_MODEXP at classes 5 to 8, at the top level and in the sequencer bench | nothing at these classes (`test-top-dh-classes` at classes 1 to 4) |
| `test-expseq-class2`, `test-expseq-long` | the sequencer's private cases at class 2, CRT at classes 3 to 8 and DH at 3 and 4 | `test-expseq` (class 1), `test-top-crt-classes` (1 to 6), `test-top-dh-classes` (1 to 4) |
| `test-top-ecdsa-sign-p521` | ECDSA_SIGN on P-521 at the top level | `test-ecdsa` (P-521 signatures in the ECC unit bench) |
| `test-top-ecdsa-verify-p521`, `-edges-p521` | ECDSA_VERIFY and edge digests on P-521 at the top level | nothing on P-521 |
| `test-ecc-long`, `test-ecdsa-long` | eight random jobs per curve and every directed case on every curve in the ECC unit bench (about 15 minutes for ECC) | `test-ecc`, `test-ecc-wide`, `test-ecdsa`, `test-ecdsa-verify` |
| `test-frf-long` | ten times the field register file's random traffic on four seeds | `test-frf` |
| `test-top-random-mix-3`, `-4` | the random mix on seeds 3 and 4 | seeds 1 and 2 |
| `test-top-keys-random-2` to `-5` | slot-key jobs beside zeroizations, loads and ring aborts on seeds 2 to 5 | seed 1 |
| `test-top-private-random-1` to `-4`, `test-top-ecc-random-1`, `-2`, `test-top-ecdsa-random-1`, `-2` | random jobs in queues | `test-top-private-scan`, `test-top-ecc-scan`, `test-top-ecdsa-scan` (jobs on two rings) |
| `test-top-welch-short`, `test-top-faults-short` | the campaigns' machinery on their own builds | nothing |
| `test-top-decoder-all-classes` | RSA_PRIVATE_CRT from an empty slot at classes 1 to 8 | `test-top-decoder` (classes 1 and 2), `test-top-crt-classes` (spans of 1 to 6) |
| `test-top-crt-chosen-full` | 2 R^-1, all ones R^-1, a zero run and 1 on the 2,047-bit modulus | `test-top-crt-chosen` (these at class 1, five others on the short modulus) |
| `test-top-crt-malformed-full`, `test-top-dh-malformed-full` | every malformed case at class 2 | the same tests (every case at class 1, the first of each code at class 2) |
| `test-top-ecc-ecdh-full`, `test-top-ecc-x25519-full` | a second P-256 job with each key source, more X25519 inline and slot jobs | the same tests (one random job with each key source per curve) |
| `test-top-ecc-reject-wide-full` | a point off the curve with an inline key on P-384 and P-521 | `test-top-ecc-spans` (off the curve with a slot key on both) |
| `test-top-ecc-spans-full` | KEY_SLOT from a slot of another curve on P-384 and P-521 | the same test on P-256 and X25519, with the span of every curve |
| `test-top-ecdsa-verify-full` | a second OpenSSL signature and a flipped low digest bit on P-256 | the same test (one signature, a flipped digest bit) |
| `test-top-ecdsa-verify-reject-full` | s = 0 and r = n on P-256 | `test-top-ecdsa-verify-reject` (r = 0, s = n), `test-ecdsa-verify` (all four) |
| `test-top-ecdsa-verify-p384-full` | a valid signature and a flipped digest bit on P-384 | `test-top-ecdsa-verify-p384` (OK and BAD_SIGNATURE with x(R) in [n, p)) |
| `test-top-dma-upsets-p521` | a byte count upset that moves the strobes of a P-521 result's last beat | `test-top-dma-upsets-strobes` (the strobe count of an RSA_PUBLIC result) |
| `test-top-rules-alarm-read-register-wide` | the key store's read registers after the alarm, with a class 8 key's refreshed pair in the last word swept | `test-top-rules-alarm-read-register` (the same check with set words) |
| `test-topsmoke-full` | ECDH on P-521 and second P-384 and X25519 jobs in the smoke harness | `test-topsmoke`, `test-top-ecc-ecdh` (P-521) |
| `test-top-engine-abort-sweep-full` | the engine abort on every cycle around every completion record of four job mixes, with and without write backpressure | `test-top-engine-abort-sweep` (the first record of three queued jobs and an early failure), `test-top-engine-abort-record` |
| `test-top-engine-abort-banks-full` | the engine abort on every cycle of one and of three jobs' lives, checked against the operand bank clears (a few CPU hours) | `test-top-engine-abort-banks` (three cycles either side of each clear's start and end) |

## Measured results

Each figure was measured by the make target beside it. The runs, the tables
by class, curve, unit and seed, and the figures of earlier runs are in
[doc/results.rst](doc/results.rst).

| Figure | Measured | Target | Make target |
|---|---|---|---|
| RSA-2048 CRT private operation | 177,161 cycles | at most 180,000, met | `make rsa-crt-cycles`, `test-top-crt-target` |
| P-256 ECDSA signature | 81,234 cycles | at most 90,000, met | `make ecdsa-cycles`, `test-top-ecdsa-sign-target` |
| P-256 ladder step | 214 cycles | 215 (plan), met | `make ecc-step` |
| Welch max \|t\|, design | 3.32 | below 4.5, met | `make welch` |
| Welch max \|t\|, copy without blinding | 99.37 | at or above 4.5, met | `make welch-negative` |
| Fault detection, seed 1 | 786 of 787 (99.87%) | 99.5%, met | `make faults` |
| Fault detection, seed 2 | 817 of 818 (99.88%) | 99.5%, met | `make faults FAULTS_SEED=2` |
| Synthesis slack at 400 MHz, multiplier | +108.6 ps, reset paths +1,119.2 ps | 0 or more, met | `make synth-mm` |
| Synthesis slack at 400 MHz, ECC complex | +384.3 ps, reset paths +1,034.3 ps | 0 or more, met | `make synth-ecc` |
| Synthesis slack at 400 MHz, whole instance | +17.3 ps, reset paths +232.4 ps (1,848,923 cells) | 0 or more, met | `make synth` |
| Line coverage | 7,469 of 7,612 (98.1%) | 90%, met | `make coverage` |
| Branch coverage | 7,925 of 8,087 (98.0%) | 90%, met | `make coverage` |
| Formal proofs | 6 of 6 pass, unbounded | all pass, met | `make formal` |
| Mutants | 66 of 67 (58 killed, 8 proved equivalent), M71 waived | every row killed or proved, at most two waived, met | `make mutants` |
| CPU time of `make ci` | 142.4 CPU-minutes (user) | about 180, met | `.ci/run` |
| Wall time of `make ci`, eight cores | 18.7 minutes | about 30, met | `.ci/run` |
| Layouts of the units | 31 of 31 rows meet every target on the landed RTL, the field register file as one block at 8 registers. The multiplier's top over its units is not routed. Table in [doc/layout.rst](doc/layout.rst). | every net routed, no DRC, no negative slack, no slew, capacitance or fan-out violation | `make pnr` |
| Equivalence | 31 of 31 routed unit netlists proved on the landed RTL, and the multiplier's six units and its top with them as boxes (its RTL unchanged since that run) | proved | `make equiv`, `make equiv-units-rpk_mm` |
| Gate-level tests on the netlist of the landed RTL | reset, cells and both top-level cases pass, spans equal to the model | pass | `make test-gate` |

## Known issues

Each line names a feature not yet built, a missed figure, a failing test or a
weakness, with its reason. [doc/results.rst](doc/results.rst), "Known issues in
detail", gives the longer ones in full.

- The m=4 dependent product takes 34 cycles against the plan's 30 or less (`make mm-figures`). Its first quotient needs word 0 of the previous result, final only a cycle before the done.
- The margin of `make synth` (+17.3 ps, in the multipliers' quotient stages) moves by up to about 150 ps between runs whose RTL differs far from the worst path, because the synthesizer's buffering of wide nets changes with the whole netlist, so every RTL change needs a new run, which now fails on a negative slack. Timing the reset as an input took the same RTL from +87.8 to +11.7 ps.
- The field register file is laid out as one block at 8 registers (`make pnr-rpk_ecc_frf`), because the whole block takes 285,841 cells at its 32 registers, past what one layout takes. The full size is not laid out as one block.
- The multiplier's top over its units' abstracts (`make pnr-rpk_mm`) is not routed. Its third run was stopped in global placement, with an estimated worst setup of -1,830 ps at WC and the routes at up to eight times the capacity of the fullest tiles, because the stores send their whole words to the top and three paths cross two units' logic in one cycle (`doc/layout.rst`). `rpk_top`, `rpk_arith` and `rpk_ecc` are not laid out as tops.
- The port constraints of the layouts give the virtual clock one latency for both corners, so port hold checks are pessimistic, and units whose die is set by their pins spread their cells thinly, so their area and wire figures do not stand for the instance's floorplan.
- Each seed of `make faults` counts one miss, and neither released a wrong result: a pair cut short by the alarm (seed 1) and a job failed by the alarm before its fill, which writes nothing to its destination (seed 2), both as the specification gives. The campaign ran on commit 56b749f, before the constant unit's rebuild, the other retiming of the last synthesis runs and the completion writer's and write response's new copies, whose registers it therefore does not draw.
- A flip of a field of the exponentiation sequencer's fetched entry can still send one wrong command in the cycle of the flip. STATE follows a cycle later, because the complement compare is kept off the issue path, and the zeroization clears what the command wrote.
- The parity of the exponentiation sequencer's program table does not cover the adders that form addresses and lengths from the fetched row, nor the next program counter, which feeds both the counter and the table.
- `test-top-upsets-cmd` runs on seed 4, because the campaign's miss needs the dropped step's swap bit clear, which seed 1's first DH job does not give.
- The length check of every command against its unit's limit runs in `test-expseq` only up to the first ladder step of each class, and after it only in the long runs.
- The X25519 step and the inversion chains keep one move per multiplier at a time, because each is a chain of dependent products that pairing cannot shorten.
- The top-level test of several fault causes in one cycle pairs STATE, COUNTER and PARITY only.
- An upset of the fault monitor's own state after the alarm's zeroization has ended starts a second zeroization while the zero rewrites and FAULT records of the jobs in flight may already be going out, and the DMA's zeroize can then retire those writes with a bus error.
- The path report meets 400 MHz only with the synthesis derate of 15%. Without it the multiplier missed by 146.6 ps on earlier RTL, and `make synth-ecc` has never run without it.
- One upset can reach more than one copy of some registers, because synthesis reports shared gates before their inputs or cut its search for them short. Its self-check only simulated 622 of 11,986 word rewrites, and no equivalence check of the whole instance has run.
- The gate-level cases run one seed each at zero delay, outside `make ci`, with an 11 GB build. The multiplier's and key store's unit harnesses read internal signals, so they do not run on a netlist.
- A fault that gives the same wrong words in both formations of a blinded scalar is not caught, because both run on the same word multiply-accumulate with the same inputs.
- An upset of the ECDSA nonce fold itself goes unseen. It gives another nonce, which the sign checks accept because s is formed and checked with the nonce as stored.
- A lasting fault of the arithmetic unit's one memory port outside SECDED bends both formations of c' alike, so their compare misses it. No test holds a bit of the shared port.
- The place fold misses an upset of the issuing state (active bank, an arithmetic address counter, the drain list's first word), because the word read matches the place issued.
- The place fold misses a read moved to a place that shares its fold, because eight check bits hold 128 folds (for example addresses that differ in bits 0, 1 and 6).
- A word with a single-bit error that is also read from another place can be corrected into a wrong word without a flag. This takes two faults in one word.
- The place queue's vote is the only guard of its count and pointers. On a copy built without it five rows of `test-top-upsets-place` ended OK over a wrong destination, and in the design this takes two of three copies.
- The span watchdog misses a hang before the validator starts or after the release decision, because it watches a job only from its validator's start to its sequencer's done. No formal proof covers it.
- The ECC sequencer's busy mark, its per-multiplier wait counts and its check result, the exponentiation run logic's busy mark, timer, check code and check result are single registers, and the public path's up and down counts have only their sum check. These were found by reasoning and are not upset by any test.
- The descriptor addresses and byte counts held in `rpk_job_addr` carry no copy, so an upset there can send a read or write to another address inside the ring's window.
- The job controller's copies are compared in a register, so the alarm rises two cycles after a flip and the wrong value acts in between. A flip of the abort mark of a waiting job lets that job give up its bank and post FAULT without rewriting its destination.
- No test flips the integrity rails of the write path during a pair beat. That one such upset can only clear the strobes rests on their construction and on the assertion `a_integrity_pair`.
- `test-mm` draws its operands with OpenSSL's random generator, so its runs are not repeatable from its seed.
- Mutant M71, which lowers the count that holds a product behind the previous product's moving result, survives `test-mm` and `test-top-ecdsa-sign-target` and is waived, because no directed test of a short product issued at the earliest cycle behind a long one has been written.
- The ECC T_SEQ figures are held twice, in the specification and in `rtl/rpk_job_spans.v`, so a microcode change must update both (`make test-watchdog` fails while they differ).
- SLOT_ZEROIZE requests of one RAM back to back over several jobs can fail the jobs of its other slots with KEY_SLOT, because the sweep yields to them for at most 512 cycles. A waiting load header holds the key port for every slot.
- A slot's refreshed pair is committed at release, before a later WRITE_BUS or INTEGRITY is known, so a slot pair can advance where an inline pair would stay.
- The zeroization bound of 2,100 cycles assumes that the slave accepts a write beat already presented on the bus within it.
- An upset that sets the engine abort register lets the abort's clear drop the jobs in flight before the alarm rises two cycles later, so they post no FAULT record. An upset of a DMA kill mark during an abort can drop the count of a record that was written. The alarm follows in both cases, and the engine stops until reset.
- The completion writer's ring, code and interrupt fields, the descriptor unit's fetch points and the register file's HEAD and TAIL have no copy, so an upset there can count a record on another ring or fetch a descriptor twice without a fault. The operand memory's clear state (busy, bank, address, done) has no copy either.
- Under the alarm, a record counts by the alarm's rule only if the alarm has risen two cycles after the bus response, when the engine takes the response, so a record flushed by an engine abort and answered just before the alarm is counted as CPL_BUS.
- `test-top-engine-abort-banks-full` has run in full only for the one-job case, on the bank fix without the record fix, where its only five failures were the record fault (they pass on the landed RTL). Its three-job case ran from t0 + 16 to t0 + 915. `test-top-engine-abort-sweep-full` passed 671 of 671 runs on the record fix without the bank fix.
- The arithmetic unit's operand-memory port is not proved to serve one client a cycle, because the programs rely on the multipliers' fixed latency. An assertion checks it in simulation.
- The zeroization proofs cover the operand memory, the key store and the fault monitor, not the DMA beat buffers or the stores that clear in the zeroize cycle. The order proof starts at the claim, leaving the fetch order to the top-level tests, and the gate proof starts at the write command's gate pair.
- The top-level scan does not cover values derived from Z or the ladder's intermediate values. It cannot see the blinded exponents, because the ports do not show which entropy words a job took.
- The place upsets run with the bound checkers off from the flip, because they break the invariants that the checkers hold.
- BAD_NONCE is tested only with s = 0, because an r of 0 cannot be constructed.
- The verify case with x(R) at or above n runs on P-256 and P-384 only. It exists on P-521 too, where n is below p, but is not run there for time.
- The field register file is flops with a write port per writer and a read port per reader, so no access waits on another, and it is not banked as the plan has it.
- The P-384 ladder of ECDH and ECDSA runs eight scalar words (512 steps) instead of seven, because d + r n with 64 blinding bits leaves no room below 2^448 for the fixed top bit.
- Z is not drawn nonzero, so a Z of 0 modulo p fails a valid job, with the codes and the probabilities (at most 3 2^-256) that the specification gives.
- `make ci` took 142.4 CPU-minutes of user time and 18.7 minutes on eight cores, and a two-core machine is not measured. At this CPU time it would need at least 71 minutes there.
- `make ci` no longer runs RSA_PRIVATE_CRT at classes 7 and 8, ECDSA_VERIFY and the edge digests on P-521 at the top level, or the campaigns' short runs. Nothing shorter in it checks them, and they run in `make test-long`.
- `rpk_dma_wr.v` (1,047 lines of logic), `rpk_dma_rd.v` (927), `rpk_mm.v` (854) and `rpk_eccseq.v` (828) are past the 600 lines of logic at which a module is split, and are not yet split. `rpk_top.v` (1,237 lines, nearly all port connections), `rpk_const.v`, `rpk_keystore.v`, `rpk_expseq_run.v`, `rpk_job_ctrl.v`, `rpk_mm_ctrl.v`, `rpk_mm_quot.v` and `rpk_dma_wr_data.v` exceed 600 lines in total, with fewer than 600 lines of logic each.
