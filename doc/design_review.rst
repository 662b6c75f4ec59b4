Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and worked only from the requirements and the plan. They worked
concrete cases through the plan, recomputed its budgets, and reported faults
that they could show. A second review of the plan added DR-11 to DR-16, and a
review of the fault detectors added after the first fault campaign found
DR-17 onwards. The row named DH check answers the first fault campaign, and
the rows named c' formation and key store refusal weaknesses found by
reasoning. A review of the pipelined result moves of the ECC ladder found
DR-22 to DR-25, and the rows named fetched entry and DH compare length answer
the fault campaign and a run of every DH class. A review of the engine abort
against completion records and operand bank clears found the last four
rows. Each finding below has its failing case, its severity, the fix now
in the design or the specification, and the test or run that covers it.
A cover marked *planned* names a test that does not exist yet, because the
unit it needs is not built.

.. list-table::
   :header-rows: 1
   :widths: 6 8 40 30 16

   * - ID
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - High
     - The quotient digit needs hi(t n_0) + lo(t n_1) from a four-stage
       lane, an accumulate, a carry-propagate add, the z_0 W product and a
       second add, which is an 8-cycle loop. The P-256 ladder step then comes
       near 250 cycles and ECDSA signing near 96,000, over its target.
     - A dedicated quotient datapath with its own t n_0 and low t n_1
       products multiplies the carry-save z_0 by W and adds the precomputed
       x_(i+1) y_0 W, so the loop closes in at most 6 cycles.
     - ``mm-figures`` (loop length), ``test-mm``
   * - DR-2
     - High
     - An upset in the blinding product MM(c + A_M, A_M), or an inconsistent
       pair, gives a wrong c' or B. The check s'^e = c' still holds and
       s = s' B is released with s^e != m.
     - The blinding product runs on both multipliers and is compared,
       A B^e = 1 is checked on every job, and the slot pair write-back is
       atomic.
     - ``test-expseq`` (a corrupted blinding product on one multiplier, an
       inconsistent pair), ``test-top-crt-malformed`` (inconsistent pairs)
   * - DR-3
     - High
     - A failed inline-key job zeroes its pair area with the destination. The
       retry runs with A_M = B_M = 0, every product is 0, the check 0^e = 0
       passes and 0 is released as a signature.
     - The pair area is never written with zeros. A_M and B_M outside
       [1, N-1] poison the job. On failure the pair beats go out with every
       strobe clear (see DR-12).
     - ``test-dma`` (strobes-off beats, keep pairs that are not
       complementary), ``test-top-private-retry``,
       ``test-top-crt-malformed`` (A_M = 0 and B_M out of range),
       ``test-top-keys-fault`` (an upset of the keep rail)
   * - DR-4
     - High
     - Two back-to-back jobs on one inline key deadlock: the second job's key
       read waits for the first job's pair write-back, which waits for its
       bank to drain, which waits for the swap, which waits for the second
       job's fill.
     - A finished job drains from its own bank at once. Only the incoming
       fill gates a swap.
     - ``test-top-chained``, ``test-top-back-to-back``
   * - DR-5
     - High
     - A flipped exponent or scalar bit, or swap mask, keeps the DH ladder
       invariant, the on-curve check, the X25519 relation and the ECDSA check
       true, so a wrong result is released.
     - The consumed bits are compared with a second read from SECDED storage,
       the swap mask reaches the multiplier's select dual-rail and is checked
       there, and the ECDSA check reads its inputs from SECDED copies.
     - ``test-mm`` and ``test-expseq`` (swap-rail mismatch, a blinded
       exponent bit flipped after its first read, a loop-counter upset),
       ``test-top-ecc-upsets`` (ECDH swap rail, consumed scalar bit, loop
       counter, ladder state), ``test-top-ecdsa-upsets-sign`` (nonce bit, r,
       k^-1 and s), ``test-top-ecdsa-upsets-verify``
   * - DR-6
     - High
     - Reset with a write burst half sent and reads outstanding: after reset
       stale read data is taken as a descriptor and the remaining write beats
       complete the old burst at a stale address.
     - ``rst_n`` is ARESETn of both AXI interfaces, so the fabric resets too.
       Engine abort and the alarm complete outstanding transactions and then
       show the master idle.
     - ``test-dma`` (flush, reset in traffic), ``test-top-reset``,
       ``test-top-reset-midjob``, ``test-top-engine-abort``
   * - DR-7
     - Medium
     - The root of trust reloads a slot while a prefetched job references it,
       and the job copies a mix of old and new key words.
     - A slot is invalid during a load, locked while a job holds its secret
       fields, and carries a load generation that the key copy compares.
     - ``test-keystore`` (generation change between decode and copy),
       ``test-top-keys-reload-queued``
   * - DR-8
     - Medium
     - A CRT job with a slot key and message N + 1 copies the secret fields
       before the validator rejects the message.
     - Only public slot fields are copied before validation.
     - ``test-validator`` (KEY_SEC without copy after a public failure, and
       the whole inline e), ``test-keystore`` (fixed values in place of the
       secret fields)
   * - DR-9
     - Medium
     - A fault in job J+1 zeroizes the operand memory while job J's passed
       result is still draining. J posts success over a half-zero
       destination, or zeroization waits for the bus.
     - A fault fails every job in flight. Each destination is rewritten with
       zeros from its first beat, and zeroization never waits for the bus.
     - ``test-topfault`` and ``test-top-keys-fault-drain`` (an upset while the
       result drains), ``test-top-keys-fault`` (upsets of the gate, keep,
       integrity and flush rails, the burst counter and the drain counter
       while a result drains), ``test-topfault-gate`` (a sequencer gate pair
       that is no code raises the GATE alarm and its destination is rewritten
       with zeros), ``test-topfault`` (the top checker holds the
       zeroization until the arithmetic and ECC complexes are clear),
       ``test-faultmon`` (the clear of each zeroization)
   * - DR-10
     - Medium
     - A public 17-step ladder with one product per multiplier moves operands
       between the multipliers through the single-ported operand memory every
       step, 128 serial cycles a step.
     - Results go over a crossbar into either multiplier's stores, and each
       ladder runs on the two contexts of one multiplier.
     - ``test-expseq``
   * - DR-11
     - High
     - A DH pair written as two bursts is cut after the first by an alarm.
       Memory then holds (r^2, r^-x), and the retry computes g^x r^x. The
       ladder invariant, duplicated products and exponent checks all hold, so
       a wrong secret is released.
     - Every DH job checks r^x' r^-x = 1 for its blinded exponent x' on the
       idle multiplier before release, and fails with CHECK_FAILED otherwise.
     - ``test-expseq``, ``test-top-dh-malformed``
   * - DR-12
     - High
     - An inline-key job fails on a read error of B_M. The rule "unchanged
       input pair on failure" writes back a pair that never arrived, and
       every later job with that key fails.
     - A failed job sends its pair-area beats with every strobe clear, so
       memory keeps the old pair with the same beat count.
     - ``test-dma`` (strobes-off beats), ``test-top-private-retry`` (SLVERR on
       the message, the key and the pair)
   * - DR-13
     - Medium
     - Two jobs on one slot: the second copies the secret fields while the
       first job's refreshed pair is still draining, so both use one pair or
       the second gets a mixed pair. A zeroize between copy and write-back
       leaves blinding factors in a zeroized slot.
     - A slot's pair write-back finishes before the next copy of that slot,
       and is dropped when the slot's generation has changed. A write-back
       that a sweep of its RAM turns away once ``RPK_KS_YIELD`` is spent
       fails the job with KEY_SLOT, and the slot keeps its old pair, unless
       the job's own slot is being zeroized.
     - ``test-keystore`` (pair commit and drop, the generation drop, a
       write-back cut by a zeroize, copies and write-backs beside a
       zeroize of another slot, and a write-back turned away past the
       allowance with and without a zeroize of its own slot),
       ``test-top-keys-zeroize-shared`` (jobs on
       slots 0, 2 and 3 beside repeated zeroizes of slot 1),
       ``test-top-keys-crt-blinding`` (the stored pair squared once by each
       passed job and kept by a failed one)
   * - DR-14
     - Medium
     - A tenant keeps a slot locked from decode to write-back with a stream of
       jobs, so a key load waits indefinitely, and a failed job never
       releases its lock.
     - A slot is locked only from key copy to job end, pass or fail, and a
       waiting load goes before the next key copy.
     - ``test-keystore`` (waiting-load rule), ``test-top-keys-load-bound``
   * - DR-15
     - Medium
     - A valid ECDSA digest at or above n is either rejected as out of range
       or reduced, depending on reading, and one digest in 2^32 fails.
     - The digest is exempt from the range check and is reduced modulo n in
       sign and verify.
     - ``test-top-ecdsa-edges`` (digests 0, n - 1, n and all ones on
       P-256), ``test-top-ecdsa-edges-p521`` (a digest field above the
       order's length)
   * - DR-16
     - High
     - A public-input rejection ends a job after a few hundred cycles instead
       of the full schedule, so the cycle count depends on operand values.
     - After a public-input rejection the job runs its full schedule with the
       gate closed and completes at the normal time. Only decode errors,
       which depend on descriptor fields alone, end early.
     - Top-level malformed-input tests compare spans with a valid job of the
       class (``test-top-rsa-malformed``), ``test-top-ecc-spans`` and
       ``test-top-ecdsa-spans`` (valid and rejected ECC jobs of each curve)
   * - DR-17
     - High
     - A span watchdog on the job's end alarms when a rejected ECDH point, a
       key-slot error, ENTROPY_STALL or an abort ends the job before the
       sequencer's done. Every job in flight then fails and the key store is
       zeroized, so one bad descriptor erases every key.
     - The watchdog expects the end of the path the job takes. A started job
       runs its validator and sequencer schedules in full whatever error or
       abort it meets, so both due cycles are the same on every path, the
       watchdog reads no error flag, and no job error or abort can raise
       SPAN. Only the alarm ends a job, and the expectation, before its done.
     - ``test-top-span-own-errors`` (a rejected input, an entropy stall past
       its bound and a ring abort in mid-sequencer end with their own codes
       and full spans, and no alarm), ``test-watchdog`` (done early, late,
       never, from the wrong sequencer, and the alarm ending a job),
       ``test-top-keys-fault-span``
   * - DR-20
     - Medium
     - Span expectations by opcode and class only would alarm on slot-key
       jobs, whose fill differs.
     - Closed in the specification, where a slot-key job's span equals the
       inline-key job's. The watchdog also counts from the validator's start,
       after the fill, and takes the specification's T_VAL and T_SEQ, which
       do not depend on the key source.
     - ``test-watchdog`` (the table against the model for every opcode and
       class or curve), ``test-top-keys-crt-blinding`` (slot-key
       RSA_PRIVATE_CRT jobs under the watchdog)
   * - DR-21
     - Medium
     - A one-bit upset while x + k (P - 1) is formed gives a wrong x' that
       the DH pair check, the ladder check and the consumed-bit compare all
       accept, since each uses the same x', so a wrong result is released.
       A wrong d_p' or d_q' fails the check s'^e = c' instead.
     - Every blinded exponent is formed twice, d_p + k_p (p - 1),
       d_q + k_q (q - 1) and x + k (P - 1), and the two are compared word by
       word before the ladder starts. A difference is a COUNTER fault.
     - ``test-expseq`` (a word of d_p' or x' changed between the two
       formations), ``test-top-private-upsets-blinding`` (the carry of the
       word multiply-accumulate flipped in each of the six formations).
       The ECC scalars d + r n, k + 8 r l l' and the nonce's k + r n are
       formed twice as well: ``test-top-ecc-upsets`` and
       ``test-top-ecdsa-upsets-sign`` flip the same carry word in each
       formation and expect FAULT with cause COUNTER
   * - DR-19
     - Medium
     - A fault, an abort or a bus error during an inline key's pair-area
       beats leaves the area half old and half new.
     - The specification states that such an area is left mixed and that the
       next job reading it fails its pair check (A B^e = 1 mod N, or
       r^x' r^-x = 1 for DH) with CHECK_FAILED and zeros over its
       destination, so it never gives a wrong result.
     - ``test-top-private-pair-cut`` (SLVERR on the last pair beat of an
       RSA_PRIVATE_CRT job, then a second job on the half-written key)
   * - DH check
     - High
     - The first fault campaign found upsets of multiplier 0 during the DH
       ladder that end with OK and a wrong result: the pair check runs on
       multiplier 1, and the result was unblinded on the two contexts of
       multiplier 0 from the same R0.
     - Multiplier 1 forms R0 b' from the ladder's R0 and its own b'_M and
       compares it with R1 into a check code, and the result is unblinded
       on both multipliers and compared. An upset that reaches only the low
       word a group 0 row drops leaves the product unchanged, because the
       next quotient comes from the quotient datapath's own copy, so each
       multiplier checks that this word is zero (``fault_low``, cause
       COUNTER).
     - ``test-expseq`` (R1 corrupted before the compare),
       ``test-top-private-upsets-ladder`` (multiplier 0 in mid-ladder: lane
       1's product in a group 0 row, with a bit set or cleared, ends in FAULT
       with cause COUNTER, the same in a group 1 row, a YA store word and an
       accumulator column end in CHECK_FAILED), ``test-mm`` (the group 0 lane
       upset with the product unchanged). ``make faults`` has not been run
       again since
   * - c' formation
     - High
     - c' is formed once, by a lane MODSUB of the two compared blinding
       products, and the ladder and its check both read that copy (s'^e = c'
       for RSA_PRIVATE_CRT, b'_M on multiplier 1 for DH_MODEXP). An upset
       of the lane during the MODSUB gives a wrong result that every check
       accepts.
     - c' is formed a second time from the products of multiplier 1 and
       compared with the first word by word before the ladder. A difference
       is a COUNTER fault. The second formation and the compare run on lane
       1, so a lasting fault of lane 0, which gave the same wrong words twice
       while both ran there, meets a good copy. Spans are unchanged. The
       memory port that both lanes share is not covered (README, known
       issues).
     - ``test-expseq`` (a word of c' changed while the second formation
       runs, RSA_PRIVATE_CRT and DH_MODEXP, and a bit of lane 0's write or
       read register held at 1 through both formations and the compare),
       ``test-top-private-upsets-blinding`` (a buffer word of lane 0 flipped
       while its first MODSUB writes c', and a bit of its write register
       held at 1 through both formations, for both opcodes). With both
       formations on lane 0, the held bits of ``test-expseq`` opened the gate
       without a fault
   * - Key store refusal
     - High
     - A key command whose access a held RAM turns away keeps that refusal
       in one register until its done, and the refusal of the shadow pair in
       another until the commit. An upset that clears the first releases the
       result with KEY_PAIR passed, and one that sets the second keeps the
       select bit at the commit. Either way a result leaves while the slot
       keeps its old pair.
     - Both refusals are held with complements that move only by the
       change, and each counts when either copy holds it. A mismatch raises
       ``fault_state`` (cause STATE) every cycle until the alarm zeroizes
       the store.
     - ``test-keystore`` (either rail of the command refusal flipped in the
       cycle that forms ``key_err``, with and without a refusal, and the true
       rail of the pair refusal cleared before the commit),
       ``test-top-keys-fault`` (both rails of the command refusal and the
       complement of the pair refusal)
   * - Pending marks
     - High
     - An upset that sets the pending mark of a store in mid-ladder moves
       the second copy over the store at the next product. DH_MODEXP never loads the second copy of YB on
       multiplier 0, which reads zero after a reset or a zeroization, so a
       zero enters the ladder and spreads to R0 and R1. R1 = R0 b' holds
       for zeros, both unblindings agree, and no product has a nonzero
       dropped word, so the job ended with OK and a wrong result (``make
       faults``, seed 1, upset 4531). A cleared mark loses a load.
     - Each multiplier also keeps the marks inverted, updated from their
       own state, and a disagreement raises ``fault_cmd`` (cause CMD) from
       the next cycle until the zeroization. Fault-free spans are
       unchanged.
     - ``test-mm`` (a YB mark set while idle),
       ``test-top-private-upsets-ladder`` (the YB mark of multiplier 0 set
       in mid-ladder ends in FAULT with cause CMD),
       ``test-top-upsets-pending`` (bits 1 and 0 of multiplier 0's marks set
       in the DH and RSA_PRIVATE_CRT ladders, the second campaign's flip of
       bit 1 among them, and bit 1 cleared in P-256 ECDH, each ending in
       FAULT with cause CMD)
   * - DR-18
     - High
     - A word bound only to its index within the output vector: an upset of
       the drain's read address fetches a word of d_p, whose check bits are
       valid for the same index, and the key word leaves on the bus with OK.
     - Each word carries the fold of its bank and word address in its check
       bits. Internal reads take out the place they issued, and the last
       register before the write data takes out the place it expects from
       the job's complemented bank, the output vector of the opcode and
       class, and its own beat count.
     - ``test-opmem`` (words with the check bits of another place),
       ``test-dma`` (a repeated word, the next word, the other bank, a word
       two address bits away, a bank complement naming the other bank),
       ``test-top-keys-fault-place`` (the drain's read address, also moved
       onto d_p, its bank select, the operand-memory port address, the read
       bank selects), ``test-top-keys-fault-place-count`` (the write beat
       buffer's pointers and count, raised, lowered and moved, which its
       vote corrects and reports, so the job ends with the alarm),
       ``test-top-upsets-place`` (the place queue's count and pointers and
       their voted copies, the second campaign's flip of the count among
       them, each ending in FAULT with cause COUNTER)
   * - X25519 check
     - High
     - The second fault campaign found an upset of multiplier 0's quotient
       context during the inversion of an X25519 job, and one of a table
       entry of the inversion in the field register file, that end with OK
       and a wrong result. The inversion, the product x = X0 / Z0, its
       conversion and the store run after the relation check, and only the
       all-zero check followed them.
     - X0 and Z0 are copied before the relation check reads them. After the
       conversion x is stored and read back, and multiplier 1 forms x Z0
       from the copy, compared with the copy of X0, and converts x again,
       compared with the words read back. ECDH has the same checks of its
       x (row ECDH check).
     - ``test-ecc`` (Curve25519 cases), ``test-top-ecc-upsets`` (a table
       entry of the inversion and x in the file before its store),
       ``test-top-upsets-quotient`` (multiplier 0's quotient context in the
       X25519 inversion, the campaign's flip among them, and in the P-256
       ECDH ladder, each ending in FAULT with cause COUNTER from the low word
       check)
   * - ECDH check
     - High
     - Found by reasoning after the X25519 check. ECDH converted its affine
       x out of the Montgomery domain and stored it after the on-curve check
       of the result, and nothing read x, the conversion or the store again.
       A one-bit upset of x in the file after the check's last read, of the
       conversion product on multiplier 0, of x in the file before its STM
       or of the transfer unit's buffer during the STM gave a wrong shared
       secret with OK.
     - x is stored into RES and read back. Multiplier 1 takes x and Z0 of the
       ladder's result, forms x Z0 in context A, compared with X0, and converts
       x again in context B, compared with the words read back. Both compares
       are in the result group. The second context comes with the product, so
       the check costs one product on the idle multiplier, an LDM and two CMP,
       15 cycles of T_SEQ on P-256 (``make ecc-step``), where a second on-curve
       check of the converted x would need three more products. An upset of x
       after the on-curve check reaches both conversions alike, and only x Z0 =
       X0 sees it. An upset of the first conversion, of x in the file before
       the STM or of the STM's buffer leaves RES different from the second
       conversion. An upset of X0 or Z0, of the second conversion or of the
       words read back fails a compare and the job with it. Upsets before the
       on-curve check are left to that check. ECDSA_SIGN shares the ladder but
       not this code. Its r is formed by two conversions on multiplier 0 and
       checked by the second on-curve check and by the r read back, so it was
       left unchanged.
     - ``test-ecc`` (P-256 cases), ``test-ecc-wide``,
       ``test-top-ecc-upsets`` (x after the on-curve check, the conversion
       product, x before its store and the STM buffer)
   * - MM start count
     - High
     - The second fault campaign (``make faults``, seed 2, upset 517) flipped
       bit 2 of multiplier 1's start count at cycle 1,024 of a DH_MODEXP job
       of class 1, and the job ended OK with a wrong result. Multiplier 1 was
       writing the words of c A' (entry 19 of the DH program), and its count
       had already run back to 0. The flip took it to ROW_START, so the
       product ran its rows again and wrote its words a second time while
       the lane formed c' from the two blinding products on the same memory
       port. The ladder and every check read that one c', so all of them
       agreed on the wrong value.
     - The start count is held with its complement, the two are compared
       every cycle, and a mismatch raises ``fault_cmd`` (cause CMD).
     - ``test-mm`` (the count flipped while idle and after an issue, its
       complement flipped), ``test-top-private-upsets-start`` (the campaign's
       upset on the current design)
   * - DMA write address
     - High
     - Found by reasoning. The write command's address, ring and tag, the
       address and tag of the burst presented and the code and tag of the
       response were single registers. One upset could send a result burst
       into another tenant's memory, check a command against another ring's
       window, or post a response with another job's tag or another code.
     - Each is held three times, true, complemented and true again, read
       through a vote, and a disagreement raises ``fault_counter`` (cause
       COUNTER). The burst address and the response leave through the vote
       on the register outputs. The response's valid bit joins the voted
       control state, and its bus error mark keeps a complement and a second
       true copy (cause STATE).
     - ``test-top-keys-fault-place-count`` (each register flipped once
       while in use, the job ends with FAULT and the alarm, no burst leaves
       outside the destination)
   * - DMA read path
     - High
     - Found by reasoning. The read direction voted none of its queues,
       held its control state with a complement only and kept its command
       and burst addresses, rings, tags and lengths, its first marks and its
       response in single registers. One upset could read another tenant's
       memory, skip the window check, or lose, repeat or cut short a read
       burst, which leaves the fill without its end, a hang that the span
       watchdog does not see.
     - The queues vote their pointers and counts and queue every entry
       three times apart from the data words. The control state, with the
       response and descriptor beat valid bits, gains a second true copy and
       a vote. The addresses, rings, tags, length, the packed beat's code and
       tag and the response are held three times (cause COUNTER), and the
       first, token and descriptor marks with a complement and a second true
       copy (cause STATE).
     - ``test-top-keys-fault-place-count`` (the fill rows, each register
       flipped once while the message is read, the job ends with FAULT and
       the alarm)
   * - DMA flush hold
     - Medium
     - Found by reasoning. The register that holds a flush or zeroize until
       the master is idle was single, and the request became a pair only at
       the last register before the write data. An upset that cleared it
       could send an aborted job's beats with their strobes on, writing a
       checked result or zeros over a destination, and one that set it
       flushed a result without an alarm.
     - The hold register keeps a complement that follows the complement
       rail of the request, either rail is obeyed, the last register takes
       both rails as its flush pair, and a split hold pair raises STATE.
       The engine abort stays one register with its parity copy (README,
       known issues).
     - ``test-top-keys-fault-place-count`` (the hold set and its complement
       cleared in mid-drain), ``test-dma`` (no state fault through flushes
       and zeroizes)
   * - Late alarm
     - Low
     - Seed 2 of the fault campaign on commit 7fbc0d0 flipped bit 0 of
       multiplier 1's memory enable (upset 134) and bit 5 of the ECC
       sequencer's up-counter (upset 4511) 13 and 35 cycles after the last
       write response of an RSA_PRIVATE_CRT job's destination and pair area.
       The stray enable met the clear of the job's bank (CMD) and the counter
       its down-counter (COUNTER). The job had given up its bank, so it posted
       FAULT over the checked result and the refreshed pair, and the campaign
       counted that as missed because the destination was not zero. The
       specification did not say what such a job leaves.
     - The specification now states that a job whose last output response
       came three or more cycles before the alarm posts FAULT and leaves its
       outputs as written. The campaign counts that end as detected when
       the outputs equal the fault-free run, and the bench expects it. The
       design is unchanged.
     - ``test-top-private-upsets-late`` (both upsets at the campaign's cycles
       and the alarm on the third cycle), ``test-top-faults-short`` (the
       classifier on made-up outcomes)
   * - MM row operation
     - High
     - A fault campaign on the design with the start count's complement
       (``make faults``, seed 1, upset 3278) flipped bit 1 of multiplier 0's
       row operation at t0 + 31,291 of a DH_MODEXP job of class 1, in
       mid-ladder, and the job ended OK with a wrong result. The flip turned
       a LADDER step into LOADW, which writes nothing back, so the ladder
       state stayed as it was. When the step's swap bit is clear, a skipped
       step leaves R1 = R0 b' and the stores in the order the next step
       expects, so the ladder check holds, and both unblindings start from
       the same wrong R0. The pair check runs on multiplier 1 and does not
       see it. An upset of the write-back cycle (``t_mul_reg`` and its
       earlier stages) skips or moves the write-back in the same way.
     - The operation and the write-back cycle are held with their
       complements in each of the three stages of the multiplier's
       controller, compared every cycle, and a mismatch raises
       ``fault_cmd`` (cause CMD) until the zeroization. Cycle counts are
       unchanged.
     - ``test-mm`` (every bit of each of the twelve registers flipped in
       MUL, LADDER and MUL_OUT products), ``test-top-upsets-rowop`` (the
       campaign's upset, flips of each stage and its complement in the DH
       ladder, the pair refresh, the ladder pair out, both unblindings and
       conversions, a step of multiplier 1, the RSA_PRIVATE_CRT ladder and
       unblinding, and the P-256 ECDH ladder, each ending in FAULT with
       cause CMD)
   * - DR-22
     - High
     - MM0 issues P1 (Z0 Z1, Z0 Z0) at cycle c and P2 at c + 24. P2 arms the
       field register file's single capture of MM0 while P1's arm is still
       pending until c + 37, so the command fault trips in the first
       overlapped pair of every ECC job, and without that check P1's quads
       would land in P2's registers.
     - Each capture keeps two arms in issue order, each held with its
       complement, and a stream takes the oldest. A third arm, an arm or
       head pointer that differs from its complement is a command fault.
     - ``test-frf`` (two pending arms, a refused third arm, a third arm in
       the cycle that spends the oldest, a split arm and a split head
       pointer), ``test-top-ecc-upsets`` and ``test-top-ecdsa-upsets-sign``
       (the arms and head pointer upset, FAULT with cause CMD)
   * - DR-23
     - High
     - P2's operand copies move into the stores at c + 28 and its rows read
       them up to c + 47, but P1, an MM_MUL, writes its results back into X
       and Y at about c + 33, so P2 multiplies P1's results.
     - A product whose successor issues before its done writes nothing back
       into its own stores. A product issued at or after its predecessor's
       done keeps its write-back, which the inversion chains need. The
       controller decides at the successor's issue and holds the mark with
       its complement.
     - ``test-mm`` (moving pairs at m = 4, 9 and 16, the write-back rule
       both ways, an upset of the mark), ``test-arith`` (pairs on both
       multipliers with each result in its place)
   * - DR-24
     - Medium
     - The sequencer waits on units that are busy from issue to done, so P2
       cannot issue at c + 24. If MM0 is freed after the pair period, a load
       of t2 (P1's result) either waits for P2's done at c + 61 or reads t2
       before it is written at c + 35.
     - The sequencer holds the due cycles of each multiplier's two products
       with their complements, issues a product once the pair period has
       passed, and its wait fields name the newer or the older product's
       done. A due count that differs from its complement is a STATE fault.
       A capturing product also waits while its stream would meet the other
       multiplier's, because the file takes one stream at a time, a case the
       review did not name and the first run on the hardware found.
     - ``test-ecc``, ``test-ecdsa`` and ``ecc-step`` (the bound checker
       compares every product's done with the sequencer's due cycle),
       ``test-top-ecc-upsets`` and ``test-top-ecdsa-upsets-sign`` (each due
       count upset on ECDH and ECDSA_SIGN, FAULT with cause STATE)
   * - DR-25
     - Low
     - Moving products at 0 and 24 (dones 37 and 61) and an MM_LOAD of
       m = 4 at 29 whose done falls at 37, so the master sees one done pulse
       for two commands. No program does this.
     - A load whose done falls within two cycles of a queued move's done is
       a command fault, as are a third moving product and a product whose
       stream would meet a queued one.
     - ``test-arith`` (each refusal of the route, split queue entries)
   * - Fetched entry
     - High
     - The fault campaign (``make faults``, seed 1) flipped bit 1 of the
       exponentiation sequencer's unit register at t0 + 11,056 of a DH_MODEXP
       job of class 1. The ladder step meant for MM0 went to lane 0 as a
       subtraction of zero words, MM0 skipped one step, and with that step's
       swap bit clear R1 = R0 b' still held, the pair check on MM1 was
       untouched and both unblindings started from the same wrong R0, so the
       job ended OK with a wrong result.
     - Every field of the fetched program entry is held with its
       complement, and a split raises STATE and shuts the gate.
     - ``test-expseq`` (the unit flipped in the DH ladder, a complement in
       the CRT ladder), ``test-top-upsets-cmd`` (the campaign's upset and
       eight fields of the RSA_PRIVATE_CRT program, FAULT with cause STATE)
   * - ECC job parameters
     - High
     - The fault campaign (seed 2) flipped bit 2 of the ECC sequencer's
       scalar word count at t0 + 66,679 of a P-256 ECDSA_SIGN job with an
       inline key. The count fell from 5 to 1 late in the nonce ladder, and
       the job ended OK with a wrong signature and no alarm.
     - Every job parameter of both sequencers is held with its complement,
       and so are the loop registers and the marks of the compares and
       probes in flight. A split raises STATE and shuts the gate. The due
       counts' complements count on their own.
     - ``test-top-upsets-eccjob`` (the campaign's upset, an early flip and
       five more registers, FAULT with cause STATE), ``test-top-upsets-cmd``
       (the check slot of a lane command), ``test-expseq`` (the complement
       of K)
   * - Program table of the exponentiation sequencer
     - Medium
     - A fault in the program table or its address writes a field and its
       complement alike, so the complements of the fetched entry cannot see
       it.
     - Each row carries odd parity over the row and its address. The
       fetched row and its parity bit are held in the entry registers and
       checked there in every cycle of the program, with cause STATE. The
       failing entry may still issue in the cycle before the check.
     - ``test-top-upsets-prog`` (table output and address transients at the
       fetch, FAULT with cause STATE), ``test-expseq`` (a field and its
       complement flipped alike, the held parity bit)
   * - DH compare length
     - High
     - A valid DH_MODEXP job of class 8 compared the two formations of
       x + k (P - 1), 65 words, in one lane command, above the lane's limit
       of 64 words. The lane missed its done, the alarm rose with cause CMD
       and the key store was zeroized, so one valid job erased every key.
     - The compare is split at the lane's limit. A bound checker asserts
       that no command of the exponentiation sequencer exceeds its unit's
       length limit.
     - ``test-expseq`` (both private programs of every class up to the
       ladder), ``dh-cycles`` (class 8 to its end)
   * - Pair integrity
     - High
     - ``test-top-rules-integrity-pair`` flipped bit 0 of the DMA's
       operand-memory address register, or bit 0 of every entry of the write
       beat queue, after two of the eight pair beats of an RSA_PRIVATE_CRT
       job of class 1 had gone out. The failing beat and the rest of its
       field went out as zeros with every strobe set, so the job posted
       INTEGRITY and left zeros in its pair area, so the pair check of every
       later job with that key block would fail.
     - A beat of a command that carries the keep pair is stopped, as a
       flushed beat is, from the beat that fails its check to the end of
       the command, so every strobe is clear. The stop is formed from the
       true rails of the keep and integrity pairs and its complement from
       their complement rails, so one upset of either pair can only clear
       the strobes or raise GATE.
     - ``test-top-rules-integrity-pair``, ``test-dma`` (a pair command with
       a flipped word), ``a_integrity_pair`` in ``rpk_dma_chk``
   * - Job order pointers
     - High
     - A top-level run flipped single bits of the job controller in the
       middle of the sequencer of the first of two queued RSA_PUBLIC jobs of
       class 2. A flip of the running job's operand bank ended the job OK
       over a destination of zeros. A flip of the record turn sent a one-beat
       write outside every job's fields, stretched the first job's span from
       4,621 to 8,930 cycles and left the second job without a record. Neither
       raised the alarm. A flip of the executing slot was seen only by the
       span watchdog.
     - The controller's order pointers (claim, oldest slot, record turn,
       executing slot and its operand bank), its resume and abort clear
       marks, the job table's slot fields that decide a result or a bank, the
       record's descriptor fields (ring, sequence, tag, interrupt flag,
       opcode, class and key), the bank and scrub marks, the fill's read
       error marks and the drain's slot marks and held commands are each held
       with a complement. The oldest slot, the record turn and the drain's
       issued mark still order the zero rewrites and the records after the
       alarm, so they are held three times and read through a vote. Copies
       that disagree set a fault flag in the next cycle, which raises STATE.
     - ``test-top-job-upsets-order``, ``-slot``, ``-marks`` and ``-record``
       (each register flipped in queued RSA_PUBLIC jobs, FAULT with cause
       STATE)
   * - Monitor refault
     - High
     - The alarm from a parity upset zeroized the stores, and 1,025 cycles
       later an upset of one of the fault monitor's own registers found
       words of the key store and the operand memory that had been set
       after the sweeps passed them. The monitor's zeroize was already high,
       so no store started again, zeroize fell when the first zeroization
       would have ended and the words stayed set.
     - A mismatch of the monitor's rails while zeroize was already high
       drops zeroize for one cycle and raises it again, which a register of
       the zeroize as the stores last saw it, held with its complement,
       tells apart from an upset that raised zeroize itself. The operand
       memory sweeps on once round from a new rising zeroize, and a request
       for every slot of a key store group in the middle of a sweep leaves
       the words already passed as a tail swept after the other slots, so
       the new request ends within the bound and earlier ones keep theirs.
     - ``test-top-rules-monitor-refault-during`` (each monitor register
       flipped during the alarm's zeroization), ``test-faultmon`` (the drop
       and the second rise, upsets of the new register), ``test-keystore``
       (every slot requested again during its sweep), ``make formal``
       (``zeroize_opmem`` and ``zeroize_keys`` time each request to its own
       round)
   * - Read latch
     - Medium
     - The key store's sweep writes each word in a read-first macro, so the
       output latch of each RAM kept the old contents of the last word swept,
       with real data the refreshed B_M of a class 8 key in slot 3, after
       the alarm's zeroization had ended.
     - Each busy period of a key store RAM ends with a read of the word just
       swept, unless a key command takes the RAM in that cycle, and the key
       store reports busy until the read is done.
     - ``test-top-rules-alarm-read-register`` and
       ``test-top-rules-alarm-read-register-wide``, ``test-keystore`` (the
       latches read zero after every zeroization)
   * - Abort against a record
     - High
     - An engine abort answered from the cycle before a completion record's
       address until its beat is presented: the record goes out with its
       strobes clear, yet TAIL, ERRCNT[0x16] and ERROR count it. The fetch
       point was reloaded from TAIL before a record answered in the last
       cycles had reached it. Enabled again, the ring skips the descriptor
       or runs it again with TAIL past HEAD (pending 65,535), and every
       later DOORBELL answers SLVERR until reset. Early failures too.
     - The write response carries a flush mark, held three times, and the
       completion writer counts a flushed record only under the alarm or
       outside an engine abort. Its marks are held with their complements,
       and the abort's clear waits until every record answered has reached
       TAIL.
     - ``test-top-engine-abort-record`` (the abort on each cycle around
       the record of a job and of an early failure, with and without
       backpressure), ``test-top-engine-abort-sweep`` and ``-full``,
       ``test-top-alarm-record`` (the alarm's rule unchanged), ``test-dma``
   * - Abort against a bank clear
     - High
     - An engine abort whose clear falls in the cycle that ends an operand
       bank clear loses that end, and ABORTING stays set until reset. One
       whose clear falls in the cycle that starts a clear books it to the
       other bank, so ABORTING clears with a bank that still holds the
       next job's operands.
     - The abort's clear blocks only the allocation and release of banks,
       and the start and end of a clear are booked in every cycle. An
       assertion ties the bookkeeping to the clear that the operand memory
       runs.
     - ``test-top-engine-abort-banks`` (three cycles either side of each
       clear's start and end, with one and with three jobs),
       ``test-top-engine-abort-banks-full`` (partly run)
   * - Upset of the abort state
     - Medium
     - An upset that sets the engine abort register in a quiet engine lets
       the abort's clear drop the jobs in flight in the same cycle, two
       cycles before the parity alarm rises, so they post no FAULT record.
     - None. The alarm follows and the engine stops until reset, and no
       result is released. Listed in the README known issues.
     - None
   * - Ring abort under an engine abort
     - Low
     - An engine abort written while a ring abort runs ends it: ABORT reads
       0, and the descriptors that had no ABORTED record run when the ring
       is enabled again. The specification did not say so.
     - The specification now states it in the engine abort row.
     - None
