Results
=======

This document gives the measured figures of Richmond-PKA with the make target
that measured each, the runs behind them, and the known issues in full. The
README gives the headline figures and one line for each known issue. Every
figure was measured in simulation, synthesis or layout by the make target
named with it.

Spans run from the descriptor read address to the completion write address
with one job in flight, equal the specification's formula, and are the same
for every input of their class, valid or rejected.

RSA and DH spans
----------------

.. list-table::
   :header-rows: 1

   * - Class
     - Modulus
     - RSA_PUBLIC (``make rsa-public-cycles``)
     - RSA_PRIVATE_CRT (``make rsa-crt-cycles``)
   * - 1
     - 512
     - 2,169
     - 15,615
   * - 2
     - 1,024
     - 4,621
     - 43,285
   * - 3
     - 1,536
     - 9,229
     - 86,221
   * - 4
     - 2,048
     - 15,629
     - 177,161
   * - 5
     - 2,560
     - 23,821
     - 320,133
   * - 6
     - 3,072
     - 33,805
     - 527,425
   * - 7
     - 3,584
     - 45,581
     - 811,325
   * - 8
     - 4,096
     - 59,149
     - not measured

The RSA-2048 CRT private operation, with blinding and checks, takes 177,161
cycles against the requirement of at most 180,000 (``make rsa-crt-cycles``,
and ``test-top-crt-target`` in ``make test``). Of these, 206 go to the second
formation of d_p' and d_q' and its compare, and another 206 to the second
formation of c' and its compare. Each runs after the first formation and does
not overlap other work. Class 8 has not been measured since the second
formation of c' was added, which lengthens it by 398 cycles by the
specification's formula. ``make rsa-crt-cycles`` measured 1,183,723 cycles
before it.

DH_MODEXP (``make dh-cycles``) takes 38,162, 161,388, 494,992, 1,128,948,
2,161,560, 3,691,132, 5,815,968 and 8,634,379 cycles for classes 1 to 8, each
equal to the model, each job posting OK. ``test-top-dh-classes-large``
measured the same spans for classes 6 to 8 with the expected results. Class 8
compares x' in two commands, since its M + 1 words exceed a lane command, and
takes 7 cycles more than the single compare the formula gave before.

``make test`` measures the requirements' two cycle targets at the ports.
``test-top-crt-target`` runs one RSA-2048 CRT job against 180,000 cycles, and
``test-top-ecdsa-sign-target`` one P-256 signature against 90,000 cycles.

Montgomery multiplier and constant unit
---------------------------------------

The multiplier's figures (``make mm-figures``) stand against the plan's lines.

.. list-table::
   :header-rows: 1

   * - Figure
     - Cycles
     - Plan
   * - Quotient loop t_i to t_(i+1)
     - 5
     - at most 6
   * - Dependent product at m=4
     - 34
     - about 30
   * - Pair period at m=4 (back-to-back MUL_OUT)
     - 24
     - 24
   * - Pair period at m=4, new operands for every pair
     - 24
     - at most 24
   * - Ladder step at m=16 (two contexts and turnaround)
     - 143
     - at most 144
   * - Turnaround at m=16
     - 15
     - at most 16
   * - Ladder step at m=32
     - 527
     -
   * - Single product at m=64
     - 2,062
     -
   * - Dependent product at m=64
     - 2,062
     -

The constant unit with a real multiplier (``make modarith-figures``) forms W in
64 cycles for any modulus. It forms R^2 mod N in 555, 1,369, 2,857, 4,921,
7,561, 10,777, 14,569 and 18,937 cycles for RSA classes 1 to 8, and in 301,
431, 634 and 301 cycles for the P-256, P-384, P-521 and Curve25519 primes. R
mod N takes 67m + 6 cycles (274 at m=4). The W and R^2 constants of p, q and
N at class 4, overlapped by a testbench schedule, take 5,867 cycles (``make
arith-figures``).

ECC spans and sequencer figures
-------------------------------

The spans with one job in flight come from ``make ecc-cycles``, each equal to
the model's prediction, and the sequencer's own figures from ``make ecc-step``.
The ECDSA spans are those of ``make ecdsa-cycles``.

.. list-table::
   :header-rows: 1

   * - Job
     - Span
     - T_SEQ
     - Ladder steps
     - Cycles a step
   * - ECDH P-256
     - 79,615
     - 79,334
     - 320
     - 214
   * - ECDH P-384
     - 181,684
     - 181,395
     - 512
     - 308
   * - ECDH P-521
     - 328,210
     - 327,905
     - 640
     - 440
   * - X25519
     - 102,073
     - 101,796
     - 576
     - 156
   * - ECDSA_SIGN P-256
     - 81,234
     - 80,953
     - 320
     - 214
   * - ECDSA_SIGN P-384
     - 183,311
     - 183,022
     - 512
     - 308
   * - ECDSA_SIGN P-521
     - 329,856
     - 329,551
     - 640
     - 440
   * - ECDSA_VERIFY P-256
     - 159,934
     - 159,649
     - 640
     - 214
   * - ECDSA_VERIFY P-384
     - 363,904
     - 363,609
     - 1,024
     - 308
   * - ECDSA_VERIFY P-521
     - 655,698
     - 655,383
     - 1,280
     - 440

The plan's P-256 ladder step is 215 cycles, and the measured step is 214. A
P-256 signature takes 81,234 cycles against the requirement of at most
90,000 (``make ecdsa-cycles``, and ``test-top-ecdsa-sign-target`` in ``make
test``). Each multiplier holds two products whose results move, the second
issued at the pair period of 24 cycles at m = 4, and the step issues its
pairs at that period and overlaps the sums that form Y0 and Y1 with the next
step's first products. Before the move queue the step took 288 cycles on
P-256, 410 on P-384 and 574 on P-521, and the signature 104,944 cycles. The
X25519 step is unchanged, because it is a chain of dependent products.

The inversion loops and the nonce are measured by ``make ecc-step`` with the
unit bench's ``+pcs`` print (see ``doc/microarchitecture.rst``).

.. list-table::
   :header-rows: 1

   * - Curve
     - Z0^(p-2)
     - Sign, p and n side by side
     - Verify, s^(n-2)
   * - P-256
     - 9,928
     - 10,579
     - 10,572
   * - P-384
     - 22,414
     - 22,809
     - 22,802
   * - P-521
     - 44,534
     - 44,615
     - 43,656
   * - Curve25519
     - 10,944
     -
     -

Both P-256 inversions meet the plan's 11,000 cycles. The P-256 nonce, from
the fold of c to the conversion of Z, with both formations of k + r n, takes
343 cycles against the plan's 1,000.

Synthesis
---------

Synthesis runs at 400 MHz (a clock of 2,500 ps) at the ASAP7 slow corner. The
figure that counts is the worst setup slack of the synthesizer's path report,
which takes the clock as ideal and wires by fan-out alone. Synthesis works to
its estimate of the layout with a derate of 15%, so that it builds for the
report's timing too (see ``tools/README.rst``). The clock in the constraints is
unchanged. The reset port is timed as every other input, with a maximum
delay of 500 ps, from the port to every register it resets and to the
outputs it gates. Each target fails when the worst setup slack of the report
is negative, when a path from the reset misses or when no reset path is
timed (``tools/check_slack.sh``), and when a kept copy is lost. ``make
synth`` was run on commit 52f84f3, whose RTL is the landed RTL, and ``make
synth-mm`` and ``make synth-ecc`` on commit 216f32b, whose multiplier and ECC
RTL is the landed RTL. The paths between units are timed only here, by
``make synth`` on the whole instance, because each layout takes its
neighbours as port delays.

.. list-table::
   :header-rows: 1

   * - Target
     - Unit
     - Cells
     - Registers
     - Area (um^2)
     - Worst slack
     - Worst reset path
     - Worst path of the report
   * - ``make synth-mm``
     - Multiplier
     - 570,764
     - 81,451
     - 81,934
     - +108.6 ps
     - +1,119.2 ps
     - ``op_y_quarter1_reg`` into a tile of lane 1 (``g_lane[1].u_xy.tile_reg``)
   * - ``make synth-ecc``
     - ECC complex
     - 339,761
     - 35,305
     - 45,970
     - +384.3 ps
     - +1,034.3 ps
     - the sequencer's ``up_reg`` into its instruction register (``u_seq.ir_reg``)
   * - ``make synth``
     - Whole instance
     - 1,848,923
     - 247,734
     - 283,442
     - +17.3 ps
     - +232.4 ps
     - MM1's ``quot_n_reg`` into the quotient's t n_0 stage (``u_quot.tn0_reg``)

The worst reset path of ``make synth`` ends at the DMA write command's page
registers. With the reset cut from timing, as it was before, the same RTL
gave +87.8 ps (commit ba26400), and timed, +11.7 ps (commit 216f32b), with
the worst path in MM0's quotient stages both times. The estimate of the
layout, with the derate, meets the clock with 72 ps to spare for ``make
synth-mm``, 106 ps for ``make synth-ecc`` and 14 ps for ``make synth``.
Every copy of every keep list was kept: 450 lines in ``make synth``, 61 in
``make synth-mm`` and 55 in ``make synth-ecc``. The report of ``make synth``
names 43 kept registers whose copies share gates before their inputs and
365 for which the search for shared gates was cut short.

The fixes behind these figures are in the RTL. Each command of the DMA takes
its window, the pages it touches, its next page and the beats to the next 4
KiB edge into voted registers at intake, so no adder sits between a command
copy and the write end queue (the path of the earlier -157.1 ps). The
multiplier's controller reads its row counts and latencies from constant
tables over the length, each lane tile and quotient tile has its own copy of
its X, T, Y, N or W operand, and the accumulator's reads are decoded a stage
earlier. The constant unit's word multiply-accumulate is formed from 8-bit
digit products and 16-bit block sums in the same five stages, and the
descriptor's fields are decoded in the cycle before their load. The
multiplier grew from 470,945 to 574,921 cells in ``make synth-mm``. Earlier,
on commit ef8bbed, ``make synth`` missed by 157.1 ps (1,588,793 cells) on the
DMA write command's address adder.

Layout
------

``make pnr`` lays out every unit of the instance from one configuration and
one constraint file, as ``doc/layout.rst`` describes, with its table of cells,
slacks at both corners, violations, run times and equivalence for each unit.

Equivalence
-----------

Only a proof passes, and an undecided check fails. ``make equiv`` proves each
routed unit netlist equal to its RTL, with RAM macros compared at their pins,
and ``make equiv-units-rpk_mm`` proves the multiplier's six units and its top
with the units as boxes. ``doc/layout.rst`` gives each unit's result. All 31
routed netlists of its table are proved equal to the landed RTL (``make
equiv`` on commit 52f84f3). ``make equiv-units-rpk_mm`` proved all seven on
commit e3e9a80, whose multiplier RTL is the landed one, and was not run again.

Gate-level tests
----------------

``make test-gate`` runs the gate-level tests of the netlist of ``make synth``.
These are the reset from unknown values in four states, the check of its
cells as the top-level cases simulate them, and two cases of the top-level
harness, three RSA_PRIVATE_CRT jobs at class 1 and one ECDH job on P-256.

In the reset test (``make test-gate-reset``) the netlist of ``make synth`` on the
landed RTL (commit 52f84f3, 1,848,923 cells) starts from unknown values in
four states, is held in reset for 16 cycles with idle inputs, and is checked
for 2,200 cycles. It passes, with every control output known in every cycle
and the alarm low. Run by hand on an earlier netlist, before the current keep
lists, with the reset never asserted, the same test failed with every control
output unknown.

The top-level cases run on the netlist rewritten with each cell as the
function of its Liberty entry and the inverters and buffers of internal nets
folded into their readers (``dv/gate/flatten_netlist.py``). ``make
test-gate-cells`` compares that rewrite with the kit's model for each of the
90 cell types of the netlist, over every input value of a combinational cell
and 64 clocks of random data for a flip-flop (2,734 vectors), and passes.
The rewrite stops when a macro pin reads a net that the rewritten netlist
does not declare.

On the netlist of the landed RTL both cases pass (seed 1, zero delay). ``make
test-gate-crt-class-1`` runs three RSA_PRIVATE_CRT jobs at class 1 with the
span of 15,615 cycles (3,149 checks in 49,185 cycles), and ``make
test-gate-ecc-ecdh-p256`` one ECDH job on P-256 with the span of 79,615
cycles (2,938 checks in 81,878 cycles), each equal to the model. Their build
took about 10.6 GB, and the whole of ``make test-gate`` 15 minutes. Neither is in ``make test``.

Formal proofs
-------------

``make formal`` runs the proofs with SymbiYosys in about two CPU-minutes. Each
is described in ``doc/test_plan.rst``.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Result
   * - gate_decision
     - The release pair opens only on a passed check with no fault
     - PASS, unbounded
   * - gate_beats
     - Field beats behind a closed gate carry zero data or no strobes
     - PASS, unbounded
   * - order
     - Records in claim order, none lost or repeated, one completion each
     - PASS, unbounded
   * - zeroize_opmem
     - Operand memory zero within 2,100 cycles of reset or zeroize (2,050)
     - PASS, unbounded
   * - zeroize_keys
     - Each key slot zero within 2,612 cycles of its request (at most 2,562)
     - PASS, unbounded
   * - zeroize_fault
     - Alarm and zeroize the cycle after a fault, zeroize held while busy
     - PASS, unbounded

Welch t-test
------------

The fixed-versus-random Welch t-test runs 2,000 RSA_PRIVATE_CRT jobs of
class 1 on one slot key, 1,000 with one fixed message and 1,000 with random
ones, on seed 1, in six processes (``make welch``, 8 minutes on commit
e3e9a80, whose RTL is the landed RTL, on an otherwise idle machine). The leakage
proxy is the Hamming distance of the multipliers' operand and accumulator
registers summed over each of a job's 764 multiplier operations. The method
is in ``doc/test_plan.rst``. An operation is given by its multiplier, command,
length and issue cycle, counted from the job's first multiplier command.

.. list-table::
   :header-rows: 1

   * - Run
     - Max ``|t|``
     - Index
     - Operation
     - Target
   * - ``make welch``
     - 3.32
     - 12
     - MUL_OUT of length 8 on MM0, 281 cycles into the job
     - below 4.5, met
   * - ``make welch-negative``
     - 99.37
     - 482
     - LADDER of length 4 on MM0, 8,895 cycles into the job
     - at or above 4.5, met

Operation 12 is the product on MM0 that blinds the message, and its
duplicate on MM1, operation 15, gives the same value. No operation of ``make
welch`` reaches 4.5, and the largest value over its 678 ladder steps is 3.09.

``make welch-negative`` runs the same campaign (7 minutes, in seven
processes on commit 3cd2370, whose RTL is the landed RTL) on a copy of the
RTL with message and exponent blinding removed, as deliberate test bugs
(``dv/top/welch_blinding_off.tsv``), and shows that the test detects the
leak. The copy patches both formations of c', d_p' and d_q', so that their
compares pass. Its list had named program rows from before the second
formations and the row parity and could not build until it was brought to
the current program. There, 535 of the 764 operations reach
4.5, 528 of them ladder steps, and at each of them every fixed-message job
gives the same sum.

Fault injection
---------------

``make faults`` injects 5,000 upsets on each seed. The method is in
``doc/test_plan.rst``. The figure counts as result-changing every upset whose
job did not end unchanged, so an upset that only tripped a check counts as
detected. Both seeds ran in full on commit 56b749f, in four processes each
beside other work (2,960 s for seed 1 and 3,011 s for seed 2). That commit
holds every register copy, complement and parity of the landed RTL. It
lacks only the rebuild of the constant unit's word multiply-accumulate, the
16-bit block sums of the modular lanes, the route's latency tables and the
decode of the descriptor's fields a cycle ahead, which change no function
and no cycle but do change the registers of the constant unit, the modular
lanes and the route that the campaign draws from. Both seeds meet the
requirement's 99.5%.

.. list-table::
   :header-rows: 1

   * - Seed
     - Unchanged
     - Detected
     - Missed
     - Detected of the upsets that changed the result
     - Target
   * - 1
     - 4,213
     - 786
     - 1
     - 786 of 787 (99.87%)
     - 99.5%, met
   * - 2
     - 4,182
     - 817
     - 1
     - 817 of 818 (99.88%)
     - 99.5%, met

.. list-table::
   :header-rows: 1

   * - Unit
     - Seed 1 upsets
     - Detected
     - Missed
     - Seed 2 upsets
     - Detected
     - Missed
   * - MM0
     - 1,850
     - 172
     - 0
     - 1,785
     - 173
     - 0
   * - MM1
     - 1,837
     - 163
     - 0
     - 1,889
     - 164
     - 0
   * - Arithmetic
     - 355
     - 87
     - 0
     - 379
     - 98
     - 0
   * - Field register file
     - 418
     - 58
     - 0
     - 412
     - 67
     - 0
   * - ECC sequencer
     - 154
     - 113
     - 0
     - 145
     - 108
     - 0
   * - Exponentiation sequencer
     - 146
     - 117
     - 0
     - 160
     - 129
     - 1
   * - Validator
     - 26
     - 10
     - 0
     - 24
     - 8
     - 0
   * - Release gate
     - 31
     - 3
     - 0
     - 15
     - 1
     - 0
   * - DMA data path
     - 183
     - 63
     - 1
     - 191
     - 69
     - 0

Each seed missed one upset, and neither released a wrong result.

- Seed 1: bit 0 of one of the three copies of the write beat queue's write
  pointer (``u_dma.u_wr.u_data.u_beat_fifo.gen_flops.gen_ptr_vote.wr_ptr_t_reg``)
  at t0 + 15,534 of an RSA_PRIVATE_CRT job of class 1, while its refreshed
  pair went out. The vote kept the pointer, the split raised COUNTER, and the
  job posted FAULT with its destination rewritten with zeros. The alarm cut
  the pair short, so the pair area was left partly old and partly new, which
  the specification allows for a pair cut short by the alarm. The campaign
  counts any change of the pair area after FAULT as missed.
- Seed 2: bit 1 of the exponentiation sequencer's check field
  (``u_expseq.u_run.chk_reg``) at t0 + 8 of a DH_MODEXP job of class 1. Its
  complement raised STATE two cycles later, before the job's fill, and the
  job posted FAULT holding no operand bank, so it wrote nothing to its
  destination, as the specification gives. The campaign counts a destination
  that is not zero after FAULT as missed.

The run before, on commit ef8bbed less its DH compare split, detected 710 of
710 upsets on seed 1 (100.00%) and 710 of 711 on seed 2 (99.86%). Its one
miss, bit 2 of the ECC sequencer's length register (``u_ecc.u_seq.len_k_reg``)
at t0 + 66,679 of an ECDSA_SIGN job on P-256, ended OK with a wrong signature
and no alarm. Every per-job register of the ECC sequencer is now held with
its complement, and ``test-top-upsets-eccjob`` repeats the upset, which now
ends in FAULT with cause STATE (on the design before the complements it ended
OK with the wrong signature).

The run on commit 406ae2d, before the move queue and the fetched-entry
complements, detected 496 of 497 upsets on seed 1 (99.80%) and 502 of 502 on
seed 2 (100.00%), in eight processes a seed.

The run before, on commit 7fbc0d0, had four misses. That run took four
processes a seed, 5,291 s (seed 1) and 3,760 s (seed 2) of wall time on a
machine shared with other work. Its design had the DMA write queues voted,
the multipliers' pending marks and start counts held with their complements
and the X25519 result checks, and both of its seeds met the requirement's
99.5%. So 2 of the 5,000 upsets of each seed were missed.

.. list-table::
   :header-rows: 1

   * - Seed
     - Unchanged
     - Detected
     - Missed
     - Detected of the upsets that changed the result
     - Target
   * - 1
     - 4,500
     - 498
     - 2
     - 498 of 500 (99.60%)
     - 99.5%, met
   * - 2
     - 4,561
     - 437
     - 2
     - 437 of 439 (99.54%)
     - 99.5%, met

The upsets of that run by job and by unit follow.

.. list-table::
   :header-rows: 1

   * - Job
     - Seed 1 upsets
     - Detected
     - Missed
     - Seed 2 upsets
     - Detected
     - Missed
   * - RSA_PRIVATE_CRT class 1
     - 2,409
     - 201
     - 1
     - 2,340
     - 179
     - 2
   * - DH_MODEXP class 1
     - 1,467
     - 181
     - 1
     - 1,508
     - 177
     - 0
   * - X25519
     - 279
     - 20
     - 0
     - 343
     - 19
     - 0
   * - ECDH P-256
     - 312
     - 33
     - 0
     - 281
     - 13
     - 0
   * - ECDSA_SIGN P-256
     - 312
     - 37
     - 0
     - 305
     - 33
     - 0
   * - ECDH P-384
     - 128
     - 15
     - 0
     - 138
     - 9
     - 0
   * - ECDH P-521
     - 93
     - 11
     - 0
     - 85
     - 7
     - 0

.. list-table::
   :header-rows: 1

   * - Unit
     - Seed 1 upsets
     - Detected
     - Missed
     - Seed 2 upsets
     - Detected
     - Missed
   * - MM0
     - 1,865
     - 139
     - 1
     - 1,833
     - 122
     - 0
   * - MM1
     - 1,869
     - 122
     - 0
     - 1,925
     - 110
     - 1
   * - Arithmetic
     - 348
     - 27
     - 1
     - 328
     - 26
     - 0
   * - Field register file
     - 451
     - 16
     - 0
     - 445
     - 9
     - 0
   * - ECC sequencer
     - 126
     - 58
     - 0
     - 113
     - 38
     - 1
   * - Exponentiation sequencer
     - 121
     - 61
     - 0
     - 135
     - 67
     - 0
   * - Validator
     - 24
     - 10
     - 0
     - 18
     - 4
     - 0
   * - Release gate
     - 16
     - 1
     - 0
     - 12
     - 1
     - 0
   * - DMA data path
     - 180
     - 64
     - 0
     - 191
     - 60
     - 0

Each miss of that run is given with its register, bit, cycle from the
descriptor read (t0) and job, and the change made since.

.. list-table::
   :header-rows: 1

   * - Seed
     - Job
     - Register, bit, cycle
     - Outcome
     - Since
   * - 1
     - RSA_PRIVATE_CRT
     - ``u_arith.u_modarith.u_lane0.fault_swap_reg``, bit 0, 15,562
     - FAULT, destination and pair area as written
     - alarm after the last write response, now specified and counted as detected
   * - 1
     - DH_MODEXP
     - ``u_arith.u_mm0.u_ctrl.row_op_reg``, bit 1, 31,291
     - OK, wrong result
     - operation and write-back cycle of each controller stage held with their complements (CMD)
   * - 2
     - RSA_PRIVATE_CRT
     - ``u_arith.u_mm1.mem_en_reg``, bit 0, 15,555
     - FAULT, destination and pair area as written
     - as the first row
   * - 2
     - RSA_PRIVATE_CRT
     - ``u_ecc.u_seq.up_reg``, bit 5, 15,577
     - FAULT, destination and pair area as written
     - as the first row

Three of the four misses are of one kind. The upset raised the alarm 13 to 37
cycles after the job's last write response of its destination and pair area,
when the job no longer held its operand bank, so it posted FAULT over the
checked result and the refreshed pair, which equal the fault-free run. The
campaign counted that as missed because the destination was not zero. The
specification now says what such a job leaves (FAULT, its outputs as
written), and the campaign's classifier counts it as detected when the
outputs equal the fault-free run. Replayed one at a time on the campaign's
build with that classifier, the two seed 2 upsets end detected. The figures
above are those of the full runs, with the classifier of their time.
``test-top-private-upsets-late`` repeats the two seed 2 upsets at the
campaign's cycles.

The fourth miss turned a ladder step on MM0 into LOADW, which writes nothing
back, and a skipped step whose swap bit is clear keeps R1 = R0 b', so the
ladder check held and the job ended OK with a wrong result. Each
multiplier's controller now holds a product's operation and write-back cycle
with their complements in all three of its stages, and a mismatch raises
cause CMD. ``test-top-upsets-rowop`` repeats that upset, flips each stage and
complement, and flips the row operation in the other products of the DH,
RSA_PRIVATE_CRT and P-256 ECDH programs, and each job ends in FAULT with
cause CMD. The run on commit 406ae2d has both changes.

The run before, on commit 6b1d338, detected 426 of 430 upsets (99.07%) on
seed 1 and 373 of 384 (97.14%) on seed 2. Its 15 misses were ten of the DMA
write path's beat and place queues (count and write pointer), three of the
multipliers' control (MM0's pending marks twice, MM1's start count) and two
of the X25519 inversion (a quotient context of MM0 and a table entry in the
field register file). They led to the voted write queues, the complements of
the pending marks and the start count and the X25519 result checks.
``test-top-keys-fault-place-count``, ``test-top-private-upsets-ladder``,
``test-top-private-upsets-start``, ``test-top-ecc-upsets``,
``test-top-upsets-place``, ``test-top-upsets-pending`` and
``test-top-upsets-quotient`` repeat them on the current design, and each job
ends in FAULT with the alarm cause of the register's check. The first run, of
seed 1 alone, was stopped at 1,693 upsets with 87.4% and led to the DH ladder
check, the place fold and the span watchdog.

Coverage
--------

The figures are line and branch coverage of the shipped RTL over the tests of
``make test``, each run on its coverage build (``make coverage`` at the end of
the last ``.ci/run``, on commit 286ccfe). The method is in
``doc/test_plan.rst``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - common
     - 127 of 128 (99.2%)
     - 111 of 113 (98.2%)
   * - dma
     - 755 of 756 (99.9%)
     - 895 of 896 (99.9%)
   * - ecc
     - 2,339 of 2,343 (99.8%)
     - 2,473 of 2,477 (99.8%)
   * - entropy
     - 29 of 29 (100%)
     - 36 of 36 (100%)
   * - faultmon
     - 66 of 66 (100%)
     - 73 of 73 (100%)
   * - jobpath
     - 1,084 of 1,170 (92.6%)
     - 709 of 804 (88.2%)
   * - keystore
     - 397 of 398 (99.7%)
     - 475 of 478 (99.4%)
   * - modarith
     - 474 of 474 (100%)
     - 587 of 587 (100%)
   * - multiplier
     - 813 of 853 (95.3%)
     - 975 of 1,019 (95.7%)
   * - opmem
     - 120 of 120 (100%)
     - 139 of 141 (98.6%)
   * - regs
     - 251 of 251 (100%)
     - 294 of 294 (100%)
   * - scheduler
     - 20 of 20 (100%)
     - 24 of 24 (100%)
   * - sequencer
     - 984 of 994 (99.0%)
     - 1,130 of 1,141 (99.0%)
   * - top
     - 10 of 10 (100%)
     - 4 of 4 (100%)
   * - total
     - 7,469 of 7,612 (98.1%)
     - 7,925 of 8,087 (98.0%)

Verilator counts a line point per block and a branch point per arm of an
``if``, ``?:`` or ``case``, so these are block figures, not statement figures. No
point is excluded, and all 70 cover points were hit. Four shipped files hold
continuous assignments alone and so no line point (``rpk_cmd_mux.v``,
``rpk_mm_rows.v``, ``rpk_mm_tiles.v`` and ``rpk_mul16.v``).
The job path's branch figure is below 90% on its own, and the total is
above.

Mutants
-------

In the last ``.ci/run``, ``make mutants`` killed 56 of the 63 rows of
``dv/mutants/mutants.tsv`` with their tests and proved the other 7 equivalent.
M71 to M74 were drawn after that run and ran alone (``make mutants
MUTANTS="M71 M72 M73 M74"``): M72 and M73 are killed, M74 is proved
equivalent, and M71 survives and is waived in ``dv/mutants/waivers.txt`` with
its reason, the only waiver. The score is 66 of 67 killed or proved. M11 moved to ``dv/mutants/retired.tsv`` when its line went with the
votes of the DMA read path, M14 when the write reader's field state was held
three times and M20 when the multiplier controller's write-back rule changed
for moving pairs. M52 to M59 were drawn by ``dv/mutants/draw.sh`` (seed 2612)
on the move queue of the route, the capture arms, the multiplier controller,
both sequencers and both DMA directions, and all eight are killed. M60 to M70
were drawn by the same script (seed 3412) from the lines changed since commit
7fc6d35 only (``DRAW_SINCE``), in the DMA, both sequencers, the job
controller, the fault monitor and the key store. M66, which weakens the OR of
the job controller's state faults, was drawn with ``test-top-core`` and given
``test-top-job-upsets-slot``, since only an upset shows that fault. Nine of
the eleven are killed, and M65 and M70 are proved equivalent. M71 to M74 were
drawn in the same way (seed 3412) on the changed lines of the multiplier and
of the constant unit. M71 lowers the count that holds a product behind the
last read of the previous product's moving result, and neither ``test-mm``
nor ``test-top-ecdsa-sign-target`` sees it.

Eight of the mutants that survive their tests are proved equivalent to the
design by eqy, each with the ``ID.eqy`` of its folder under
``dv/mutants/proofs/``, whose README gives the reason. A failed, undecided or
timed-out proof counts as a surviving mutant. The proofs of M06 and M18 cut
the output ports outside the register's cone on every module, which left the
outputs of their submodules undriven, so they now flatten the design first,
and both pass again. A changed row of M65 and of M70 that can be seen at the
unit's outputs fails its proof. The CPU seconds include the row's copy of the
tree. M09's figure was measured alone, the others in a ``make mutants`` run.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - eqy strategy
     - CPU seconds
     - Target
   * - M04
     - modarith
     - SAT, then ABC's pdr
     - 78
     - ``make mutants JOBS=3``
   * - M06
     - opmem
     - SAT, then ABC's pdr
     - 57
     - ``make mutants JOBS=3``
   * - M09
     - entropy
     - SAT, then ABC's signal correspondence (scorr) and pdr
     - 14
     - ``make mutants MUTANTS=M09``
   * - M18
     - sequencer
     - SAT, then ABC's pdr
     - 12
     - ``make mutants JOBS=3``
   * - M33
     - keystore
     - SAT
     - 29
     - ``make mutants JOBS=3``
   * - M65
     - expseq
     - SAT, then ABC's pdr
     - 78
     - ``dv/mutants/run.sh M65``
   * - M70
     - keystore
     - SAT, then ABC's pdr
     - 202
     - ``dv/mutants/run.sh M70``
   * - M74
     - modarith
     - SAT, then ABC's pdr
     - 64
     - ``make mutants MUTANTS="M71 M72 M73 M74"``

Run time of make ci
-------------------

``make ci`` should stay near 180 CPU-minutes, so that a two-core machine
finishes it within the 120 minutes that CI allows, and near 30 minutes on
eight cores. ``dv/run_tests.sh`` writes each target's wall and CPU seconds to
``build/logs/TARGET.rc``, those of the shared test models to
``build/logs/prereqs.cpu``, and ends with the CPU seconds of all targets. It
starts the longest targets first, by their wall seconds in the last run, or
in a fresh clone by those of ``dv/test_seconds.txt``, which
``dv/test_seconds.sh`` writes from the logs of a run.

The last run of ``.ci/run`` here was on a clean clone of commit 286ccfe with an
empty HOME, under ``/usr/bin/time -v``, on eight cores. It passed every
target, ``make coverage`` among them (167 passed, 0 failed, no known
failure), in 18.7 minutes of wall time and 142.4 CPU-minutes of user time.
Coverage was 7,469 of 7,612 lines (98.1%) and 7,925 of 8,087 branches
(98.0%), with 70 of 70 cover points hit; ``make mutants`` killed 58 of 67
mutants and proved 8 equivalent, and ``make formal`` passed 6 of 6 proofs.
The run before, on commit b0b6eda beside the gate-level tests, took 142.6
CPU-minutes and 19.7 minutes, with ``test-top-alarm-record-sent`` a known
failure under the earlier wording of the alarm's record rule. An earlier run on
commit c34e0fb failed ``test-top-keys-fault``, whose
upset of the integrity mark's complement rail tripped the new check of the
write response's flush mark, and therefore ``make coverage``. The check now
stands down once the DMA has reported a fault or the alarm has come.

The run before, on commit 406ae2d, took 170.3 CPU-minutes and 36.7 minutes
on a machine loaded by a campaign of sixteen processes (132 passed, 0
failed, one known failure). Its parts were:

.. list-table::
   :header-rows: 1

   * - Part of ``make ci``
     - CPU-minutes
     - Wall
   * - Shared test models (the two top-level coverage models, the flat fault model and the unit benches)
     - 24.4
     - 7.8 minutes
   * - ``make mutants``
     - 25.4
     - 9.7 minutes, after the models
   * - Unit and top-level tests, lint, elaboration, formal and coverage
     - 124.6
     - beside the mutants
   * - All of ``.ci/run`` (user time)
     - 170.3
     - 36.7 minutes

The parts count user and system time, and the total user time alone. On a
machine that busy the wall time is long and the CPU figures somewhat high.
The largest targets were ``test-expseq`` (338 CPU-seconds, its own model build
included), ``test-ecc`` (321), ``test-top-keys-pair-refused`` (304),
``test-ecdsa`` (298) and ``test-ecdsa-verify`` (281), and the largest mutant rows
M28 (163) and M46 (125). ``make formal`` took 110 CPU-seconds, nearly all of
them in the pdr proofs of ``gate_beats`` and ``order``, which have no depth to
lower.

The top-level tests and ``test-topsmoke`` share one coverage model,
``build/top``, and the smoke harness is linked against its objects. The tests
that write registers through VPI share a second one, ``build/top-fault``, in
which only the signals listed in ``dv/top/keys_fault.vlt`` are public. Every
test model compiles its run-once code (constructors, coverage points and the
initial settle) at -O0 and the rest at ``SIM_OPT`` (-O2), and the simulator is
told not to join a model's C++ files. The flat model of ``test-topfault`` and
the arithmetic unit's model, whose tests run for seconds, compile at
``QUICK_OPT`` (-O1), which took their builds from 275 and 112 CPU-seconds to 90
and 79 (``/usr/bin/time`` around each model's make target) at a few seconds
more of run. The campaigns' own builds of the top (``build/welch``,
``build/faults``) are not built by ``make ci``.

The mutant copies are built without coverage and at -O1, copies built side
by side compile each unchanged object once, and a mutant named in
``dv/mutants/first.tsv`` runs that shorter test ahead of its row's test. In a
mutant run (``RPK_FIRST_FAIL`` set) the top-level, ECC and sequencer harnesses
stop at their first failed check, which decides the kill, so a killed row no
longer runs its remaining cases.

Known issues in detail
----------------------

The README lists each known issue on one line. Those that need more than a
line are given here in full, in the README's order.

Dependent product at m=4
~~~~~~~~~~~~~~~~~~~~~~~~

The m=4 dependent product takes 34 cycles against the plan's 30 or less
(``make mm-figures``). The product latency, which fixes it, is unchanged. Its
first quotient needs word 0 of the previous result, which is final only a
cycle before the done. A product after a LADDER waits one cycle more than
after a MUL. Loads of new operands now run inside a product, and independent
pairs on new operands keep the 24-cycle period.

Timing of the whole instance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The worst slack of ``make synth`` moves by up to about 150 ps between runs
whose RTL differs in units far from the worst path, because the synthesizer's
buffering of wide nets and its choice of cell sizes change with the netlist
as a whole. While the constant unit's word multiply was rebuilt, seven runs
on that work alone gave -146.4, +128.8, -186.6, -177.3, -168.6, -184.0 and
+50.2 ps, with the worst path moving between the multipliers' tiles, their
quotient stages, a lane's word sum and the constant unit. On the merged RTL
the runs gave +28.7 ps (before the quotient's W copies and the constant
unit's rebuild), -58.6 ps (with the first W copies), +6.3 ps (before the
constant unit's rebuild) and +87.8 ps (commit ba26400). With the reset
timed, the same RTL gave +11.7 ps, and the landed RTL +17.3 ps. The margin of
the landed RTL therefore holds for this RTL only, and a later change anywhere
in the instance must be followed by a run, which fails on a negative slack.

Synthesis derate
~~~~~~~~~~~~~~~~

The path report meets 400 MHz only with the synthesis derate of 15% on the
layout estimate (``tools/synth.tcl``). Without it, the multiplier alone still
missed by 146.6 ps after the lane operand copies (``make synth-mm``), and with
a derate of a tenth the whole instance missed by 84.1 ps (``make synth``), both
on earlier RTL. The synthesizer's choices move from run to run, so a small
change elsewhere can move a margin of tens of picoseconds either way.

``make synth-ecc`` synthesizes the ECC complex alone. Its worst path is the one
from the microcode ROM to its parity check that a run by hand had seen miss.
It meets the clock with the synthesis derate (see "Synthesis"). No run of
this target without the derate has been made, so its margin without it is
not known.

Copies that share gates
~~~~~~~~~~~~~~~~~~~~~~~

Synthesis keeps every copy of every listed register (``make synth``), but
reports that the copies of the second modular lane's swap rail and 20 more
share gates before their inputs, and that its search for shared gates was cut
short for the first multiplier's next swap rail and 105 more, so one upset
there can reach more than one copy. ``make synth-ecc`` reports shared gates for
the second field lane's swap rail and two more. The report names only the
first register of each group, so the others are not known by name. Its
self-check of ``make synth`` proved the netlist step by step except for 622 of
11,986 word rewrites, which it only simulated, and no equivalence check of
the whole instance has been run.

Gate-level cases
~~~~~~~~~~~~~~~~

The top-level cases on the netlist (``make test-gate-crt-class-1`` and ``make
test-gate-ecc-ecdh-p256``) run one seed each, at zero delay, outside ``make
ci``, and their build needs about 9 GB. The unit harnesses of the multiplier
and the key store read internal signals, so they do not run on a netlist.

Blinded scalars and the nonce
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every blinded scalar is formed twice on the same word multiply-accumulate
with the same inputs. An upset of one formation is caught, but a fault that
gives the same wrong words both times is not. The two formations and their
compare add 72 cycles ahead of the P-256 ECDH ladder.

An upset of the nonce fold itself goes unseen. It gives another nonce, which
the sign checks accept because s is formed and checked with the nonce as
stored, or one that fails those checks.

Second formation of c'
~~~~~~~~~~~~~~~~~~~~~~

c' is formed on lane 0 from the products of multiplier 0 and again on lane 1
from those of multiplier 1, and lane 1 compares the two. Both lanes read and
write through the arithmetic unit's one memory port, so a lasting fault of
its read or write data outside the SECDED code bends both formations alike,
and this compare does not catch it. ``make test-expseq`` and ``make
test-top-private-upsets-blinding`` hold a bit of lane 0's write register at 1
through both formations, and ``make test-expseq`` also a bit of its read
register. No test holds a bit of the shared port.

Place fold
~~~~~~~~~~

The place fold checks a read against the place it was issued for. An upset
of the issuing state itself (the job controller's active bank, an address
counter of the arithmetic, the first word that the drain list gives a
command) reads a word whose fold matches the place issued, and the fold does
not catch it. The drain's expected bank comes from the job table's complement
rail, so an upset of the job's bank register is caught.

Eight check bits hold 128 folds, so some places share one, for example word
addresses that differ in bits 0, 1 and 6. A read that an upset moves to such
a place is not caught by the fold. Places one or two bits apart, or less than
56 words apart, never share a fold.

A word with a single-bit data error that is also read from another place
leaves an odd syndrome, which can match a data column, and the arithmetic
port then corrects it into a wrong word without a flag. This takes two faults
in one word.

DMA registers
~~~~~~~~~~~~~

Both directions hold their control state, queues, commands, field state,
records and kinds three times or with complements, and each command takes
its ring's window, the pages it touches, its next page and the beats to the
next 4 KiB edge into voted registers at intake. An upset of a record copy or
of a command's or burst's kind ends in FAULT (``make
test-top-dma-upsets-records``). With single registers the record upsets ended
OK and the kind upsets INTEGRITY, both without the alarm. Each voted DMA
counter and the fill's and drain's response counts end in FAULT with COUNTER
(``make test-top-dma-upsets-counts``).

Place queue vote
~~~~~~~~~~~~~~~~

The place queue's vote is the only guard of its count and pointers. On a copy
of the design built without the vote, five rows of ``test-top-upsets-place``
(the count lowered, the read pointer moved, the write pointer moved by two,
all in the drain of RSA_PRIVATE_CRT) ended with a record that reads OK over a
wrong destination instead of INTEGRITY. For the lowered count the destination
and the record itself were written as zeros (DONE 0, TAG 0) and the pair area
went without strobes. The count raised to 8 or 9 left the job without a
record. In the design this takes the same upset in two of the three copies.

Flush request of the DMA
~~~~~~~~~~~~~~~~~~~~~~~~

The flush request of the DMA (``drop``) comes from the engine abort, the
zeroize and the register that holds it until the master is idle. The hold
register keeps a complement that follows its own rail, and a hold pair that
splits raises STATE (``make test-top-keys-fault-place-count``). The engine
abort is one register of the register file with a parity copy. A mismatch of
the two flushes the DMA at once, on both rails, until the alarm's zeroize
takes over two cycles later, so an upset that clears the abort during an
abort lets no burst out (``make test-top-dma-upsets-abort``). An upset of the
parity copy alone flushes for those two cycles, and the alarm then fails the
jobs in flight as for any PARITY fault.

Span watchdog
~~~~~~~~~~~~~

The span watchdog watches a job from its validator's start to its sequencer's
done. A hang before the validator starts (a fill whose read responses never
come) or after the release decision (a drain or a completion write that never
ends) is not detected by it. No formal proof covers the watchdog. ``make
test-watchdog`` and ``make test-top-keys-fault-span`` test it in simulation.

The ECC T_SEQ figures are held twice, in the specification's table and as
named constants in ``rtl/rpk_job_spans.v``. A change to the ECC microcode must
update both. ``make test-watchdog`` fails while the two differ, and an ECC job
whose sequencer no longer meets the constant ends in the SPAN alarm.

Key store zeroization
~~~~~~~~~~~~~~~~~~~~~

The key store keeps four slots in each of its two RAMs. The sweep of a
SLOT_ZEROIZE gives way to key copies and pair write-backs of the RAM's other
slots for at most 512 cycles until the RAM is idle again, which one job's key
commands (481 words at most) do not reach. SLOT_ZEROIZE requests of one RAM
written back to back over several jobs can spend it, and then a copy fails
with KEY_SLOT, and so does a job whose pair write-back into another slot of
that RAM is turned away. Such a job writes zeros over its destination and its
slot keeps the old pair for the next job (``make test-keystore``). Zeroizes of
some slots of a RAM can therefore fail the jobs of its other slots, with
KEY_SLOT, which may be retried. A load header that waits holds the key port
for every slot.

Proofs and the top-level scan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The operand-memory port of the arithmetic unit is not proved to serve one
client a cycle. The sequencers' programs overlap some memory commands with
the product phase of a multiplier by its fixed latency instead of a wait, so
a proof would have to carry the multipliers' timing. An assertion checks the
rule in simulation.

The zeroization proofs cover the operand memory, the key store and the fault
monitor, not the DMA beat buffers or the stores that clear in the cycle of
the zeroize. The order proof starts at the claim, so the fetch order of a
ring's descriptors is left to the top-level tests, and the gate proof of the
write data starts at the gate pair of the write command.

The top-level scan covers the ECC scalar, the entropy words and every
candidate blinded scalar, but not values derived from Z or the ladder's
intermediate values. It cannot see the blinded exponents, because the ports
do not show which entropy words a job took. The entropy words themselves are
scanned.

Rules checked at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rules of the specification on faults, aborts, zeroization and the
release gate that were checked only by unit tests now have top-level tests
(``test-top-rules-*``, on the fault-injection build, listed in
``doc/test_plan.rst``). All pass on the landed RTL. A second zeroization
follows a fault of the fault monitor's own state, during the alarm's
zeroization as well as after it, and a monitor upset 1,025 cycles into the
alarm's zeroization clears every probed store within 2,100 cycles of the
upset. The lowest cause is reported for faults that arrive in one cycle, and
zeros are written over a destination only after the zeroization has ended
and the master is idle. FAULT ranks ahead of ABORTED, ``s_key_ready`` stays
low until every zeroization is complete, and slot storage is cleared within
2,612 cycles of SLOT_ZEROIZE (slowest slot 2,053) and 2,100 cycles of an
engine abort (slowest 2,052). The key store's and operand memory's read
registers read zero at the end of every zeroization. ABORTING clears only once
both operand banks read zero. An integrity failure in a destination carries
zeros from the failing beat to the end of its command, and in the pair area
those beats go out with every strobe clear. Each rail of the three keep pairs
raises GATE without writing zeros over a pair area, pair writes cut by an
abort or a write error leave each beat old or refreshed, and every SPAN case
raises the alarm before the done is due.

These tests found four faults of the design, each now fixed: a monitor upset
during the alarm's zeroization did not zeroize again, the key store's read
registers kept the last word swept after the alarm (with a class 8 key, a
word of its refreshed pair), an integrity failure in the pair area wrote
zeros with full strobes over the rest of the field, and single registers of
the job controller gave an OK over zeros (the running job's bank), a write
outside every job's fields with a hang (the record turn) and seven other
hangs (``test-top-job-upsets-*``, 52 rows, each failing on the earlier
design). Where the specification left a point open, it now states the
outcome: a register write takes effect in the cycle of its response, a ring
abort after a job's release decision leaves the job to complete, an engine
abort leaves acknowledged beats as written, a job that a ring abort ended
unstarted writes nothing also after the alarm, a split of the monitor's cause
register reports STATE, and a completion record that the master holds when
the alarm rises is counted as CPL_BUS unless its beat was already presented
or taken, when it is written and counts under its own code.

Upsets at the top level
~~~~~~~~~~~~~~~~~~~~~~~

The sequencer testbench injects the directed upsets of the private
operations (blinding product, pair, swap rail, exponent bit, loop counter).
At the top level the fault points of ``dv/tests/cases/fault_points.txt`` are
injected on RSA_PUBLIC, RSA_PRIVATE_CRT and ECDH jobs, one upset each. The
keep, flush and integrity rails of the write channel, both rails of the key
store's command refusal, the complement rail of its pair refusal, one burst
counter of each direction and the fill and drain counters are upset once each
there, and ``make test-top-dma-upsets-counts`` upsets every other voted
counter of the DMA and the response counters of the fill and drain. The upsets of ``dv/tests/cases/place_points.txt`` (``make
test-top-keys-fault-place``) run with the bound checkers off from the flip,
because they break the invariants that the checkers hold.

CPU time of make ci
~~~~~~~~~~~~~~~~~~~

``make ci`` took 119.3 CPU-minutes of user time in its last run here, on
eight cores shared with other work. A two-core machine is not measured. At
this CPU time it would need at least 60 minutes, and the top-level coverage
model, whose build takes about 6 CPU-minutes, holds back every top-level
test.
