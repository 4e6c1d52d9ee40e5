Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. A second review of the plan added
cases R1 to R3. Each row gives the failing case, its severity, the fix taken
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
     - unit ``fmt`` (queue overflow, discard)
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
     - unit ``enc`` (3,072 cycles per block, 650 host wait cycles per block)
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
     - Specified in the interface specification (Rewritten rows): a failed
       block is held while slots allow and its non-exact rows are replaced
       by later exact copies before a second decode.
     - Not built: the rewrite hold is not built yet
