Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and known weaknesses.

Failing tests
-------------

A test named here as ``units/NAME`` or ``top/NAME`` still runs in ``make
test``. Its entry names each check that fails, as the text of the check's
failure line with ``*`` standing for any text. The text is what follows
``FAIL`` in a line of the top-level testbench, the time in an ``ASSERTION``
line of a bound checker, or the cycle in an ``ERROR`` line of a unit test. The
test's failure is reported but does not fail the run only when its log ends
with its own verdict line (``NAME: N passed, M failed``), all M failures are
printed, and each of them matches a named check. Any other failure, a crash, a
time-out, a failure left unprinted past the print limit and a missing log
fail the run. ``make coverage`` judges a failing run in the same way, and
``make test-sim-assert`` a run named ``sim/NAME``.

The top-level tests below fail in ``make test``, or in ``make test-top-long``
for ``syncloss``, or in ``make test-top-syncloss0``. No unit test case and no run of ``make test-sim-assert`` is
listed as failing.

.. list-table::
   :header-rows: 1

   * - Test
     - Failing check
     - Reason
   * - ``top/flagresets``
     - ``resets: * 0 in a syndrome pass, *``
     - The blocks of the stimulus accumulate, so the testbench's syndrome
       pass of a block (from its decode start to its first job) is the short
       hand-over, and none of the three resets lands in one.
       ``+expect=resets`` counts 0 resets in a syndrome pass (1 in a decode,
       1 in a drain). The test keeps its stimulus until a reset point is
       found
   * - ``top/syncloss8``
     - ``sync-loss latency target: *``

       ``block 107: first column request * cycles after the rule's start *``
     - Every block misses the latency target (Missed targets). Apart from
       that, the stream ends with FLUSH, which closes blocks 106 and 107 in
       the same cycle (135,188). Context 1 is free and no row table load runs
       then, so the rule's start is the close, and block 107 is allowed 400
       cycles plus 11 for each of its 8 missing rows, 488 in all. Its context
       requests its first column job 565 cycles after the close, because
       first passes run one at a time in block order and its hand-over
       follows the hand-over, sparse pass and row table load of block 106.
       The rule's start does not count another block's hand-over, and a
       continuous stream never closes two blocks in one cycle
   * - ``top/syncloss``
     - ``sync-loss latency target: *``

       ``block 163: first column request * cycles after the rule's start *``
     - Long. The stream of ``syncloss8`` over 64 blocks, with the same two
       failures. Every block misses the latency target, and block 163,
       closed by FLUSH together with block 162 at cycle 1,081,308, requests
       its first column job 565 cycles after its close (488 allowed)
   * - ``top/syncloss0``
     - ``sync-loss latency target: *``
     - Long, run by ``make test-top-syncloss0`` only. The stream of
       ``syncloss`` with ACCUM.ENABLE 0, where every block misses the latency
       target. The 400-cycle rule is not checked without accumulation

Surviving mutants
-----------------

A mutant row named ``mutant/ID`` still runs in ``make mutants``, where its
survival is reported but does not fail the run. Seven mutant rows survive
without a waiver. Five of them are proved equal to the product, and M127 and
M128, drawn over the formatter's table, are not. The table allows two
waivers, and M17 and M49 hold them.

.. list-table::
   :header-rows: 1

   * - Mutant
     - State
   * - ``mutant/M37``
     - The reset value of the flag beat valid in ``rtl/ing/sam_ing_flag.sv``
       set to 1 survives ``make test-unit-ing``. The extra load of the pair
       word after reset is replaced by the row's first beat, which is even,
       before any table write, so no case at the ingest ports shows it.
       ``make mutant-equiv-M37`` proves it equal to the product under that
       write rule. Without the rule the pair word differs from the second
       cycle after reset, so it is not waived as
       equivalent, and the two waivers the table allows are held by M17 and
       M49.
   * - ``mutant/M56``
     - The upper half of the pair word set to ones on an even beat in
       ``rtl/ing/sam_ing_flag.sv`` survives ``make test-unit-ing``. The next
       odd beat, or the last beat, replaces the upper half before any table
       write. ``make mutant-equiv-M56`` proves it equal to the product under
       the rule that a table write follows an odd beat or the last beat.
   * - ``mutant/M61``
     - The reset value of the retained copy's exact map in
       ``rtl/seq/sam_seq_retain.sv`` set to ones survives
       ``make test-unit-seq``. The map is loaded with every copy, and the
       slots read it only at the end of a combine pass, which needs a copy.
       ``make mutant-equiv-M61`` proves every other output equal and the map
       equal from the first copy on.
   * - ``mutant/M62``
     - The reset value of the retained block number in
       ``rtl/seq/sam_seq_retain.sv`` set to ones survives
       ``make test-unit-seq``. The number is read only while a copy is kept
       or armed. ``make mutant-equiv-M62`` proves every output equal, with
       no constraint on the inputs, and the exact map equal from the first
       copy on, by the miter it shares with M61.
   * - ``mutant/M72``
     - The kept head's live term of the rewrite queue in
       ``rtl/fmt/sam_fmt_rwq.sv`` with its AND made an OR survives
       ``make test-unit-fmt``. The two forms differ only with a live head and
       no live entry, or with a live entry in an empty queue, and the queue
       reaches neither. ``make mutant-equiv-M72`` proves the mutant equal to
       the product at the module's ports with no constraint on the inputs.
   * - ``mutant/M127``
     - The verify table's mark of a queued row in ``rtl/fmt/sam_fmt_table.sv``
       with its condition negated survives ``make test-unit-fmt``. The mutant
       marks every row of a request that is not bad and no bad row, so a
       second bad copy of a row still in the rewrite queue, or a close while
       it waits there, would queue it again. The unit test sends no such
       copy. No top-level test and no proof was run against it
   * - ``mutant/M128``
     - The same mark made with an OR of the bad row and the open window
       survives ``make test-unit-fmt``. The extra marks fall on rows whose
       verify copy was exact, which a close skips because they are verified,
       so it may be equal to the product in every reachable case. This was
       reasoned, not proved

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Reason
   * - Whole CI run within 3 CPU-hours
     - The last whole ``.ci/run`` on a clean clone with an empty HOME passed
       in 7,504 s of CPU and 1,451 s wall on 8 cores, beside unit layouts and
       gate-level runs. ``make test`` took 5,546 s of CPU, ``make mutants``
       1,083 s, ``make formal`` 574 s and ``make test-sim-assert`` 271 s. An
       earlier run passed in 14,263 s of CPU and 2,751 s wall, beside a
       ``make pnr`` and four gate-level runs. ``make test`` took 9,012 s of CPU,
       ``make mutants`` 2,902 s, ``make formal`` 1,543 s and
       ``make test-sim-assert`` 749 s. A run of the RTL before the defined
       store reads, with little else on the machine, passed in 8,658 s of
       CPU and 1,445 s wall. A run before it, beside a whole-design synthesis, a gate-level run and an
       equivalence run (load about 12 to 20), took 16,136 s of CPU and 3,262 s
       wall, with 10,864 s for ``make test``. The CI machine's run before the
       selected mutant builds and the build levels gave 17,274 s, with 9,034 s
       for ``make test`` and 6,172 s for ``make mutants``. ``make mutants``
       alone took 9,262 s of CPU before the selected builds and 3,226 s after
       (verification guide, Selected mutant builds). In a ``make test JOBS=8``
       at a load of about 20, the build of the ``seq`` unit test once stopped
       without a compiler message, and the test passed when run again
     - The accumulators add about 115,000 flops to every top-level
       simulation, and about 45 tests were added with them and since. About
       nine tenths of a top-level run is the evaluation of the design. How
       much CPU time the run takes on the CI machine depends on its load,
       which is not known, so the target is kept listed. The top-level tests
       need shorter streams or a lighter simulation build
   * - First two half-iterations within 10,000 cycles of each block's last
       row, sync-loss stream (four dead tracks)
     - 22,752 cycles mean and 22,941 highest, all 64 blocks past 10,000
       (``make test-top-syncloss``), and 25,282 mean and 25,473 highest with
       ACCUM.ENABLE 0 (``make test-top-syncloss0``). From the close, 6,065
       mean and 11,546 highest, and 8,597 and 14,082 with ACCUM.ENABLE 0.
       ``make test-top-syncloss8`` gives 21,510 mean and 22,939 highest over
       its 8 blocks
     - A block closes only on the first row of the block two numbers later,
       about one block period after its last row (16,687 cycles mean in
       ``syncloss``), because the close waits for a row of track 28, which
       the detector already holds dead. From the close, h = 2 follows in
       6,065 cycles mean
   * - Drain at one beat per cycle
     - 2,422 beats in 2,464 cycles (``make test-unit-out``)
     - The drain reads one 16-byte word per cycle and a row holds 173 user
       bytes in 11 words. Full rate would need a buffer of about 42 beats.
   * - Layout of the syndrome store at 2,222 ps
     - -13.5 ps of setup at WC, with +15.4 ps of hold at WC and +112.4 ps
       and +9.7 ps at BC (``make pnr-unit-csyn``), so ``make pnr`` fails.
       A layout without the repair's 25 ps aim gave -19.9 ps
     - In both layouts the worst path is the feed-through from the input
       ``rflag.wr_busy`` (arrival 700 ps) to the output ``rflag.wr_valid``
       (arrival 1,050 ps, so due at its port 950 ps after the edge). It has
       250.7 ps of logic against the 250 ps between the two arrivals (257 ps
       in the first layout), so it misses by 0.7 ps when both ends are timed
       from one edge, and the moves of the port clocks add about 13 ps. The
       path needs less logic in the store or a new split of the two arrivals

Features not built
------------------

Every unit and feature of the requirements is built and tested at the top
level, and so are the first four items of the later work: per-byte
reliability erasures, combining two reads of one block, two blocks decoded
at once in two decode contexts (DECODE.CONTEXTS, STATUS.CTX_BUSY and
CNT_OVERLAP included), and C2 syndromes accumulated at ingest (ACCUM, its
counters and the ACCUMULATED bit included). Error histograms are not started.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
   * - Staging abort on a flush in write mode
     - A flush in the middle of a write-mode row can raise the staging
       store's abort from a row-stage bit left over from read mode. The abort
       only clears a reservation bit of an entry that no row holds, so no
       output changes. It was found by reading ingest, and no test shows it
   * - Zero check of combined blocks
     - The probe checks at a slot's first decode start that its missing rows
       read zero in the buffer. A combined block whose re-read was decoded
       before the combine is not checked by the probe at the combine's
       decode start. The scoreboard's check that a combine pass writes each
       missing row once as zeros runs there, and the block's content is
       matched to the model
   * - Tests timed against the full syndrome pass
     - ``rewrite``, ``stagedclean``, ``hold0``, ``holdmax``, ``holdslots``,
       ``holdstress``, ``trail``, ``ctxtrail``, ``ctxreuse``, ``ctxredo``,
       ``ctxflags``, ``ctxyield``, ``ctxyieldcombine``, ``yieldrewrite``,
       ``yieldcombine``, ``longdec`` and ``resets`` aim rewritten rows,
       yields, resets, long decodes or two decodes at once at moments taken
       from a block's full syndrome pass. With accumulation on, their decodes
       start earlier and the aimed cases no longer occur, so they run with
       ACCUM.ENABLE 0 (``+accum=0``), and ``resets`` resets once more, at
       block 7. Their cases are not aimed at accumulated blocks
   * - ACCUMULATED at the top level
     - The model predicts only the fallbacks that follow from the stream
       (ACCUM.ENABLE 0 at the open, a duplicate row, a drop record). A block
       that falls back because no accumulator was free or its stage filled is
       accepted as a timing fallback, so a design that sometimes fails to
       accumulate a block it could have taken is caught only where a test
       requires no timing fallback (the line-rate and sync-loss streams)
   * - Column flag maps seen at the top level
     - The probe compares the flag maps of the first column pass's jobs with
       the received flags. A column without a job in that pass, and the flag
       macro of the bank itself, are not read, so a wrong map of a column that
       no job reads is not seen at the top level
   * - Accumulator stage overflow at the port's peak rate
     - The two stages share one adder, which adds one beat per cycle, the
       port's peak. A stage that holds rows from a wait takes turns with the
       other stage, so while rows arrive at the peak for the other block,
       that block's stage is served at half rate and can fill. The block then
       falls back with an overflow. The reference of ``make test-unit-acc``
       does not model the adder's timing and accepts such an overflow, and
       counts it (0 in the random case with seed 1). The line rate is far
       below the peak, so this needs a burst of more than eight rows at one
       beat per cycle right after a wait.
   * - Accumulator row-add proof bound
     - ``acc_ctrl`` is bounded at 15 cycles, which reaches the adds of the
       first eight slices of a row but not a second row through the adder.
       Depth 24 did not finish within the time of a proof. The same property
       runs at full size in simulation as ``a_add_once_after_accept`` in
       ``sam_csyn_acc_checker``, bound in ``make test-unit-acc``.
   * - Sequencer step bound with two contexts
     - ``sam_seq_dec_checker`` allows 32,768 cycles per step, twice the bound
       of one context, because a step can wait behind a whole pass of the
       other context in the shared engines. A context stalled for up to that
       long is not flagged.
   * - Pass end and priority checks
     - ``a_pass_end`` judges a pass end by h rising, so the end of a vote,
       force or stall step, which leaves h alone, is covered only by the
       strict boundary properties of each context. The testbench checks
       ``ctx.prio`` only in cycles where both blocks are in the middle of a
       pass, and ``seq_arb`` proves that contention goes to ``ctx.prio``
       without proving how ``ctx.prio`` is formed.
   * - Ownership and entry proofs
     - ``seq_owner`` is bounded at 20 cycles, and its contexts take any
       offered block into either free context. Block order of the offer is
       proved by induction in ``seq_retain``, whose decoder model holds one
       block at a time, so that proof never has two slots decoding at once.
       ``seq_entry`` proves the binding rule (DECODE.CONTEXTS, context 0
       first) by induction on the whole ``sam_seq``, but with the slot module
       cut out, so no proof runs the real offer and the real contexts
       together. No proof states that a started first pass is offered without
       delay. The offer is held back for a cycle at each drop record at the
       decoder pointer, and this is checked in simulation only.
   * - Undriven signals in the proof harnesses
     - The front end reads an undriven variable (an interface signal that
       a harness leaves alone, for example) as an unknown constant, and
       ``prep`` folds it before ``setundef`` can make it free. Such a signal
       is then a constant in the proof, not a free input. ``seq_entry``
       drives every input of the sequencer from a harness input for this
       reason, and the harnesses of ``seq_slots``, ``seq_owner``,
       ``seq_retain`` and ``seq_progress`` were read and drive every input
       of their units. The other harnesses were not checked for it.
   * - Two decode ends in one cycle not seen at the top level
     - The probe sees a context end when its record has been written, and
       two ends in one cycle write their records one after the other, so it
       counts ends of both contexts within two cycles. None were seen in
       ``ctxends``, ``concurrent8`` and ``concurrent``, and the context cover
       module's ``ends_together`` bin stays at 0 in ``ctxends`` and
       ``concurrent8``
   * - Early ends given to a decode by rule
     - PREEMPT and DEADLINE carry no context. The probe gives each to a
       decode that ended in the last two cycles, else to the oldest block
       still decoding. A deadline of the younger block that lands while the
       older one decodes on would be given to the older one, and would show
       as a wrong staging window in the scoreboard rather than by name
   * - Combine source-map budget after a running pass
     - The retention reference starts the 256-cycle budget of the source map
       at the end of a pass that was running at the combine decision,
       because only one pass runs at a time. The wait of a combine pass for a
       free bank after that pass is not bounded by the testbench
   * - A first decode's row pass begun inside the other context's row pass
     - No top-level stream reached a first decode below h = 2 that starts a
       row pass while the other context still offers row jobs or awaits
       their results. In every stream tried (the streams of ``ctxyounger``
       and ``concurrent8`` and four-dead-track streams at 2 to 3.4 times line
       rate) the other context was in a column pass at that moment, or had
       all jobs of a short row pass answered, because the first decode wins
       the column requests and so holds up the other context's column pass
       until its own ends. The contests that ``ctxrowfirst`` needs come from
       the other order, the other context starting a row pass while the
       first decode's runs. The start order of the review case is driven by
       ``make test-unit-seq`` (``row_jobs_interleave``), where the row unit
       stops taking jobs until both passes wait
   * - Context rules judged from STATUS reads
     - The watch of ``+ctx_watch`` reads STATUS about every nine cycles, so
       a block that enters context 1 within a few cycles of both contexts
       becoming free with DECODE.CONTEXTS at 1 is not seen by it, and the
       same holds for both contexts busy for a few cycles. The probe's
       context tag showed neither in ``ctxcount``. CTX_BUSY rises with the
       take, up to 36 cycles before the probe sees ``ctx.active`` rise
       (``make test-top-ctxdead4``), so the watch accepts a lead of up to 256
       cycles.
   * - Re-decode beside two busy contexts depends on a free bank
     - A re-pass or combine pass needs a free bank of the syndrome store. With
       two blocks decoding and a third holding the last bank after its
       syndrome pass, the re-pass waits until a decode ends, so the re-decode
       becomes ready only after one context has become free. ``ctxstaged`` and
       ``ctxcombinebusy`` therefore keep a third block out of the store.
       ``make test-top-ctxrepassorder`` holds all three banks, and there the
       re-decode entered ahead of the next first decode, in the cycle in
       which a context became free (cycle 46,076, 443 cycles after its
       re-pass ended).
   * - Decode time with two decode contexts
     - The current RTL takes a few more cycles for the same work than the
       one-context design, though every target is still met. The time from
       block close to the end of half-iteration 2 rose from 8,576 to 8,593
       cycles highest (8,433 to 8,450 mean) in ``make test-top-throughput`` and
       from 8,573 to 8,589 (8,562 to 8,578 mean) in ``make test-top-linerate``,
       and the decoder cycles per block rose by one. Each context's pass
       boundary sees the bank's update status through a register, which keeps
       the bank select off the boundary's enables. A copy of the current RTL
       without that register gives 8,592 cycles to h = 2 and 9,701 decoder
       cycles in ``throughput``, so the register costs one cycle there. The
       other 16 cycles came with the change to two contexts, in the RTL or in
       the probe, which now reads the h of each context. Since the decode
       length stayed the same, they lie in where h = 2 is seen inside the
       decode, and the change that moved it was not isolated. The register
       costs more on a long decode, which crosses 302 pass boundaries. Without
       it a long-decode block takes 23,409 to 23,428 cycles in
       ``make test-top-concurrent1``, the blocks behind it reach h = 2 at most
       12,045 cycles after their last rows and wait at most 3,168 cycles for
       the context, and the long-decode blocks of ``make test-top-deadchain``
       end by DEADLINE 29,023 to 29,075 cycles after their syndrome passes.
       With it these are 23,437 to 23,475, 12,088, 3,215 and 29,036 to 29,091
       cycles.
   * - Wrong bytes reported clean at eps = 32
     - With four dead tracks the column code has no check left, so a live row
       with two flipped bits that the row code miscorrects past the filter is
       reported clean with wrong bytes. On the throughput channel (four dead
       tracks and one flipped bit per eight live rows) the reference model
       shows this for about 6% of blocks and ``make test-top-throughput``
       saw 7 of 64. This is a limit of the code, stated in the algorithm
       specification, and the RTL matches the model block for block.
   * - Encoder column-state area
     - The encoder reads and writes one slice of column state (4,096 bits) in
       every cycle, and the narrowest macro is 256 bits wide, so its two banks
       take 32 macros of 64 x 256 (524,288 bits) for 44,800 bits of state,
       with 6 of 64 words used. The macros are 48,557 um2 of the encoder's
       54,712 um2 after synthesis.
   * - Dead write track
     - Every row of a dead track fails verification, so every block reaches
       RETRY and is flagged for full rewrite, and a full rewrite fails the
       same way. Nothing in the write path writes around a dead track.
       ``make test-top-wdead`` flags 3 of 3 blocks, and the long
       ``wratedead`` reports 988 MB/s with 3 rewrites per block while no
       block is ever done.
   * - Purged rewrite entries hold their queue places
     - A purge marks the entries of the ended block dead, and the head skips
       one dead entry per cycle, or all of them when none is live. Dead
       entries behind live ones hold their
       places until the head reaches them, so a row of another block can find
       the queue full and flag its block OVERFLOW with fewer than 64 live
       entries. The rule is stated in the interface specification (Rewrite
       queue).
   * - Actions aimed at a block's last beat and at row corrections
     - The edge tests hold the last beat of row 255 on ``wr`` for one to
       three cycles before it is taken, so a last beat taken with no stall
       and followed at once by a flush, a reset or a MODE write is not
       tested, nor an action before the beat. The flushes of ``corrflush``
       are started after eight cycles in a row with an offered row
       correction and land two cycles later, which a stream with gaps in its
       corrections could miss (the test then fails on the aim). Aimed resets
       and flushes change ``rst_n`` and the APB pins at a falling edge, which
       the RTL sees exactly as a change at the rising edge before, and no
       gate-level run uses them. Both aimed resets found the correction taken
       at the reset edge, and both aimed flushes found it waiting
   * - Verify row of a row not yet sent
     - The verify checker takes a row of a held block without checking that
       the row has been sent. An exact copy of a row of the block being
       written, arriving before the row itself is sent, would mark it
       verified. A real verify head cannot return a row before it is written.
   * - Re-pass preconditions not checked
     - The syndrome store copies and reads the slot as it finds it. It does
       not check that every correction of the first decode has been written
       to the buffer, or that the block's staging window stays closed during
       the copy. Both are the sequencer's to ensure (interface specification,
       Rewritten rows). Only the top level checks the first. There
       ``sam_corr_slot_checker`` fails any syndrome pass or combine access to
       a slot that still has a pending correction.
   * - Expected slot of a correction by column and row
     - ``sam_corr_slot_checker`` looks up the slot a correction should carry
       in a table per context and column or row, written when the job is
       issued. This holds because a context issues a column or row again only
       in a later pass, after every correction of its last job has been
       taken. A correction that carries the wrong context is looked up in the
       other context's table and is caught only if that table holds another
       slot for its column or row. From the buffer's intake on, the checker
       carries the slot itself, so a slot changed inside the buffer is
       caught.
   * - Slot gating in the proofs
     - The ``seq_slots`` and ``seq_retain`` harnesses take the buffer's
       per-slot idle bits as free inputs, so their properties hold whatever
       the buffer reports. No proof states that a hand-off or a re-pass waits
       for its slot. That rule is checked in simulation, by the sequencer unit
       test and by ``sam_corr_slot_checker`` in every top-level test. The
       ``seq_progress`` harness no longer models a buffer wait, because the
       decode end no longer has one.
   * - Yield outside the proofs
     - The proofs of the sequencer's slots and of retention model a pass unit
       that runs one pass at a time, so no proof covers a first pass taken
       while a re-pass runs. The yield is checked by the unit testbenches of
       the syndrome store and the sequencer, the pass checker's assertions and
       the top-level tests ``yieldrewrite`` and ``yieldcombine``.
   * - Bank-done bit read by index
     - ``rtl/seq/sam_seq_pass.sv`` reads the bank-done bit of its bank by
       index, through a copy padded to four entries in which bank number 3,
       which never occurs, reads bank 2. The read therefore has a value at
       every index, and synthesis no longer warns about it. The read stays
       by index, because a select by compare made the induction of the
       ``seq_progress`` proof fail, whose harness reads the same bit by
       index. That proof passed with the padded copy. The sequencer's
       deadline check reads ``bank_expired`` by compare, which the routed
       sequencer's equivalence needed.
   * - First pass with every bank held
     - A first pass yields only with a free bank. When a held block's re-pass
       takes the last free bank while one block decodes and the next waits
       with its bank, the block after them waits for the decode to end, not
       for one slice, as the interface specification (Syndrome pass order)
       allows.
   * - Staging prediction by observed times
     - The top-level scoreboard closes a block's staging window at the
       decode end and free-slot changes seen inside ``sam_top``, so a late
       row within a few cycles of the close can be judged either way. The
       tests keep their rows clear of it. The store's 64 rows are counted
       over blocks already scored, and no top-level test fills the store.
   * - Syndrome invariant moments
     - The held syndromes are copied at the first job of each pass and at
       the decode end, so a pass without jobs has no check of its own (the
       next copy covers it). Corrections of the pass after a copy are told
       from late ones of the pass before by kind (row or column), which
       assumes a buffer correction never trails by a whole pass of its
       kind. For a re-decoded block only the re-decode's syndrome pass words
       are checked. A copy is compared once every slot is idle, so
       corrections that trail into the next block's decode delay the
       comparison. They never enter it, because an open copy takes only
       corrections of its own slot.
   * - Cover points
     - Every cover point of the test plan is a covergroup bin. Five bins of
       the decode contexts (``cg_ctx``) are reachable but waived: the row job
       won by context 1 by the older block, which no top-level test reached,
       and, because no short test aligns the two contexts to one cycle, the
       two of the solver hand-off by context (the kes unit test drives
       both), two decode ends in one cycle and two records waiting. So
       context 1 winning the row job input by the older block rests on the
       arbiter proof (``seq_arb``, contention goes to ``ctx.prio`` whatever
       its value) and the priority checks of ``make test-unit-seq``, and the
       priority at the solver hand-off and the serialized record writes are
       shown by unit tests only (``make test-unit-kes``, ``make
       test-unit-seq`` ``two_decode_ends_one_cycle``). The refusals with
       an unarmed copy kept and for a lost re-read mark
       rest on retainswap and retainswaparm, the slot-taken release and the
       refusal with no other slot free on retaintake, the ranks 1 and 3 of
       read 1 on combinerank, and the staged rows on stagedcombine. The
       rewrite queue was full and
       overflowing only in ``wovf``, and FULL_REWRITE and HOST_ERR were
       cleared only in ``wirq``, so each of these bins rests on one test.
       The queue's full bin is taken from the formatter's flag, which counts
       places, so it does not show 64 live entries. Row pass starts are not
       checked in a clean block, which has no row job.
   * - Staging store size
     - The 64 rows of 11 words sit in four 256 x 128 macros, one 16-word
       block per row, so 5 of every 16 words are unused. The fixed macro
       shapes offer no closer fit.
   * - Staging flag macro
     - The staged rows' flags take 384 words of one 2,048 x 39 macro, the
       same shape as a slot's row flag table (1,536 words used). A smaller
       shape would need a macro of its own.
   * - Late alloc in the combine decision
     - The release of the retained copy depends on the cycle's alloc (a block
       that takes the retained slot), and the combine decision, the next
       free-slot picks and the load enable of the source map's 550 flops
       depend on that release. The RETAINED bit written into the drain queue
       RAM also depends on it. The whole-design synthesis meets the clock
       with these paths, which have not been registered.
   * - Free-slot offer one cycle after a release
     - The offer to ingest is picked from the retained slot of the cycle
       before, so a block that opens in the cycle right after a release can
       take a higher-numbered free slot instead of the slot just released.
       Only the slot number differs. Masking the pick with the release would
       put the late alloc on the pick path, so the sequencer's unit
       testbench does not judge the lowest-slot rule in that cycle.
   * - Retained slot in the cycle of the combine decision
     - The retained slot belongs to the combine from the edge after the
       decision, so in the decision cycle itself STATUS, preemption and the
       hold's two-free-slot rule still count it as free. A combine leaves
       the retained slot and a spare slot counted, so preemption cannot
       start on it, and a held window that should close for want of free
       slots closes one cycle later. No test shows an effect.
   * - Combine write beside the buffer grants
     - Every buffer request of the combine pass's read phase, taken or not,
       waits for room in the take queue, and the combine write's valid
       depends on that request. The path from the pass's registers through
       the queue-room compare into each bank's correction grant and the
       drain's ready is the longest of the syndrome unit's paths into the
       buffer. The whole-design synthesis (``make synth``) meets the clock
       with it, and an earlier run missed by 9.2 ps on the shorter path
       without the combine. Gating only the taken reads would let the clash
       be formed from registers.
   * - Flag map look-up bits after reset
     - The two bits that the syndrome unit's flag map looks up a row ahead
       (missing and taken) are loaded at a pass start and have no reset, so
       the row flag table's read slot is unknown from reset to the first pass.
       No flag read is requested then, and the gate-level run from unknown
       registers (``make gl-xreset``) shows no unknown control output.
   * - Gaps of the combine and flag checks
     - The coverage report adds the two solvers' hits of ``cg_flags``, so a
       bin hit by one solver only counts. A correction of row 255 in a column
       that took it as a flagged erasure counts in the ``cg_block`` bin of
       the extension row in error, because that bin tests E and not the
       column's E_c. A release of staged rows
       offered for a slot with none staged is ignored by ingest, so no
       top-level test can see it. Only the sequencer's unit test checks that
       releases go to blocks that had a staging window.
   * - Limits of the slot-rule and combine-budget checks
     - A combine replaces the re-read's own re-pass, so no plain re-pass of
       that slot runs in the same test. The combine budget is therefore
       checked on the reads alone, against the reads of the slot's first
       pass, and the cycles before the first read are only reported. A
       combine with no staged row spends 68 to 69 cycles there, and one with
       eight staged rows 123 (``make test-top-stagedcombine``), against 437
       to 448 cycles for a plain re-pass that copies 39 or 40 staged rows
       (``make test-top-retainhold``, ``make test-top-holdslots``). An
       opening within four cycles of a descriptor's last beat or of a decode
       start, or within eight cycles of the combine taking or freeing the
       retained slot, is not checked against the preemption rule. A predicted
       preemption may end without PREEMPT when the decode ended by itself at
       the next pass boundary or ran post-processing.
   * - Window-close area and rewrite gaps
     - The rows chosen by a verify window close wait in six 256-bit pending
       maps in flops, about 6,700 cells or 13% of the formatter. While they
       are pushed, a rewrite at a row boundary can wait for the retry-count
       read for up to about 16 cycles, so ``wr`` can idle there.
   * - WR_BLOCK set to the number of a held block
     - The specification leaves this to software (Write channel). If it is
       done anyway, a verify row of that number goes to the lowest slot that
       holds it.
   * - FLAG_LIMIT at a decode start
     - The scoreboard decodes a block with the FLAG_LIMIT written last before
       the probe saw its decode start, so a write within a cycle or two of a
       decode start can be judged either way. The tests write FLAG_LIMIT
       well away from decode starts.
   * - Columns with zero syndromes at a solver
     - Checked in the tests with flags and only for the first column pass,
       from the column jobs the probe sees.
   * - Timing margin of the whole design
     - The last ``make synth`` run, on the current RTL, meets the clock
       before buffering with +7.7 ps and no failing endpoint, and the
       synthesis tool's estimate of the layout meets it with 15 ps to spare.
       Runs differ by more than that margin. The run on the RTL before the
       defined store reads and the scanner's late select met it with +84.6
       ps, another before it missed by 39.3 ps on 4 endpoints, and one path moved by about 200 ps between two runs whose
       RTL differed only in the solvers' front stage, because any change of
       the RTL draws the netlist anew. The slack of one run is therefore not
       a bound (tools document, Synthesis).
   * - Port names of the constraints
     - The port arrivals of ``syn/constraints.sdc`` are found by port name,
       and ``port_alias`` gives the signal's name to every port whose name
       differs at the two ends of its interface or stands for two
       interfaces. No check in CI ties that table to the top level, so a port
       renamed or added later takes the default arrival, or the arrival of
       another signal, until the table is changed by hand. The table was
       checked once against the ports of every unit's synthesized netlist,
       by a script outside the project. Every signal between two units takes
       one arrival at all of its ends. The exception is the mode select
       (``cfg.mode_write``, 600 ps), which steers the multiplexers in front
       of the buffer and descriptor ports, and whose delays there add up to
       more than the budget.
   * - Port clocks from the clock trees
     - Each unit's ports take their clock from the unit's own routed tree at
       each corner, from a register or macro at the other end of each port
       (design description, Timing constraints). No port is timed against a
       clock that its registers do not have. A port keeps one reference,
       though, so where the clocks behind it spread its check is pessimistic
       by up to the widest move of its other delay, and an output fed by
       several inputs takes the worst of their bounds. The signoff timing of
       the layouts in Layout and equivalence reported the clock of the median
       register and the widest move of any port:

       ======  ================  ================  ============
       Unit    Median clock, WC  Median clock, BC  Widest move
       ======  ================  ================  ============
       ing     299.2 ps          185.8 ps          28.1 ps
       dtd     80.1 ps           47.9 ps           7.4 ps
       buf     420.1 ps          256.2 ps          30.8 ps
       csyn    518.2 ps          323.6 ps          18.1 ps
       kes     169.0 ps          99.7 ps           11.1 ps
       chf     127.1 ps          79.7 ps           11.0 ps
       row     178.3 ps          105.4 ps          10.9 ps
       seq     310.7 ps          183.3 ps          212.4 ps
       out     186.5 ps          103.2 ps          118.8 ps
       csr     131.3 ps          76.0 ps           9.8 ps
       enc     274.6 ps          167.3 ps          37.5 ps
       fmt     192.1 ps          118.0 ps          13.5 ps
       ======  ================  ================  ============

       The moves are taken from the late arrival of one clock to the early
       arrival of the other, which is strict only where the timer gives the
       path no credit for a common part of the two clock paths. Where a port's
       reference is the register at its other end, the timer credits the
       whole of that clock's late and early difference, so the check is
       lenient by that difference. A check outside the project timed every
       port path of the layouts in Layout and equivalence (the store's first
       layout rather than its second) against its own register's clock, and
       found
       the signoff timing 6 to 9 ps more lenient on a few output paths of
       ``dtd``, ``csr`` and ``enc`` (own-clock slacks of +703.1, +243.0 and
       +90.7 ps) and no unit whose signoff passed with a negative own-clock
       slack. Taking the moves edge for edge closes that gap but adds the
       same difference everywhere. Tried on one round of layouts, it left
       ingest 64.3 ps short of setup at WC, on a feed-through padded for hold,
       so the moves stay as they are.

       The repair after global routing sees the moves of the clock tree step,
       not those of the routed tree, and the flow's clock tree report is
       written before the hook and times the ports against the ideal clock.
       Only the signoff timing moves the ports on the routed tree.

       At the top level every unit's tree would have to reach one latency,
       which no layout of this project has done or checks.
   * - Top-level multiplexers outside every layout
     - The layout runs unit by unit, so the mode multiplexers in front of
       the buffer and descriptor ports (``sam_bufport_mux`` and
       ``sam_desc_mux``) and the wires between units are in no layout.
       Their delay must fit the 100 ps that every interface keeps between
       the driver's output and the receiver's input, which no run checks.
   * - Detector figure under flagged bursts
     - The lowest exact count of a filled window is taken at row reports
       only. A window that fills on a missing row at block close is not
       counted.
   * - Dead-track detector and flagged bytes
     - The detector counts rows that arrive exact, and a row with a flagged
       wrong byte is not exact, so flags do not keep a track live. A track
       whose every row carries a flagged burst is declared dead after one
       window of 32 of its rows and its 8 rows of each block join E, which
       can push a column over FLAG_LIMIT (then its flags are dropped) or a
       block to eps = 32. The benefit streams therefore spread their bursts
       over whole rows of many tracks: in ``make test-top-flagbenefit`` and
       ``make test-top-flagbenefit0`` no track was declared dead and the
       lowest exact count of a filled window of a live track was 28 of 32
       rows, and in ``make test-top-flagthroughput`` 22 of 32, the model
       matching the design in every block.
   * - Row job ready follows the job's context
     - ``rowjob.ready`` holds a job of the context whose table is loading or
       has a column update in flight, so it depends on ``rowjob.ctx`` in the
       same cycle. A sequencer that chose the context of its row job from
       ``rowjob.ready`` would close a combinational loop. The row unit
       checker asserts that no job of the loading context is offered at all.
   * - Solver priority only between results ready together
     - A presented solver result stays selected until it is taken, so
       ``ctx.prio`` orders two results only when both become ready in the
       same cycle. A result of
       the priority context that is ready one cycle after a result of the
       other context waits for that hand-off. ``make test-unit-kes`` makes
       the priority decide 16 times by finishing two columns together.

Checks outside CI or incomplete
-------------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - Deadline stream
     - ``make test-top-deadchain`` runs the stream that the deadline rule was
       set for, outside CI because it is long, and passes. No block that the
       channel model builds decodes past DEADLINE = 29,000 alone (see the
       verification guide, Long-decode blocks). With one context the
       long-decode blocks reached DEADLINE only by waiting behind the long
       block before them. With two they wait for no context and reach it
       because they share the engines with the blocks beside them. The
       review's rule that deadline-bound blocks end by DEADLINE is therefore
       checked by the probe times of every block (DEADLINE set only once a
       block's count has reached it, and no block running more than a column
       pass past it), not by naming the long blocks.
       ``make test-top-deadwait`` lets a block's deadline pass before its
       decode starts only by writing DEADLINE down to 2,000 while the block
       waits, because with one context the block in the decoder reaches an
       unchanged DEADLINE first.
   * - Runs on the third bank and the yield
     - ``make test-unit-csyn``, ``make test-unit-seq``, ``make lint``,
       ``make elab``, the proofs ``csyn_upd``, ``seq_slots``,
       ``seq_progress``, ``seq_retain`` and ``port_owner``, and
       ``make synth-unit-csyn`` and ``make synth-unit-seq`` passed. The 132
       short top-level tests and both runs of ``retainsame16`` ran once from
       the built testbench before the banks were selected by compare, and
       all passed but ``irqstorm``. On the final RTL 49 of them ran again
       with the same outcome: those that hold, re-pass, combine or retain,
       and ``dead4``, ``linerate8``, ``preempt``, ``preempt0``, ``rewrite``,
       ``rowfix`` and ``irqstorm``. The layouts of ``seq`` and ``csyn``, the
       whole-design synthesis, the gate-level runs, the long tests and the
       whole CI run were made later on the current RTL (Layout and
       equivalence, Gate level, and the verification guide, Continuous
       integration).
   * - Hand-over and sparse pass
     - ``make test-unit-csyn`` passes with the accumulator stand-in and with
       the accumulators, and the four rows of the pass whose lines moved
       (M21, M60, M81 and M82) are killed, as are M135 to M137, drawn over
       the pipelined scanners of the sparse pass. No proof covers the
       hand-over or the sparse pass. The top-level accumulation tests run
       both
   * - Mutants
     - ``make mutants`` runs in CI over the twelve units and their 131 rows.
       M129 to M137 were drawn over the lines changed for the row cut by a
       flush, the early closing slots and the pipelined scanners of the
       sparse pass, and their run killed all nine.
       M74 to M91 were drawn over the lines changed for per-slot corrections,
       the deadline rule and the third bank, and their run killed 17 of 18.
       M40 left the table because its line is gone. M76, the default of the
       decoder's bank select, survived and left the table once the select
       became an AND-OR over the one-hot bank with no default
       (``scripts/mutants.py prune``).
       M37 to M54 were drawn over the lines changed for byte flags, the
       registered APB read and the queue timing, and their run killed 16 of
       18 (``scripts/mutants.py run``). M17 (buffer drain word default) survives and
       is waived, because no legal request reaches the default:
       ``make mutant-equiv-M17`` proves the mutant equal to the product for
       requests that keep the buffer's port rules. M10 and M36 left the table
       because their lines are gone, so the registers and the formatter have
       two rows each. M49 (flush term of the drop record's open flag) survives
       and is waived, because ``make mutant-equiv-M49`` proves it equal to the
       product at the module's ports with no constraint on the inputs.
       M37 survives without a waiver and is listed under Failing tests.
       M55 to M72 were drawn over the lines changed for combining two reads,
       the row flag store, the buffer arbitration and the rewrite queue, and
       their run killed 13 of 18. M55 was killed afterwards by a new check of
       the open jump in ``make test-unit-ing``. M56, M61, M62 and M72 are
       proved equivalent and listed under Failing tests, because the table
       has no waiver left.
   * - Mutant run time
     - ``make mutants JOBS=8`` alone, with one selected build per test, took
       925 s and 3,226 s of CPU time for the 131 rows with an empty cache,
       with every verdict as when each row was built on its own. M50 and
       M129 were then taken into the selected builds, which is estimated to
       bring it to about 2,800 s. That figure and a run beside the proofs
       and the assertion run were not measured. The baseline of each test
       runs on its selected build with no row named, not on the product,
       and the equality of the two rests on the rule that replaces one
       balanced expression and on that one comparison of verdicts. The
       memory of the proofs and the assertion run beside the builds was not
       measured.
   * - Coverage run time
     - ``make coverage`` now merges the data that ``make test`` leaves on the
       same builds, in 10 s in the last CI run. The test runs on the coverage
       build take about 2.4 times the CPU time of a build without coverage
       (verification guide, Continuous integration).
   * - Formal
     - ``make formal`` runs 15 proofs and the M17 and M49 equivalences in
       CI, and all of them passed in the last CI run (Missed targets, Whole
       CI run within 3 CPU-hours). ``seq_entry`` takes about 46 s of CPU time
       for its two tasks (verification guide, Decode contexts). The solver
       handshake, the solvers' front stage (``kes_front``), the port owners,
       the rewrite queue, the drain's descriptor queue, the engine
       arbitration (``seq_arb``), the entry rule (``seq_entry``), decoder
       progress and the retained slot's ownership (``seq_retain``) are
       proved by induction. The accumulator's term products (``acc_term``)
       are checked for every input at step 2 of a 3-step run from any state,
       because the pipeline has no feedback. The others are bounded, because
       induction and PDR did not close: the buffer correction engine (12
       cycles), the accumulator control (``acc_ctrl``, 15 cycles), the
       sequencer's bank and slot ownership (``seq_owner``, 20 cycles), the
       sequencer's order queue (``seq_slots``, 20 cycles, every held slot
       owned by exactly one queued block, pointers in order, at most 16
       entries, no slot offered without room, every dropped block counted
       once; the queue fills at step 17, so a long run of the spill record
       is not reached) and the syndrome update path (9 cycles).
   * - Progress proof at small sizes
     - ``seq_progress`` proves that every block ends within 126 cycles of its
       take only at CAP = 3, 2 settle cycles, partners that answer within 2
       cycles, and nonzero syndromes and erasures in two columns and two rows
       with no masked track. A pass over many columns or rows, the four-track
       and undecoded cases and the real partner latencies are covered only by
       the concurrent assertion in the sequencer's bound checker, whose step
       bound of 16,384 cycles is a margin over the budgets of the design
       description, not a proved figure.
   * - Formal run time
     - A ``make formal`` of eight proofs and the M17 equivalence passed in
       5 min 9 s with ``JOBS=4`` on a machine shared with other runs (load
       about 11 on 8 cores), down from 17 min 30 s. In CPU seconds as
       SymbiYosys reports them, before and after: ``buf_corr`` 396 and 46
       and ``seq_slots`` 635 and 74, both moved from yices to bitwuzla at
       unchanged depth and strength. ``fmt_rwq`` 37 bounded and 74 by
       induction, ``out_queue`` 12 bounded and 32 by induction. The new
       ``seq_progress`` takes 215 for its induction and 103 for its cover
       task, which run side by side, and sets the time of the whole run. The
       others are unchanged at 13 to 36 each. With the per-slot pending
       counts, ``buf_corr`` alone took 161 CPU seconds (6 min 55 s of wall
       time at a load of about 25), and ``seq_progress`` 195, ``seq_slots``
       77, ``seq_retain`` 44 and ``kes_handshake`` 28, each run by itself
       through its ``build/formal/NAME.result`` target.
   * - Formal proofs of the write path
     - ``port_owner`` and ``fmt_rwq`` are proved by induction. ``fmt_rwq``
       closed at depth 3 once it ran on bitwuzla (it did not close in 6
       minutes on yices), so the full queue, the refused push at ``full`` and
       the pointer wrap are proved at 64 entries. The queue's fairness
       (that a pending entry reaches the head within a bound) is shown only
       in the safety form that it stays live between head and tail. The
       window close has no proof. That the rows of a close stay queued until
       their entries are pushed, and that a descriptor never leaves before
       its close rows are counted, are assertions of the formatter's bound
       checker, run in the unit and top-level tests.
   * - Layout and equivalence
     - ``make pnr`` lays out each of the twelve units from one config and SDC,
       outside CI. It proves each routed netlist equal to its RTL under the
       strict setting, in which the netlist must agree whatever value an
       unknown of the RTL holds, and runs ``make gl-test`` and
       ``make gl-xreset`` on the whole-design netlist (Gate level). The
       layouts below were made one unit at a time with
       ``make pnr-unit-NAME`` (``JOBS`` of 3 or 4, two or three units side by
       side) on the current RTL and settings, and ``make pnr`` was not run as
       a whole. Every unit routed
       with no DRC error and no unrouted net, and every routed netlist was
       proved equivalent with exit 0. Eleven units met setup and hold at the
       slow (WC) and fast (BC) corners. Ingest met them once its clock tree
       bounded its skew (tools document, Clock tree and hold settings). The
       syndrome store missed setup at WC in two layouts, by 19.9 ps and then
       by 13.5 ps with its repair aiming 25 ps past the clock, so
       ``make pnr`` fails (Missed targets). The table gives that second
       layout.

       ======  ===========  ===========  ===========  ===========  =========  =====  ===========
       Unit    Setup, WC    Hold, WC     Setup, BC    Hold, BC     Cells      DRC    Proof
       ======  ===========  ===========  ===========  ===========  =========  =====  ===========
       ing     +18.5 ps     +22.6 ps     +96.3 ps     +9.2 ps      40,399     0      5 s
       dtd     +411.3 ps    +54.0 ps     +710.3 ps    +13.6 ps     7,132      0      1 s
       buf     +62.3 ps     +56.7 ps     +141.3 ps    +12.0 ps     168,630    0      17 s
       csyn    -13.5 ps     +15.4 ps     +112.4 ps    +9.7 ps      696,574    0      267 s
       kes     +55.9 ps     +28.6 ps     +253.8 ps    +14.0 ps     55,194     0      9 s
       chf     +361.2 ps    +23.0 ps     +410.2 ps    +12.7 ps     42,682     0      12 s
       row     +70.7 ps     +18.1 ps     +140.2 ps    +8.8 ps      59,219     0      10 s
       seq     +60.6 ps     +13.9 ps     +192.3 ps    +10.2 ps     117,047    0      22 s
       out     +81.3 ps     +22.4 ps     +138.1 ps    +4.4 ps      13,360     0      2 s
       csr     +252.2 ps    +21.1 ps     +336.7 ps    +10.4 ps     16,607     0      2 s
       enc     +96.7 ps     +31.7 ps     +269.2 ps    +9.1 ps      73,736     0      7 s
       fmt     +122.0 ps    +25.4 ps     +221.2 ps    +8.0 ps      56,705     0      17 s
       ======  ===========  ===========  ===========  ===========  =========  =====  ===========

       The row unit, the syndrome store and the sequencer read a store or a
       bit by an index that can pass its end, and each such read has a value
       at every index, so these units are proved under the strict setting as
       well (tools document, Layout and equivalence).
   * - Gate level
     - ``make gl-xreset``, ``make gl-test``, ``make gl-test-write``,
       ``make gl-test-mode``, ``make gl-test-combine`` and
       ``make gl-test-contexts`` run the whole-design netlist from unknown
       registers, outside CI, and ``make pnr`` runs the first two. The
       netlist of the current RTL and constraints (``make synth``, 1,071,558
       cells, +7.7 ps) has the cell count, area and slacks of the netlist
       before the port clock change. On it ``make gl-xreset`` and
       ``make gl-test`` passed again with no unknown control output, no
       difference from the RTL copy and no testbench failure. The other four
       passed on the netlist made before the change and were not run again.
       Earlier netlists passed the same runs, most recently the netlist of
       the RTL with two decode contexts (594,197 cells).

       ============================  ======  ==============================================
       Run                           Cycles  Cycles compared
       ============================  ======  ==============================================
       ``make gl-xreset``            910     212 APB
       ``make gl-test``              38,161  4,844 ``hout``, clean channel, two blocks
       ``make gl-test-write``        8,889   7,392 ``wr``
       ``make gl-test-mode``         22,102  5,676 ``wr`` and 7,266 ``hout``
       ``make gl-test-combine``      45,923  4,844 ``hout``
       ``make gl-test-contexts``     27,923  9,688 ``hout``
       ============================  ======  ==============================================

       The logs of those four runs warn twice, before the first stimulus,
       that a unique case of ``rtl/row/sam_row_solve.sv`` in the RTL copy
       matched no item. The warning was not looked into.
       ``make gl-test-contexts`` runs ``ctxdead4``, in which two
       four-dead-track blocks decode at once, one in each context, and a
       block at eps = 0 decodes beside the second of them, with every block
       matched to the model. Internal events are checked on an RTL copy only,
       and no cell timing is simulated.
