Known issues
============

This is the one list of failing tests, missed targets, features not yet built
and known weaknesses. A test named here as ``units/NAME`` or ``top/NAME`` still
runs in ``make test``, and its failure is reported but does not fail the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``top/wwrap``
     - WR_BLOCK jumps from 65533 to 65535. The first verify row of 65535 must
       close the verify window of 65533 (two numbers above), which queues its
       row 253, rewritten but not yet verified. The design does not close it
       (VFY_BAD 2 and CNT_VFY_BAD 10, model 3 and 11) and appears to close by
       written order. Written order is the better rule, because after a jump
       the next block's rows reach the verify head while the skewed rows of
       the block before it still arrive, so the specification should say
       which is meant.
   * - ``top/wskew``
     - Verify skew of up to 5,000 cycles, more than a block, so rows of block
       N still arrive after the first verify row of block N + 2. That row
       closes the window of block 2 at cycle 13,592, when its row 213 is
       neither verified nor queued, so the row must be queued and counted.
       The row's exact copy arrives at 13,626, and the design neither
       rewrites nor counts it (VFY_BAD 31 and 29 for blocks 2 and 3, model
       32 and 30). The close appears to reach the rows over many cycles
       rather than at once. Fewer rewrites are harmless, but the counts
       differ from the specification.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Measured
     - Reason
   * - Drain at one beat per cycle
     - 2,422 beats in 2,464 cycles (``make test-unit-out``)
     - The drain reads one 16-byte word per cycle and a row holds 173 user
       bytes in 11 words. Full rate would need a buffer of about 42 beats.

   * - Clock of 450 MHz after synthesis of the whole design
     - Worst setup slack before buffering -146 ps and 238 failing endpoints
       (``make synth``, 457,838 cells). The synthesis tool's estimate of the
       layout meets 2,222 ps with 20 ps to spare
     - The worst path is inside the formatter, from ``u_fmt.u_rwq.read_ptr``
       to ``u_fmt.u_table.rewrites`` (-146 ps, 60 endpoints), with its slot
       table paths from ``u_fmt.u_table.look_valid`` (-32 ps). The next group
       runs from the sequencer's ``u_seq.u_ctx.eps_q`` into the solver
       registers ``prior``, ``lambda``, ``theta`` and ``delta`` (-94 ps, 164
       endpoints), through the erasure-step compare and the coefficient
       select. The rest are the formatter's rewrite queue into the buffer's
       correction engine and macro addresses (-11 ps) and the row unit's
       correction queue into ``u_seq.u_post.group_low_q`` (-8 ps). The worst
       figure moves from run to run as other units change: six runs of this
       RTL and its predecessors gave between -103 ps and -287 ps, and the
       formatter's worst path between -53 ps and -287 ps, so one run is not
       a bound. The cross-unit path from ``u_chf.out_col`` through the
       buffer's correction ready (-284 ps before) was removed by registering
       the buffer's correction inputs, and the Chien release select, the
       ingest commit, the solver step and the sequencer level paths were
       shortened. No layout of the whole design has been run, so closure is
       not shown.

Features not built
------------------

Every unit and feature of the requirements is built and tested at the top
level. The later work the requirements name (per-byte reliability erasures,
combining two reads, two blocks decoded at once, C2 syndromes at ingest and
error histograms) is not started.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Detail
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
       Rewritten rows).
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
       are checked.
   * - Cover points
     - ``make coverage`` reports the probe's covergroups (eps of each block,
       end reasons, vote and stall on one and two columns, extension row in
       error and erased, two open blocks, a held block re-decoded), and every
       bin is hit. The write path's points (rewrite queue empty, full and
       overflowing, a mode change with traffic) and the interrupt causes are
       checked by the tests' own expectations, not yet as covergroups. Row
       pass starts are not checked in a clean block, which has no row job.
   * - Staging store size
     - The 64 rows of 11 words sit in four 256 x 128 macros, one 16-word
       block per row, so 5 of every 16 words are unused. The fixed macro
       shapes offer no closer fit.
   * - Detector checker after a one-cycle reset from unknown state
     - In a four-state run that starts unknown and holds ``rst_n`` low for
       one cycle (``+short_reset``), ``a_change_on_row`` of the detector
       checker fails for all 32 tracks at the edge that ends reset. The dead
       states go from unknown to 0 there, and ``disable iff (!rst_n)`` no
       longer holds because the testbench raises ``rst_n`` at that edge. The
       design is not at fault (the netlist's outputs match the RTL). The
       gate-level runs use the 10-cycle reset.

Checks outside CI or incomplete
-------------------------------

.. list-table::
   :header-rows: 1

   * - Check
     - State
   * - Mutants
     - ``make mutants`` runs in CI over the twelve units and their 34 rows.
       The last run killed 33. M17 (buffer drain word default) survives and
       is waived, because no legal request reaches the default:
       ``make mutant-equiv-M17`` proves the mutant equal to the product for
       requests that keep the buffer's port rules. M10 and M36 left the table
       because their lines are gone, so the registers and the formatter have
       two rows each.
   * - Mutant run time
     - The last full run took 550 s on 3 workers while coverage and the
       proofs ran beside it. An earlier run of 30 rows took 478 s on 8
       workers on a loaded machine.
   * - Formal
     - ``make formal`` runs seven proofs and the M17 equivalence in CI, and
       all passed in the last run. The solver handshake and the port owners
       are proved by induction. The others are bounded, because induction and PDR did
       not close: the buffer correction engine (12 cycles), the sequencer's
       order queue (20 cycles, every held slot owned by exactly one queued
       block, pointers in order, at most 16 entries, no slot offered without
       room, every dropped block counted once; the queue fills at step 17,
       so a long run of the spill record is not reached), the syndrome
       update path (9 cycles) and the drain's descriptor queue (24 cycles,
       which reaches neither a full queue nor the pointer wrap). Progress
       within a bound has no proof.
   * - Formal run time
     - The last ``make formal`` took 17 min 30 s with the proofs side by side
       on a machine loaded by coverage and mutant runs, over the 5 minutes
       aimed at. The sequencer's order-queue proof (depth 20) and the buffer
       correction proof take almost all of it.
   * - Formal proofs of the write path
     - ``port_owner`` is proved by induction. ``fmt_rwq`` is bounded at 10
       cycles because induction over the 64 entries did not close in 6
       minutes, so it never fills the queue (64 pushes) and the refused push
       at ``full`` is checked only by the formatter's bound checker in the
       unit test. The queue's fairness (that a pending entry reaches the head
       within a bound) is shown only in the safety form that it stays live
       between head and tail.
   * - Layout and equivalence
     - ``make pnr`` lays out each of the twelve units from one config and
       SDC, outside CI. The units whose RTL changed in the last timing round
       (``buf``, ``chf``, ``ing``, ``kes`` and ``seq``) were laid out again,
       and the other seven are unchanged since their last passing layout. Every unit
       routed with no DRC error and no unrouted net, with positive setup
       slack at the slow corner and positive hold slack at the fast corner
       (fast-corner hold 6.4 ps on ``fmt``, 8.0 ps on ``csyn``, 8.5 ps on
       ``ing``, 13.2 ps on ``seq``, 13.7 ps on ``chf``, 14.0 ps on ``buf``,
       14.3 ps on ``kes``, 19.3 ps on ``csr``). The slow-corner setup slack
       of the five new layouts is +135.5 ps on ``buf``, +796.0 ps on
       ``chf``, +421.2 ps on ``ing``, +809.7 ps on ``kes`` and +617.3 ps on
       ``seq``. All twelve routed netlists were
       proved equal to their RTL. The formatter's first check ended without
       an answer after 35 minutes, and after its slot indexes were clamped
       ``make pnr-unit-fmt`` passed (50,833 cells, setup +610.5 ps at the
       slow corner, hold +6.4 ps at the fast corner, equivalence proved).
       Cross-unit paths are timed only against the port budgets of the SDC,
       because no layout of the whole design has been done.
   * - Gate level
     - ``make gl-test`` and ``make gl-xreset`` run the whole-design netlist
       from unknown registers, outside CI. Both passed on the read path: the
       clean channel over two blocks (40,584 cycles) and over the six blocks
       of ``clean.test`` (110,408 cycles), the ``corrections`` channel over
       two blocks (194 row and 238 column corrections), each with no
       difference from the RTL copy, and the reset, register and
       error-response checks with every control output known from the first
       reset edge. No write-path traffic has run on the netlist, internal
       events are checked on an RTL copy only, and no cell timing is
       simulated.

