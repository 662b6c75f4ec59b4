# Richmond-PKA

Richmond-PKA is a hardened public-key engine in Verilog-2005. Jobs arrive as
64-byte descriptors in four rings in system memory. The engine fetches them
and their operands over a 128-bit AXI4 master into a two-bank operand memory
with SECDED, runs them on two radix-2^64 Montgomery multipliers and a modular
arithmetic unit, and writes the result and a completion record back. A job's
cycle count depends only on its opcode and length class, and a job whose
checks fail writes zeros over its destination. This release runs the RSA
public operation; the private, DH and ECC operations are specified in
doc/interface.rst but not yet built.

```
   s_axil ──► rpk_regs ──► ring_sched ──► rpk_desc ──► rpk_job_ctrl ──► rpk_cpl
                                              │             │ grant
   m_axi  ◄──► rpk_dma (rd, wr, pack, window, release gate) │
                   │                            validator, expseq
                   ▼                                    │ command port
               rpk_opmem (2 x 2048 x 72) ◄──► rpk_arith: MM0, MM1, modarith
   s_entropy ─► rpk_entropy
```

## Features

- AXI4-Lite register slave with a control page and four ring pages, weighted
  round-robin over the rings, descriptor prefetch one job ahead, per-ring
  windows checked before every access, per-ring interrupts and error counters
  by cause.
- AXI4 master with 128-bit data, 48-bit addresses, bursts of up to 16 beats
  that never cross 4 KiB, and up to eight reads and eight writes outstanding.
- Operand memory of two banks of 2048 x 72 bits (ASAP7 fakeram7_2048x39
  macros behind a RAM wrapper) with SECDED and a second check on the way to
  the bus.
- Two Montgomery multipliers (radix-2^64 FIOS, eight 64x64 lanes of 16x16
  tiles, dedicated quotient datapath, two interleaved contexts, branch-free
  final subtraction and masked ladder swap with a dual-rail mask).
- Modular arithmetic unit with two word-serial lanes and a constant unit
  (Newton W, R mod N, R^2 mod N).
- RSA public operation from 512 to 4,096 bits with input validation and a
  fixed schedule.

The specification is [doc/interface.rst](doc/interface.rst), the internal
structure is in [doc/microarchitecture.rst](doc/microarchitecture.rst), and
the review findings are in [doc/design_review.rst](doc/design_review.rst).
The software view is [sw/rpk_regs.h](sw/rpk_regs.h).

## Building and testing

```
make ci
```

runs lint (Verilator `-Wall` and slang on each shipped build), elaboration
through the synthesizer's lint, every unit and top-level test, and the 30
one-line RTL mutants of `dv/mutants/mutants.tsv` (deliberate test bugs, each
applied to a copy of the tree), and ends with a `N passed, N failed` line. `make lint`, `make test` and `make elab` run
the parts, and `make figures` prints the measured figures. Tool-specific
commands live in [tools/](tools/README.rst).

## Measured results

Every figure below was measured in simulation or synthesis by the make
target named with it.

RSA_PUBLIC span, descriptor read address to completion write address, one job
in flight (`make rsa-public-cycles`). Each value equals the specification's
formula and is the same for every input of its class, valid or rejected.

| Class | Modulus | Cycles |
|---|---|---|
| 1 | 512 | 2,322 |
| 2 | 1,024 | 5,156 |
| 3 | 1,536 | 10,324 |
| 4 | 2,048 | 17,476 |
| 5 | 2,560 | 26,612 |
| 6 | 3,072 | 37,732 |
| 7 | 3,584 | 50,836 |
| 8 | 4,096 | 65,924 |

Montgomery multiplier (`make mm-figures`), against the plan's lines:

| Figure | Cycles | Plan |
|---|---|---|
| Quotient loop t_i to t_(i+1) | 5 | at most 6 |
| Dependent product at m=4 | 34 | about 30 |
| Pair period at m=4 | 35 | 24 |
| Ladder step at m=16 (two contexts and turnaround) | 143 | at most 144 |
| Turnaround at m=16 | 15 | at most 16 |
| Ladder step at m=32 | 527 | |
| Single product at m=64 | 2,062 | |

Constant unit with a real multiplier (`make modarith-figures`): W in 64
cycles for any modulus, and R^2 mod N in 708, 1,904, 3,952, 6,768, 10,352,
14,704, 19,824 and 25,712 cycles for RSA classes 1 to 8.

Synthesis of the multiplier alone at 400 MHz, ASAP7 slow corner (`make
synth-mm`): 328,462 cells, of which 58,446 are registers, 47,788 um^2, and a
worst setup slack of -50.6 ps (from `op_n_reg` into a 16x16 tile of lane 2).

Synthesis of the whole instance at the same corner (`make synth`): 422,716
cells, of which 79,822 are registers, 75,441 um^2, and a worst setup slack of
-156.2 ps (from `w_reg` of MM0 into its quotient datapath). The second
multiplier is removed by synthesis in this build, because no present schedule
sends it a command, so this figure holds one multiplier.

The requirements' targets for the RSA-2048 CRT private operation (180,000
cycles), P-256 ECDSA signing (90,000 cycles), the Welch t-test and fault
detection are not measured yet, because those operations are not built.

## Known issues

Each line names a feature not yet built, a missed figure or a failing test
(`dv/known_failures.txt` lists the failing test targets, which still run).

- Only RSA_PUBLIC is implemented. RSA_PRIVATE_CRT, DH_MODEXP, ECDSA_SIGN,
  ECDSA_VERIFY, ECDH and X25519 complete with UNSUPPORTED as early errors.
- The key store, the ECC sequencer and the fault monitor are not built and
  not instantiated. `s_key_ready` stays low, SLOT_STATUS reads 0, slot zeroize
  commands have no effect, and `alarm` and `alarm_cause` stay 0.
- Without the fault monitor, a fault flag (swap rails, SECDED double error,
  gate code, state or counter mismatch, command to a busy unit) fails the job
  in flight with FAULT and a zeroed destination, but raises no alarm, does not
  zeroize the engine and does not stop dispatch.
- The multiplier misses 400 MHz at the slow corner by 50.6 ps after two
  attempts at the RTL (`make synth-mm`, best worst slack -50.6 ps), and the
  whole instance by 156.2 ps on a path of the same multiplier (`make synth`,
  run once). The synthesizer's own layout estimate reports both as met, but
  its timing report does not.
- The m=4 dependent product takes 34 cycles (plan about 30) and a new pair
  starts every 35 cycles (plan 24), because commands to one multiplier do not
  overlap. The ECC budget rests on these figures.
- The constant unit reduces R mod N only for moduli of 64m or 64m-1 bits, so
  R mod N and R^2 are wrong for the P-521 prime and order and the Curve25519
  group order (`test-modarith-wide` fails). Those constants are meant to come
  from the curve constant table, which is not built.
- Exact spans are specified and checked for one job in flight. Queued jobs
  follow the specification's queued-job rule, which the testbench checks
  exactly only where the fill's start is visible at the ports.
- The exponent bits of the ladder are a plain shift register. The second
  read from SECDED storage that the private ladder needs is not built.
- The release decision reaches the DMA as one wire before the gate code
  pair is rebuilt, and a completion record passes the gate on a single-rail
  kind bit, so one upset in either can open the gate. Both are to be made
  dual-rail together with the fault monitor.
- A command to a busy unit, or an illegal command, is dropped with a fault
  flag and its master waits for a done that never comes, so the engine stops
  until reset. The fault monitor's alarm is meant to end such a job.
- The DMA pack and beat buffers, the entropy buffer and the SRAM read
  registers keep their last data after a job (a flush clears pointers only).
  No port can read them, but they are not zeroized.
- Paths suspected long at 400 MHz, besides those the synthesis reports,
  include the accumulator read into the 257-bit resolve add of the
  multiplier and the window compare that enables a DMA burst.
- The multiplier's 256-bit result and load ports are tested in its unit
  testbench but not yet wired between MM0 and MM1, because no present
  schedule moves a result between the multipliers.
- Coverage, formal proofs, the Welch t-test, the fault-injection campaign,
  place and route and equivalence checking have not been run.
