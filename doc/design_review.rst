Design review
=============

Each row is a failing case of the plan, worked through before design work.
Cases DR1 to DR11 cover the first plan, and R1 to R3 were added to it. Cases
W1 to W5 cover the write path and the re-decode of rewritten rows, B1 to B4
the byte flags, C1 to C6 combining two reads, D1 to D6 two blocks decoded
concurrently and E1 to E5 C2 syndromes accumulated at ingest. Each row gives the failing case, its severity, the fix taken
into the specification, and the test or run that covers it. Tests are run by
``make test-top-NAME`` (top level) or ``make test-unit-NAME`` (unit).

.. list-table::
   :header-rows: 1
   :widths: 5 40 10 25 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - DR1
     - Four dead tracks (eps = 32) and a live row with two errors. Column
       fills echo the row's error into all 32 erased rows, all 33 rows
       locate one column, the vote reaches 33 and the block is reported clean
       with wrong bytes.
     - Data corruption
     - At eps = 32, rows in E are not row-decoded, not counted in votes and
       not solved in the stall step.
     - top ``dr1``
   * - DR2
     - Same setup. An echoed erased row passes the filter, the row pass
       writes it, the next column fill restores it, until the cap.
     - Missed target
     - The DR1 rule. Blocks converge by about h = 4.
     - top ``throughput`` (long), highest h per block reported
   * - DR3
     - The pass type after post-processing was undefined, so model and RTL
       could disagree on h and the anchored flags.
     - Model and RTL disagree
     - The next pass type is state. A pass after post-processing is always a
       column pass and counts in h.
     - top ``stall0``, unit ``seq``
   * - DR4
     - Track skew puts block N+1 row 0 before block N row 255. Closing N on
       the first row of another block loses row 255, and a late row opened a
       duplicate block.
     - Lost or duplicated block
     - Two open blocks, closing on a row two numbers later, modular block
       numbers, late rows discarded and counted, reposition closes both.
     - unit ``ing``, top ``skew``
   * - DR5
     - The two-by-two stall of the requirements never reaches the stall step.
     - Spec ambiguity
     - The specification states the smallest stalls the stall step clears
       and the outcome of a two-by-two at each eps.
     - top ``stall0``, ``stall24``, ``stall32``
   * - DR6
     - Write mode: a block flagged for full rewrite freed its slot with its
       rewrite entries still queued.
     - Data corruption on the medium
     - Queue entries carry slot and block number and are purged before the
       slot is freed.
     - unit ``fmt`` (queue overflow, discard), top ``wovf``, ``wdiscard``
   * - DR7
     - Cap, post-processing and early ends overlapped, so a pass could start
       beyond the cap.
     - Model and RTL disagree
     - Decision order at each pass end: early end, cap, convergence.
       Post-processing only below the cap.
     - top ``cap2``, ``cap3``, ``early``, unit ``seq``
   * - DR8
     - With the host stalled, preempting the decoding block frees nothing,
       and dropped blocks each needed a descriptor.
     - Lost block
     - Preempt only when the oldest slot-holding block is decoding.
       Consecutive drops share one descriptor.
     - top ``hoststall``, unit ``seq``
   * - DR9
     - A Berlekamp-Massey iteration in one cycle needs about 19 logic
       levels.
     - Timing failure
     - Reformulated inversionless Berlekamp-Massey, one multiply and one add
       per step.
     - ``make synth-unit-kes``, top ``activity``
   * - DR10
     - A window of 32 rows with dead at one exact row or fewer gives a
       false-dead probability of 8 x 10^-6 per window.
     - Missed target
     - Defaults of dead at zero exact rows and live at four in a 32-row
       window.
     - unit ``dtd``, top ``livetrack``, ``trackdie``
   * - DR11
     - The encoder's column-state array on single-port macros cannot read
       and write a slice every beat.
     - Missed unit rate
     - Flops, or banking with no read and write on one macro in a cycle.
       Built as two banks (even and odd slices) with each write three cycles
       after its read, and a slice is not issued while its bank is written,
       which gives one bubble per row.
     - unit ``enc`` (3,072 cycles per block, 650 host wait cycles per block),
       top ``wcycles``
   * - R1
     - Missing rows written as zeros are valid codewords. With four dead
       tracks and a malformed live row, or a block flushed after 16 rows,
       the block could end clean with zeros.
     - Data corruption
     - Missing and malformed rows are erased rows. A block with more than 32
       erased rows is not decoded and is reported failed and for re-read.
     - top ``missing``
   * - R2
     - A track that stops delivering rows is never declared dead, because
       its window never fills.
     - Missed target
     - At block close each missing or malformed row counts as a non-exact
       row of its track, and a row with the sync-loss flag counts as
       non-exact.
     - unit ``dtd``, unit ``ing``, top ``missing``
   * - R3
     - Rewritten rows arrive after their block has closed and are discarded,
       so a block verified as written can be unreadable.
     - Data loss
     - A failed block is held while slots allow, and its rows that were not
       exact at arrival are replaced by later exact copies before a second
       decode (interface specification, Rewritten rows).
     - units ``ing``, ``csyn``, ``seq``, top ``rewrite``, ``rowfix``,
       ``holdend``, ``holdflush``, ``holdslots``, ``hold0``, ``stagedclean``
   * - W1
     - A rewrite reaches the read detector while its block is still in its
       syndrome pass or first decode, so it was discarded as late, or would
       make the result depend on decode timing if written at once.
     - Data loss, model and RTL disagree
     - Exact late rows are staged outside the slot from close on, and used
       only after the decode ended failed. Which rows count is decided in
       stream terms.
     - top ``rewrite`` (rewrites during the syndrome pass, the first decode
       and after the failed end), unit ``ing``
   * - W2
     - A re-decode loaded the arrival syndromes, so rows that the first
       decode had corrected looked failing again, and an anchored column got
       enough votes to be released and corrupted.
     - Data corruption
     - The re-pass recomputes the row and column syndromes from the content
       after the first decode, and anchors start clear.
     - top ``rowfix`` (40 rows corrected in one column before the re-decode),
       unit ``csyn``, syndrome invariant check in every top-level test
   * - W3
     - The last block of a stream ends failed with slots free and no later
       block arrives, so its hold never ends and it never drains.
     - Hang
     - The hold is bounded in cycles (HOLD), and FLUSH and a pending mode
       change end every hold.
     - top ``holdend``, ``holdflush``, ``holdslots``, unit ``seq``
   * - W4
     - A lost or malformed verify row was neither verified nor queued, so
       its block waited for the deadline, and with DEADLINE = 0 forever.
     - Hang, needless full rewrite
     - Verify windows close in stream terms or on VFY_TIMEOUT, which cannot
       be disabled, and every row without an exact verify is then queued.
     - top ``wlost``, ``wlost0``, unit ``fmt``
   * - W5
     - At the tape rate every rewrite costs host throughput, and a dead write
       head retried its rows ahead of new data until the deadline.
     - Missed target, starvation
     - The specification states the host rate net of rewrites and the
       encoder's own rate. Each row has a retry limit, after which its block
       is flagged for full rewrite.
     - top ``wrate``, ``wratedead`` (long), ``wdead``, ``wcycles``, unit
       ``fmt``
   * - B1
     - Byte 3 of beat 4 of row 40 is flagged, so TUSER differs between the
       beats of a well-formed row. A constancy rule over all of TUSER would
       make the row malformed, or not exact, and on the verify port queue it
       for rewrite.
     - Data loss, needless rewrites
     - The flags sit above bits [29:0], are sampled on every beat and are
       outside the constancy rule. A flag never makes a row malformed or not
       exact, and flags of lanes with TKEEP low are ignored.
     - top ``flagb1`` (flags that change from beat to beat, lane 15 of beat
       10 set, malformed and verify-bad counts and the detector state
       checked), ``wflagb1`` (verify rows with flags and rewrites), unit
       ``ing`` (flags on every beat, rows stay well-formed and exact)
   * - B2
     - A FLAG_LIMIT of 32 with four erased tracks' worth of rows leaves a
       column no check, so a live row with two errors is echoed into the
       flagged rows, 33 rows locate one column and the block ends clean with
       wrong bytes.
     - Data corruption
     - FLAG_LIMIT is 0 to 31, a larger write stores 31, and the default is
       30, so a column with flags keeps at least one check.
     - top ``flagb2`` (limit 31, three dead tracks, a fourth track flagged
       on every byte and a live row with two errors, never clean with wrong
       bytes, and a write of 32 that reads 31)
   * - B3
     - The flags of a row could be taken from the slot's previous block, or
       lost, when the block closes on the last beat of its last row, by a
       flush or by a row of block N+2.
     - Model and RTL disagree
     - Ingest has priority on each row flag table. A block's syndrome pass
       reads no flag of its slot while ingest still has a flag write of that
       slot pending, and the close is reported at least six cycles after the
       block's last flag write. The flags of a block are fixed when it
       closes, from the kept copies of its own rows, and corrections never
       change them.
     - top ``flagb3`` (each close in a slot whose previous block had other
       flags, row 1 arriving last), unit ``ing`` (the three closes, flags read
       as soon as the close is reported), unit ``csyn`` (pass requests while
       the table is still written), and bound assertions that no read and
       write meet on one table macro and that no flag read is taken while a
       write of its slot is pending
   * - B4
     - The flagged-byte and dropped-column counts had several readings: rows
       of E, columns with zero syndromes, columns decoded in more than one
       pass, limit 0, and a re-decoded block.
     - Model and RTL disagree
     - The flagged-byte count is the flag bits of the kept copies of arrived
       rows, rows of E included. The dropped-column count is the distinct
       columns decoded at least once with E alone while they had a flag
       outside E, 0 when flags are off. A re-decoded block reports its
       second decode.
     - top ``flagzero``, ``flagtwopass``, ``flaglimit0``, ``flagext``,
       ``flagredecode``, ``flagdup``, unit ``seq`` (dropped map and counts,
       limit sampling, re-decode), unit ``coldec`` and ``kes`` (the limit
       choice per column against a C reference)
   * - C1
     - Read 1 has five dead tracks (ERASE_OFF) and a malformed row 3, read 2
       has four of them dead (eps 32) and two flipped bits in live row 3. A
       combine that took a zero-filled or dead-track copy as checked, or that
       decoded at eps 32 without the four-track rule, could end clean with
       wrong bytes.
     - Data corruption
     - Only a copy that arrived well-formed off its read's mask ranks above
       1. The combined mask is the tracks in both masks, with track erasures
       disabled above four, and E and the four-track rule follow as for any
       block.
     - top ``combinec1``, ``combine32``, model self-test (rank rule)
   * - C2
     - CTRL.RETAIN_RELEASE, a mode change or a block opening with no other
       free slot during the combine pass freed or handed out the retained
       slot while the pass still read it.
     - Data corruption
     - From the combine decision to the end of the combine pass the retained
       slot belongs to the combine. Other release causes are ignored and the
       combine frees the slot at the end of its pass.
     - top ``combinec2`` (each cause timed by polling RETAIN_STATUS.COMBINING)
   * - C3
     - A retained slot changed how later blocks were held, preempted or
       dropped at line rate, and a combine with no other free slot could
       stall the stream behind the re-read.
     - Missed target
     - Once its descriptor has been sent, the retained slot counts as free
       for STATUS, preemption and the hold's rule of two free slots, and a
       block that finds no other free slot takes it. The re-read is combined
       only when another slot is free after any block opening in the same
       cycle, otherwise it goes on as it ended.
     - top ``combinec3``, ``retaindrop``, ``retainunsent``, ``retaintake``,
       ``retainsame`` (long), unit ``seq`` (``combine_open_last``,
       ``combine_open_spare``)
   * - C4
     - After a locate elsewhere, or after the block number wrapped modulo
       2^16, a block with the retained number was combined with an unrelated
       copy.
     - Data corruption
     - Only a copy armed by CTRL.RETAIN_ARM is combined. An unarmed copy is
       freed by the first block after a flush or by a reposition, and an armed
       copy by a block above it opening before its re-read.
     - top ``combinec4``
   * - C5
     - A retained block kept a slot across a mode change, so the change never
       took effect, and STATUS never showed IDLE with a block retained.
     - Hang
     - A pending mode change frees a retained block once no combine holds it,
       and STATUS counts the retained slot as free.
     - top ``combinec5``
   * - C6
     - The source of each row had to be formed before the combine pass, which
       could make the pass much longer than a re-pass.
     - Missed target
     - The sequencer forms the source map in at most 256 cycles, and the
       combine pass takes at most 64 cycles more than a re-pass of the same
       slot.
     - unit ``seq`` (take map at each combine start), unit ``csyn`` (combine
       pass against a re-pass plus 64 cycles), ``cg_combine`` (take map
       against the rank rule in every top-level combine). The source map is
       formed in one cycle (design description, Retained reads), so there is
       no cycle count to check. The combine tests also report the combine
       pass length beside the longest plain re-pass and the cycles from the
       later of the window's close and the decode end to the combine pass
       start, without a check
   * - D1
     - With two decode contexts, block N's decode ends while its buffer
       corrections are still queued and its context takes block N+2 at once.
       The queued corrections look up their slot through the context and land
       in N+2's slot, and N's pending count, kept in the context, is reset, so
       N drains uncorrected.
     - Data corruption
     - Every column and row job carries its slot from its issue to its
       buffer correction, and the buffer keeps the pending corrections per
       slot. A decode end no longer waits for the buffer. A slot's hand-off to
       the drain and its re-pass wait for its own corrections.
     - top ``trail`` (the decoder takes the next block while the last one's
       corrections are still queued, both matched to the model, held
       syndromes checked at the next decode's first pass), unit ``buf``
       (per-slot pending state against the model), unit ``seq`` (corrections
       trailing by 2,500 to 3,000 cycles, and ``trailing_corrections_ctx2``
       with two contexts), top ``ctxreuse`` (a context takes a block while
       the corrections of its last block still trail, under DECODE.CONTEXTS 1
       and then 2, every block matched and the held syndromes checked at each
       decode start), checker ``sam_corr_slot_checker`` (every buffer write
       lands in the slot that its context held when it issued the job)
   * - D2
     - A held block's re-pass runs while the other context is idle, and the
       re-decode's row table is loaded during the pass from the row status
       table, which holds arrival syndromes until the pass ends. The
       re-decode's first row pass corrects rows that are already right.
     - Data corruption
     - A first pass loads the row table during the pass, into the context
       bound at its start. After a re-pass or combine pass the table is loaded
       from the recomputed values after the pass has ended.
     - A re-decode is offered to a context only after its re-pass or combine
       pass has ended. Top ``ctxredo`` (re-decodes after staged rows, one
       beside a long decode in the other context and one with it idle),
       ``ctxredo0``, ``ctxredoyounger``, ``ctxstaged`` and ``ctxcombine``,
       each with the held row syndromes checked against the buffer at the
       re-decode's first job and every block matched to the model. Unit
       ``seq`` (``redecode_beside_decode``: the table load starts after the
       re-pass ends while the other context decodes)
   * - D3
     - Read 2 ends failed and is held, and the next block takes its context.
       The combine's source map reads read 2's working row state, now the
       next block's. Separately, the retained-read context captured at a
       decode end holds a younger block's bits when decode ends come out of
       block order.
     - Data corruption
     - The decode-end record of each slot (arrived, exact at arrival, failing
       at the end) is kept with the block's status. The source map reads read
       2's record, and the retained-read context is copied from the slot's
       record at the hand-off.
     - unit ``seq`` (``combine_after_decoder_reuse``: the decoder holds the
       next block at the combine decision, and 63 rows would rank differently
       from its row state; ``combine_both_contexts_busy``), top ``ctxcombine``
       (the re-read's context takes the next block before the combine
       decision), ``ctxretain`` (the retained block ends its decode after a
       younger failed block) and ``ctxcombinebusy``, each with the taken-row
       count, content and decode matched to the model
   * - D4
     - Blocks k and k+1 both decode to DEADLINE, counted from their first
       pass. Block k+2's syndrome pass ends as k's deadline fires, k finishes
       its pass, and k+2 reaches h = 2 past 10,000 cycles. Its own deadline
       starts late by the wait, so the lag grows every two blocks.
     - Missed target
     - DEADLINE counts from the end of the block's syndrome pass (of its
       re-pass for a re-decode), so a wait counts against the waiting block,
       and its default is 29,000 cycles.
     - unit ``seq`` (``deadline_while_waiting``), top ``deadwait`` (a block
       whose deadline passes while it waits ends at h = 1), top ``deadchain``
       (long: deadline-bound blocks followed by four-dead-track blocks, each
       block's wait for a context and time to h = 2 reported, h = 2 within
       10,000 cycles required), top ``ctxdeadline`` (DEADLINE in each
       context)
   * - D5
     - A held block's hold ends just before a four-dead-track block's last
       row. Its re-pass takes the syndrome pass unit first, and its
       re-decode, older and below h = 2, wins every engine, so the new block
       reaches h = 2 near 14,500 cycles.
     - Missed target
     - Only a first decode gets the first-two-half-iterations priority. A
       re-pass or combine pass yields the pass unit at its next slice
       boundary to a first pass that has a free bank, and resumes.
     - unit ``csyn`` (yield at the first, a middle and the last slice
       boundary, resumed results equal to an unbroken pass), unit ``seq``
       (``arbitration_first_h2_then_order``: a first decode below h = 2 wins
       over an older block, a re-decode never does, otherwise the older block
       wins), top ``yieldrewrite``, ``yieldcombine``, ``ctxyield`` and
       ``ctxyieldcombine`` (a hold ending just before a four-dead-track
       block's last row, with a rewritten row and with a combine, and that
       block at h = 2 within 10,000 cycles)
   * - D6
     - DECODE.CONTEXTS is written to 1 while context 1 holds a long decode.
       The next block enters context 0 and two blocks decode at once.
     - Minor
     - A block enters decode only while fewer contexts than DECODE.CONTEXTS
       are busy.
     - unit ``seq`` (``contexts_written_while_busy``), unit ``csr`` (DECODE
       writes and reset value, CTX_BUSY, CNT_OVERLAP), top ``ctxcount``
       (DECODE.CONTEXTS written 2 to 1 with both contexts busy and 1 to 2 with
       one busy, STATUS.CTX_BUSY watched and CNT_OVERLAP checked)
   * - E1
     - Block 5's sparse pass writes the flag maps of slices 2 and 3 into bank
       0. Block 6 takes bank 0 with no flag and no sparse pass, and its column
       45 is decoded with block 5's flagged row 100 as an erasure: 25
       erasures and four errors fail where the reference, with E alone,
       succeeds. Separately, maps built only when flags are enabled miss a
       FLAG_LIMIT written from 0 to 30 between close and decode start, and
       nothing forms the flagged-byte count at FLAG_LIMIT 0.
     - Data corruption
     - Every column flag map of a bank that the sparse pass does not write
       reads as zero after a hand-over. The sparse pass visits every flag
       word with a flag whatever FLAG_LIMIT and the mask say, and the
       flagged-byte count is formed as before.
     - top ``accbankflags``, ``accflaglimit``, ``flagbenefit0`` (now with
       accumulation on), the held-versus-buffer check at every decode start
   * - E2
     - Track 7 loses sync, so every block closes on the first row of the
       block two numbers later. That row closes block 10 (accumulator A, in
       hand-over for about 176 cycles) and opens block 12 while B is held by
       block 11, so block 12 falls back, and so does one block in three.
     - Missed target
     - A block that opens with no free accumulator takes one whose block has
       closed and that no other block waits for, and its rows wait in its own
       stage until that hand-over ends, never holding back the other open
       block. It falls back only if its stage overflows.
     - top ``syncloss8``, ``accnextfirst``, ``accfbovf``, ``make
       test-top-syncloss`` and ``make test-top-syncloss0``
   * - E3
     - The host stalls with six slots held and blocks 20 to 22 are dropped,
       each taking an accumulator that only a hand-over frees. The hand-overs
       take all three banks for blocks that never decode, and the stream
       hangs. A block that falls back on a duplicate row never hands over
       either, so its accumulator is lost until reset.
     - Hang
     - A dropped block takes no accumulator. A block that falls back after
       taking one releases it once its rows have left the stage. Only an
       accumulated block that holds a slot hands over.
     - top ``acchoststall``, ``accdupclean``, ``accfbdup``, unit ``acc``,
       proof ``acc_ctrl`` and the accumulator checker's ownership assertions
   * - E4
     - A flagthroughput block has about 117 rows with flags over all 11
       slices. With 16 map registers the sparse pass reads those rows again
       for each slice, about 1,860 cycles from close to the first column
       job, so close to h = 2 falls by only about 970 cycles against the
       2,000 required.
     - Missed target
     - A mask of the flag words with a flag is kept per row, and the sparse
       pass reads each such word once and builds the maps of both its
       slices. The budget is 1 cycle per flag word read and 16 per slice with
       flags.
     - ``make test-top-flagthroughput`` and ``make test-top-flagthroughput0``
       (accumulation on and off), unit ``csyn`` cycle counts of the sparse
       pass against the budget
   * - E5
     - A re-decode takes context 0 and starts its row table load 10 cycles
       before block N closes clean, so N's load waits about 246 cycles and its
       first column job comes about 510 cycles after close. With blocks ahead
       at their deadlines, or with DECODE.CONTEXTS = 1, the wait is longer.
       A 400-cycle bound cannot hold from the close alone.
     - Missed target
     - The 400-cycle bound counts from the later of the close and the first
       cycle in which a context is free and no other row table load runs,
       with DECODE.CONTEXTS = 2.
     - top ``accrepassclose``, the close to first column job, context wait
       and load wait reported by ``concurrent``, ``concurrent1`` and
       ``deadchain``


Review of the combine RTL
-------------------------

Each row is a fault of the RTL of combining two reads against the interface
specification, given in the same form.

.. list-table::
   :header-rows: 1

   * - Case
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - K1
     - An armed re-read ends failed and waits for its combine decision at the
       head while its descriptor is loaded. CTRL.RETAIN_RELEASE, a pending
       mode change or a block taking the retained slot in those cycles
       dropped the wait, the re-pass started, and the loaded descriptor was
       then handed with the slot in its re-pass, which was never freed.
     - Hang
     - A release no longer drops the wait. The re-read is still decided at
       the head and refused, because the release forgets which blocks are
       re-reads of the copy.
     - unit ``seq`` (``release_at_load``), top ``retainrelease``,
       ``retainrelease0``, proof ``seq_retain``
   * - K2
     - A block that opened in the cycle of the combine decision took the
       last free slot other than the retained one, and the combine still
       ran, leaving no free slot.
     - Missed target
     - The opening block takes its slot first, and the combine needs another
       free slot after it (interface specification, Combining two reads).
     - unit ``seq`` (``combine_open_last``, ``combine_open_spare``), checker
       assertion ``a_combine_spare``, proof ``seq_retain``
   * - K3
     - A block opened in the first cycle after a combine pass ended, with
       every other slot held. STATUS counted the freed retained slot, but
       ingest was not offered it until a cycle later, so the block was
       dropped with a slot free.
     - Missed target
     - The retained slot leaves the combine's hold in the cycle the pass
       ends, so the offer of the next cycle includes it.
     - unit ``seq`` (``combine_end_offer``), mutant row M73
   * - K4
     - CTRL.RETAIN_ARM and CTRL.RETAIN_RELEASE act one cycle after the access
       phase, where the specification said at its end. A release written in
       the cycle of a retaining hand-off freed the block just retained, a
       RETAIN_STATUS read right after the write showed the old state, and the
       outcome of ARM with RELEASE in one write was not specified.
     - Spec ambiguity
     - The specification now gives the cycle in which the commands and
       CTRL.FLUSH act, their outcome against a hand-off, an opening and each
       other, and the lag of RETAIN_STATUS and the counters.
     - top ``retainboth``, ``retainrearm``, ``retainrereads``, and the
       retention reference's RETAIN_STATUS check at the exact lag in every
       top-level test
   * - K5
     - A re-read that closed with HOLD = 0, in a flush or with a mode change
       pending had no staging window, yet the end of its combine pass offered
       ingest the release of its staged rows. Ingest found no staged row of
       the slot and ignored the offer, but the slot's release was not owed.
     - Spurious release
     - The end of a re-pass, and so of a combine pass, releases the slot's
       staged rows only when the block's window opened at its close, as the
       end of a decode already did.
     - unit ``seq`` (``combine_taken_hold0``, ``combine_open_spare_hold0``,
       ``combine_end_offer_hold0``, and ``combine_flushed`` for a re-read
       flushed while it fills). The top-level test ``combinehold0``
       combines with HOLD = 0 but cannot see the offer, which ingest ignores
