Design
======

Samarinda-ECC decodes a Reed-Solomon product code of 256 rows by 175 columns
for a 32-track tape drive at 1,000 MB/s of user data. One clock at 450 MHz
drives the whole block, so a block arrives every 17,440 cycles as 2,816 row
beats. The decoder is the anchored iterative decoder of "Anchored Iterative
Decoding of Reed-Solomon Product Codes for High-Rate Magnetic Tape Storage"
(section III), entirely in hardware. It works on syndromes only, and every
correction is written into the block buffer as a byte read-modify-write.

Block diagram
-------------

::

   hin ──► sam_enc ──rows──► sam_fmt ◄── vfy
                              │  ▲ │
                   row copies │  │ └──► wr, descriptors to sam_out
                              ▼  │ rewrite reads
   rd ──► sam_ing ──rows──► sam_buf (6 slots x 11 banks) ◄──corrections──┐
            │  │                 │  ▲                                    │
            │  └─row status─┐    │  └─reads──── sam_out ──► hout, sts    │
            ▼               │    ▼                                      │
         sam_dtd            │  sam_csyn ──column jobs──► sam_kes (x2)    │
            │               │    ▲  ▲                         │          │
            └──mask──► sam_seq ──┘  │ row updates             ▼          │
                        │  ▲        │                     sam_chf ───────┤
                        ▼  │        │                         │          │
                       sam_row ─────┴─────────────────────────┘──────────┘
                        ▲
   APB ──► sam_csr ─────┘ (configuration, modes, status queue, counters, irq)

In write mode the formatter owns the buffer's ingest and drain ports and the
drain's descriptor input. In read mode ingest, the drain and the sequencer own
them.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
   * - sam_ing
     - Takes row beats from the read detector at up to one per cycle and
       never back-pressures. Writes each row into its slot, computes S1 and
       S2 as the bytes arrive, keeps two blocks open and closes them. Keeps
       the byte flags of each row in the flag table of its slot.
   * - sam_dtd
     - Counts exact rows per track over a tumbling window and keeps a
       dead or live state per track with hysteresis.
   * - sam_buf
     - Six block slots, each 11 banks of 256 x 128 single-port macros (one
       per 16-column slice). Per-macro arbitration with ingest first, then
       the syndrome pass, the combine writes, the drain and the correction
       engine. The port readies depend on the requests alone, and each bank
       orders the requests on its slice by the same rule, so no macro
       control waits for a ready. A one-entry skid register on each
       correction input makes its ready a register, and a correction queue
       per bank turns byte corrections into read-modify-writes. Reports a
       registered idle bit per slot for the corrections it still holds.
   * - sam_csyn
     - Column syndrome pass over a closed slot in 2,816 cycles, three
       syndrome banks with their column flag maps, column jobs to the solvers, and
       incremental updates from row corrections.
   * - sam_kes
     - Two errors-and-erasures solvers, reformulated inversionless
       Berlekamp-Massey over S_0 to S_31, each with a front stage that
       chooses the column's erasures from E of the job's context and its
       byte flags, and one erasure start per context for both solvers.
   * - sam_chf
     - Chien search over 16 rows per cycle, Forney values, the extension-row
       value and the column verdict.
   * - sam_row
     - One working row syndrome table per decode context, single-error and
       erasure-mode row solves, the anchor check and the binary-image
       filter.
   * - sam_seq
     - Slot life cycle, pass control, worklists, anchors, post-processing,
       cap, early ends, the byte-flag context and each block's status.
   * - sam_out
     - Drains a decoded slot as packed user bytes, then its descriptor.
   * - sam_enc
     - Packs host beats into rows in write mode, adds the C1 parity of each
       row and keeps the C2 column state, then sends the parity rows.
   * - sam_fmt
     - Sends each row on the write channel and copies it into a slot,
       checks verify rows, keeps the rewrite queue and ends written blocks.
   * - sam_bufport_mux, sam_desc_mux
     - Give the buffer's ingest and drain ports and the drain's descriptor
       input to the path of the mode in force.
   * - sam_csr
     - APB4 registers, the mode in force, the block-status queue, counters
       and the interrupt.

Read path
---------

A block flows through a slot. Ingest fills a free slot and closes the block.
The syndrome pass then reads the slot once, slice by slice, writing zeros in
place of rows that did not arrive, and leaves the column syndromes and a
nonzero-column map in a free one of the three syndrome banks. The row unit loads the
block's row syndromes from the row status table written by ingest. The
sequencer then runs passes until the decode ends. In a column pass it asks the
syndrome store for each listed column with nonzero syndromes, the store hands
the syndromes to a free solver, the solver's locator and evaluator go to the
Chien-Forney unit, and a successful column sends its corrections to the buffer
and to the row unit, which updates the row syndromes. In a row pass the
sequencer sends each listed row to the row unit, which solves it and sends an
accepted correction to the buffer and to the syndrome store. Once the decode
has ended and the buffer reports the block's slot idle, the drain reads rows
0 to 223 once and sends the user bytes and the descriptor.

Rewritten rows arrive after their block has closed (see the interface
specification, Rewritten rows). While a block's staging window is open,
ingest keeps its exact late rows in a staging store beside the slots, tagged
with slot and row, and a block whose decode ends failed is held in its slot.
Ingest judges a late row against the windows at its first beat, so the
window of a block must be open from the cycle after the beat that closes it.
In the cycle in which ingest handles that beat (the last beat of the 256th
row, or the first beat of a row that closes the block by its number, which
in a reposition closes two), it names each closing slot on ``slot.closing``,
and sam_seq_hold opens the window from that. The close record follows on
``slot.close_valid`` six or more cycles later, once the close walk has served
the events queued ahead of it, and leaves the window as it is. A flush names
no slot, so a block closed by a flush has no window. The block number of a
window is taken when its slot is allocated.
When the window of a held block closes, the sequencer asks the
syndrome store for a re-pass. The re-pass copies each staged row whose stored
copy was not exact at arrival into the slot, runs the normal syndrome pass over
the slot and recomputes the S1 and S2 of every row from the content into the
row status table, so the re-decode starts from the content after the first
decode. A re-pass starts ahead of the next first pass, and the sequencer asks
for no second re-pass while one runs, so that the next first pass can be
offered and taken in a yield (see Yield to a first pass). The decoder then
takes the block ahead of the next block in order, for a fresh decode with
every anchor clear. If no row was replaced, the block
drains as it ended. Blocks behind a held block still get their syndrome pass
and decode, but drain after it.

The sequencer also gives the solvers the byte-flag context of the block in
the decoder. FLAG_LIMIT is sampled when the decoder takes a block, which can
be before the block's syndrome pass has ended, and byte flags are enabled when
the sampled limit is not 0 and the block's track erasures are on. Both values
stay fixed until the decoder takes the next block. A re-decode is taken like
any other block, so it samples the limit again.

The two byte-flag counts of the descriptor are collected as follows.

.. list-table::
   :header-rows: 1

   * - Count
     - Source
     - Kept in
   * - Flagged bytes
     - The count that the syndrome pass reports with its end
     - One register per syndrome bank, read when the descriptor is written
   * - Dropped columns
     - Verdicts with the dropped flag, taken only while byte flags are
       enabled
     - A 175-bit map of dropped columns and its count, both cleared when the
       decoder takes a block

A bank holds one block from the start of its pass to the end of its decode,
so the register of the decode's bank holds the count of that block. A held
block whose re-pass replaced no row drains with the descriptor written at the
end of its first decode, so the count that such a re-pass reports is never
used. A column is counted in the cycle in which its bit of the map first
sets, which gives the number of distinct columns at the end of the decode
without a 175-bit population count. The verdict is registered before the map
is read, to keep the 175-way read off the path from the Chien-Forney unit.
The status record to the registers carries the dropped-column count beside
the first two descriptor beats.

The decoder never reads the buffer, so buffer writes may trail it. The pass
boundary is kept on the syndromes: a column pass starts only when every row
correction has reached the column syndromes, and a row pass only when every
column verdict, and so every column correction, is in.

Correction slots
~~~~~~~~~~~~~~~~

A buffer correction takes its slot when its job is issued, never from the
decode context at the time of the correction. The sequencer puts the slot of
the block in the decoder on every column request and row job. The syndrome
store passes it on with the column job, each solver keeps it beside its job,
and the Chien-Forney unit keeps one per column page and labels the page's
corrections and verdict with it. In the row unit the slot runs down the solve
pipeline into the result queue, so both corrections of a row and its result
carry it. A correction that is still queued after the decoder has taken the
next block therefore lands in its own block's slot.

The decode context tag (``ctx``) travels beside the slot on the same path and
is never looked up again. Each solver core keeps the context of its job, each
Chien-Forney page keeps that of its key, and the row unit carries it down the
solve pipeline and through the result queue. The verdicts, the corrections on
both Chien-Forney streams, the row results and both row correction streams
therefore carry the context and slot of the job that produced them.
The Chien-Forney checker keeps the column, slot and context of every key taken
in order and asserts that each verdict carries those of the oldest open key
and each correction those of the oldest key without a verdict, with at most
three keys open.

The decode end waits only for the syndrome updates to settle, not for the
buffer. The buffer keeps its pending corrections per slot instead, and the
slot's drain and its re-pass or combine pass wait for them. A slot is busy
while any of the following holds a correction of it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Held state
   * - Correction ports
     - A valid correction on either port, taken or not
   * - Head and skid registers
     - Each valid entry of the two registers of each stream
   * - Bank queue and read-modify-write
     - A 6-bit count per slot in each of the 11 banks, of queue entries and
       words in the read and write stages. A merged correction retires into
       its word, and the word's write retires it.

The busy bits of a slot are ORed and the inverse is registered as the slot's
idle bit, one cycle late. The ports are part of the OR, so a correction taken
in the sampled cycle still counts. The sequencer ANDs the idle bit into the
hand-off of an ended head block and into the start of a re-pass. Every term
comes from a register, so the path is a 6-bit zero test, a 17-input OR and
the idle register.

Retained reads
~~~~~~~~~~~~~~

The sequencer keeps one retained read (see the interface specification,
Combining two reads). When a descriptor with FAILED or REREAD is handed to the drain
and retention is allowed, the context of the block is taken from that descriptor
and from the slot records: the slot, the block number, the frozen mask, h, and
per row the arrived, exact-at-arrival and zero-syndromes-at-end bits. The slot
then goes back to the free state when the drain frees it, and a reservation on
it makes the slot offer to ingest pick it only when no other slot is free. It
still counts as free for preemption, for the hold rule and for STATUS. From the
combine decision to the end of the combine pass the reservation owns the slot,
which then counts as busy and is never offered. The hold ends in the cycle the
pass ends, so the offer for the next cycle already includes the slot, and a
block that opens then is not dropped.

A block that opens with a slot while the copy is armed and carries its number
is marked as a re-read. When its first decode ends failed and not early, its
descriptor is loaded from the store as for any block at the head, but the
hand-off waits, and so does a re-pass of a held re-read. The decision is taken
once the re-read is the head and its descriptor is loaded. A refused re-read
is handed, or, when held, its loaded descriptor is dropped and its re-pass
starts. A combine drops the loaded descriptor too, and in the same cycle the
source map is formed from the context and the loaded descriptor (row failing
bits and h) with the re-read's missing map from the slot records. The map is
a one-cycle function of registers over all 256 rows, so the combine pass is
requested two cycles after the decision. The re-read's slot then takes the
combined missing map and mask, and its re-pass starts with the combine fields
set. At the end of the pass the retained slot is freed, the taken rows are
counted in two stages as for replaced rows, and the block waits for its fresh
decode like a re-decoded block.

A combined re-read keeps its decision flag up to the cycle after the map, so
that its re-pass starts with the combine fields set. In that cycle its slot
does not count as an ended head, because the store would otherwise load the
discarded descriptor again and offer it during the combine pass.

RETAINED is judged after the releases of the same cycle and goes into the
write data of the drain queue's RAM, so the release logic is arranged to keep
ingest's late alloc and drop near the end of that path. Both opening blocks
are compared with the retained number before alloc or drop selects one, and
the clean end of a re-read is taken from a register of the cycle before the
decode end, because the decoder holds its result still while it writes the
descriptor. A bound assertion checks that the result is stable there.

Sequencer
~~~~~~~~~

The sequencer, sam_seq, is split by job into the modules below. Each file
holds one module, and every port is connected by name.

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - sam_seq_close
     - The register of ingest's close report
   * - sam_seq_slots
     - Slot states, the block order queue with its drop and spill records
       and the start of syndrome passes
   * - sam_seq_record
     - Slot records: arrival and exact-at-arrival maps, erasure mask, block
       number, and the re-decoded and combined flags (instantiated in
       sam_seq_slots)
   * - sam_seq_offer
     - The free slot offered to ingest and the combine's spare slot
       (instantiated in sam_seq_slots)
   * - sam_seq_entry
     - The order of the blocks in the decode contexts and the target of a
       preemption (instantiated in sam_seq_slots)
   * - sam_seq_banks
     - The pool of three syndrome banks (instantiated in sam_seq_slots)
   * - sam_seq_hold
     - Staging windows and holds of failed blocks
   * - sam_seq_retain
     - The retained read, its release and the combine decision
   * - sam_seq_srcmap
     - The source map of a combine
   * - sam_seq_deadline
     - The deadline count of each syndrome bank
   * - sam_seq_accum
     - The hold of the next first pass while its block accumulates, and the
       ACCUMULATED record of each slot
   * - sam_seq_dec
     - One decode context, instantiated twice: pass control, erased rows,
       byte flags, post-processing, its bank's values and its block
       descriptor
   * - sam_seq_pass
     - Pass control, worklists, anchors and early ends of one context
   * - sam_seq_ctx
     - The erased row set of the block in one context
   * - sam_seq_flags
     - The byte-flag context and counts of one context
   * - sam_seq_post
     - Votes and the judge of post-processing of one context
   * - sam_seq_arb
     - Engine arbitration, priority, row table loads and descriptor writes
       between the two contexts
   * - sam_seq_store
     - The finished descriptor of each slot
   * - sam_seq_ffs
     - The find-first-set scanner of the worklists

Ingest's close report is registered in sam_seq_close before any unit of the
sequencer sees it. The report's slot and maps are read through ingest's walk
queue and entry records, and the record write spreads them over six slots, so
this path had the least slack of the whole design. The slot states, the slot
records and IRQ ERASE_OFF all take the registered
copy, one cycle after ``slot.close_valid``. They therefore change together,
and the first syndrome pass of a block can start one cycle later than it could
without the register.

The deadline is counted per syndrome bank. A bank's count restarts when a
syndrome pass takes the bank and runs from the end of that pass until the
bank is taken again, saturating at 2^24 - 1. A block keeps its bank from the
start of its syndrome pass to the end of its decode, and a re-pass or combine
pass takes a bank of its own, so the bank's count is the block's count from
the end of its last pass, whether the block still waits for the decoder or is
decoding. Three banks need three counters where a count per slot would need
six.
The compare with DEADLINE is registered per bank, and the decoder takes the
bit of its own bank in every cycle in which it holds a block, so a write to
DEADLINE also applies to blocks that already wait. An expired deadline acts
at the next column or row pass boundary as before. A block whose deadline
passed while it waited therefore runs its first column pass and ends with
h = 1, which the model reproduces with ``stop_h`` = 1. The default of 29,000
cycles leaves a block at its deadline time for its last column pass (about
5,700 cycles with four dead tracks), its descriptor write and the next row
table load within two block periods (34,880 cycles).

The combine ranks each read by the state at the end of its last decode, and
that state is kept per slot as the decode-end record. Per row it holds three
bits (arrived well-formed, exact at arrival, failing at the end), 768 bits per
slot, in two places that already exist:

* the arrival and exact maps are the slot record of sam_seq_record, in flops,
  because every syndrome pass and every decode start reads them whole in one
  cycle. They change only at the block's close, at its combine decision and
  at the end of its re-pass or combine pass, never during a decode;
* the failing map is a field of the slot's finished descriptor, which also
  carries a copy of the exact map, h and the mask, and is written into the
  descriptor macro of sam_seq_store while the decoder waits in its hand-over
  state.

The source map takes read 2's failing and exact maps, mask and h from its
loaded descriptor and its arrival map from the slot record, and the retained
copy is taken from the same two at the hand-off. Nothing reads the decoder's
working row table after the descriptor write, so the decoder can take the next
block as soon as the write is done, which is what a second decode context
needs. Six separate
records of 768 flops would add about 4,600 flops to hold copies of these bits.
The descriptor is loaded in about six cycles before the decision and the map
is formed in one, well inside the source map's 256 cycles.

Decode contexts
^^^^^^^^^^^^^^^

sam_seq instantiates sam_seq_dec twice in the generate loop ``g_ctx``, with
the context number as the parameter ``CTX``. A context holds the whole
per-block state: the pass state and worklists, anchors, h and the
post-processing rounds, the erased row set, the byte-flag state, the vote
counters and the early-end requests. Each context issues its own column
requests and row jobs, and takes only the results whose ``ctx`` tag is its
own (verdicts, row results and both correction streams). Its counts of jobs
in flight and its pass boundary therefore see only its own traffic, and the
boundary looks only at the ``upd_busy`` entry of its own bank. The column
nonzero map, the update status and the deadline of the context's bank are
selected by an AND-OR over the context's one-hot bank register.

A context is busy from the cycle in which it takes a block until its decode
end has been written to the slot's descriptor. The busy bit is a register of
sam_seq_dec, set at the end of the take cycle and cleared at the end of the
cycle of the last descriptor word, and it drives STATUS.CTX_BUSY directly. An idle context
issues nothing, and its scanners, vote counters and erased-row logic stay
without enables.

Each context builds its own block descriptor. The slot record fields of its
block (missing rows, mask, block number, exact map, the re-decoded, combined
and replaced-row values) are selected per context by the slot number it
holds.

The testbench reads three signals at the top of sam_seq:

.. list-table::
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``dec_take``
     - logic
     - A block is bound to a context in this cycle
   * - ``dec_take_ctx``
     - ctx_t
     - The context that takes it
   * - ``ctx_h``
     - hcount_t [NUM_CTX]
     - h of each context

Arbitration
^^^^^^^^^^^

sam_seq_arb places one context's job on colreq and one on rowjob in each
cycle. When both contexts offer a job, the context named by ``prio`` wins.
A job that is offered and not taken keeps its context until it is taken, so
the engine input holds still. The pass fields of the row job (mode, anchor,
judged columns and stall columns) are those of the selected context.

Row jobs of the two contexts interleave like column jobs, and the arbiter
picks the context of every row job by the rule below. The row unit keeps a
column map per context, which the jobs of a pass write as they are taken (see
Row unit), so a job of one context never reads the other context's fields.
The arbiter does not count row jobs in flight, because each context's pass
counts its own.

``prio`` is a register that follows the rule below, one cycle late.

#. A context whose block is in its first decode with h < 2 wins over one that
   is not.
#. Otherwise the context with the older block in block order wins.

The older block is kept in an elder bit. When a context takes a block while
the other is busy, the two blocks' positions in the order queue, counted
from the drain head, are compared. A re-decode keeps the position of its
first entry, so it can be older or younger than the other context's block.
When the other context is free, the taking context becomes the elder.

Row table loads are serialized. A context asks for a load when its erased
row set is ready. When no load runs, sam_seq_arb issues ``load_start`` with
``load_ctx`` and ``load_slot`` in the same cycle, as the context becomes
active. Otherwise the request waits, and the next load starts in the cycle
after the last ``load_done``. The done pulse is routed back to the context
that was named in ``load_ctx``. When both contexts wait, ``prio`` picks the
first.

The descriptor writes are serialized as well. A context waits in its
hand-over state until the store has written its four words. When both
contexts reach the hand-over state together, context 0 writes first, and
each context is freed at the last word of its own write. Everything
downstream of the decode end (holds, retention and slot states) sees one
finish per cycle, with the finishing context's slot, bank, failed and early
flags, re-decoded flag and replaced rows.

Entry and pools
^^^^^^^^^^^^^^^

The slots offer the next block as before: a re-decode whose re-pass has
ended first, then the next first decode in block order whose syndrome pass
has started. A free context takes it only while fewer contexts than
DECODE.CONTEXTS are busy, and context 0 takes it when both are free. One
block enters per cycle. With CONTEXTS = 1 and context 1 still busy after a
write from 2 to 1, no block enters until context 1 is free.

A first decode bound during its syndrome pass loads its row table during the
pass, because the row status table of a first pass holds its arrival values.
A re-decode is offered only after its re-pass or combine pass has ended, so
its table is always loaded from the written-back values.

Both contexts can end their decode in one cycle, so the slot states accept
two decode ends at once. A bank is freed when the decode end of its block is
written. The bank pool has three banks, which lets two decodes and one
syndrome pass run together.

A preemption goes to the context that holds the oldest slot-holding block.
It is requested only when no slot of an older block waits for the drain or
for a re-decode and the other context holds no older block, so a younger
decoding block is never ended. A mode change waits for STATUS.IDLE, which
needs both contexts free as well as every slot free. FLUSH ends no decode in
either context, and reset clears both.

The event outputs to the register block keep one pulse per event. Two
contexts can end early in the same cycle (for example two deadlines), so a
second preemption or deadline event is held for one cycle in an owed bit and
counted then. A context ends at most once per settle time, so one owed bit
per event is enough. ``overlap`` pulses once for each block that is bound
while the other context is busy.

Size and timing
^^^^^^^^^^^^^^^

The figures below come from ``make synth-unit-seq`` (sam_seq alone, slow
corner). A context holds about 4,400 flops, most of them in its vote
counters, worklists and anchors, and the arbiter holds 30.

.. list-table::
   :header-rows: 1

   * - Figure
     - One context
     - Two contexts
   * - Registers in sam_seq
     - 11,426
     - 16,681
   * - Registers per context (``g_ctx[0]``, ``g_ctx[1]``)
     -
     - 4,454 and 4,398
   * - Cells
     - 64,741
     - 92,579
   * - Area (um2)
     - 10,279.1
     - 14,040.2
   * - Worst setup slack before buffering (ps)
     - +237.4
     - +97.7
   * - Layout estimate, spare time (ps)
     - 0
     - +28

The one-context figures are those of the same target on the RTL just before
the second context. The per-context register counts come from an earlier run
of the two-context RTL, whose total of 16,681 registers the current run
repeats. The layout of the unit meets the clock (known issues, Layout and
equivalence). Two
selections were moved into registers to keep the pass boundary and the judge
short. Each context decodes its bank number into a one-hot register when it
takes a block, and the judge reads a copy of the bank's column map that is one
cycle old. The judge runs only at a pass boundary, after the map has held
still through the settle cycles, so the copy is then exact. The longest path
in the one-context estimate ran from the bank number through the bank select
into the vote counters.

Accumulated first passes
^^^^^^^^^^^^^^^^^^^^^^^^

A block whose column syndromes were accumulated at ingest gets a short first
pass, the hand-over, in place of the full syndrome pass. The next first pass
in block order waits while ``synpass.accum_pending`` of its slot is high, and
its request carries ``start_accum``, which is ``synpass.accum_ready`` of the
slot when the request is made. The store lowers ready only when the
hand-over starts, and pending never rises again for a closed block, so the
value taken with the request is still the one in force when the pass unit
takes the start. sam_seq_accum selects both bits for the slot at the pass
pointer by a compare per slot, so that a slot number past the sixth reads
nothing. A re-pass and a combine pass always start with ``start_accum`` low.
Every other rule of the first pass stays as it was: the free bank, the
context binding at the pass start, the row table load during the pass,
DEADLINE counted from the done, and the yield of a re-pass.

Each slot keeps one ACCUMULATED bit. The open clears it and the start of the
block's first pass sets it to ``start_accum``. Nothing else writes it, so a
re-decoded block keeps the bit of its first pass, and its context copies the
bit into beat 0 bit 29 (DB_ACCUMULATED) of the descriptor. A drop record
never has it.

A context binds its block when the first pass starts and loads the row table
while the pass runs. A full pass (2,834 cycles, ``make test-unit-csyn``)
always outlasted the load of 256 rows, but a hand-over of about 176 cycles
does not. The context leaves its load state only when both the load's done
and the pass done of its bank have been seen, in either order, so no change
was needed. The assertion ``a_col_after_load`` in sam_seq_dec_checker states
it for every column job.

The unit testbench drives the pending and ready bits of each slot, gives a
hand-over its own length and checks ACCUMULATED in every descriptor. Random
segments let none, half or all blocks accumulate, with waits of up to 600
cycles after the close and a fallback for one block in ten. The cases below
run in ``make test-unit-seq``.

.. list-table::
   :header-rows: 1

   * - Case
     - What it checks
   * - accum_handover_before_load
     - Eight blocks with 176-cycle hand-overs and 300-cycle row table loads.
       Every hand-over ended before its load, and every job came after both
   * - accum_pending_holds_next_pass
     - A pending block holds back its own first pass and that of the block
       behind it for 3,000 cycles, then takes a hand-over, and a block that
       falls back takes a full pass
   * - accum_redecode_keeps_bit
     - A held block with a hand-over keeps ACCUMULATED through its re-decode

Byte flags in ingest
~~~~~~~~~~~~~~~~~~~~

Ingest keeps the byte flags of the rows of every slot in a row flag table,
one 2,048 x 39 macro per slot that holds six 32-bit words per row at address
{row, k}. Word k holds slice 2k in bits [15:0] and slice 2k+1 in bits [31:16],
bit i of a half being the flag of lane i (column 16s + i of slice s). Word 5
holds slice 10 in bits [15:0] and zeros in bits [31:16], and its bit 15
(column 175) is always 0. A table uses 1,536 of the 2,048 words.

The flag field of TUSER is registered with each beat in a register of its own,
with its own valid, so neither the TUSER compare of the row checks nor the row
decision sees it. A pair register takes the flags of an even beat in its low
half and clears the high half, and the next odd beat fills the high half.
Beat 10 loads the low half without lane 15.

Word k is written in the cycle after beat 2k+1 is handled, and word 5 in the
cycle after beat 10, beside the buffer write of that beat and with its slot
and row. The table therefore follows the buffer's own rule:

.. list-table::
   :header-rows: 1

   * - Row
     - Flag table writes
   * - Row of a block that holds a slot
     - Each word as the buffer takes the last beat of its pair
   * - Duplicate row
     - Every copy writes its words, so the latest copy wins
   * - Malformed copy, or a copy cut by a flush
     - The words of the beats that the buffer takes. The row is missing, and
       the syndrome pass ignores its flags
   * - Late row, row of a dropped block, beat discarded in write mode, beats
       after a flush
     - None

A late row that takes a staging entry writes its words into the staging flags
in the same way, at address {entry, k} of one 2,048 x 39 macro. A staging read
of slice s returns word s/2 of its entry on ``stage.rsp_flags`` with the data
word, and each flag write holds off all staging reads for its cycle, six
times per staged row.

The syndrome pass reaches the tables through ``sam_rflag_if``:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Description
   * - rd_valid, rd_slot, rd_row, rd_word
     - in
     - Read of one word, taken when rd_ready is high
   * - rd_ready
     - out
     - Low in reset and in a cycle in which ingest writes the table of
       rd_slot
   * - rsp_valid, rsp_flags
     - out
     - The word, RFLAG_RD_LAT (2) cycles after the read is taken, in order
   * - wr_valid, wr_slot, wr_row, wr_word, wr_flags
     - in
     - Write of one word of a staged row by the re-pass copy, taken when
       wr_ready is high
   * - wr_ready
     - out
     - Low in reset and in a cycle in which ingest writes the table of
       wr_slot
   * - wr_busy
     - out
     - One bit per slot, high in a cycle in which ingest writes that slot's
       table

Ingest has priority on each table. A port read of one table and a port write
of another are both taken in the same cycle, because the tables are separate
macros, and each request waits only for an ingest write of its own table.
Each table is a single-port macro, so you must not read and write one slot's
table through the port in the same cycle. Bound assertions check that no read
and write meet on one macro, and that the port never asks for both on one
table.

A block can close on the last beat of its last row, and the syndrome pass of
the block can be requested from the third cycle after the close is reported. The write of word 5 of that row comes
one cycle after the beat is handled, while the close travels through the event
registers and the close walk, so ``slot.close_valid`` comes at least six
cycles after the last flag write of a row that arrived. A malformed row that
closes its block has no row report ahead of its close walk, so the close
comes five cycles after that row's last flag write, but the row is missing
and its flags are never read. The syndrome pass issues no
flag read of slot s while wr_busy[s] is high. Because wr_busy[s] is high with
every ingest write to the table, it covers any write still pending when the
close is reported, and it falls as soon as the write is in. Once a block has
closed, its later rows are late, so ingest writes the table again only after
the slot has been given to a new block. Bound assertions check the six-cycle
margin for rows that arrived, that no flag write reaches a slot from its
close report until the slot is allocated again, and that wr_busy is high with
every ingest write. The ingest unit test reads the flags of a block from its
last row on as soon as the close is reported, for a close on the last beat,
by flush and by a row of a block two numbers later, and closes blocks with a
malformed 256th row (TKEEP 0xFFFF on beat 10, TKEEP 0xFFF0 on beat 3 or TLAST
on beat 5), each followed at once by a well-formed copy (``make
test-unit-ing``).

Accumulation events in ingest
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Ingest tells the syndrome store what it writes into each slot, so that the
store can accumulate the column syndromes of a block as its rows arrive. The
events leave on ``acc_out`` (``sam_accin_if``) from sam_ing_acc, which takes
the decisions that ingest already makes for its buffer writes and close
walk. Only a block that holds a slot sends events, and only in read mode. A
late row, a row of a dropped block, a staged row and a beat discarded in write
mode send nothing.

.. list-table::
   :header-rows: 1

   * - Event
     - Sent
     - Cycles after the beat is handled
   * - open
     - With the slot allocation, carrying ACCUM.ENABLE as it is in that cycle
     - 1
   * - beat
     - With each buffer write of the row, as slice 0 to 10. Bytes and flags
       of lanes with TKEEP low, and lane 15 of beat 10, are zero
     - 1
   * - end
     - At the TLAST beat of a row that sent a beat
     - 2
   * - end of a cut row
     - When a flush meets the row in mid-row, with end_accept low
     - 1
   * - close
     - For each slot-holding block that a first beat, a row end or a flush
       closes
     - 1 for a close by a first beat or a flush, 2 for a close by the
       256th row, later when queued

A row end carries its accept and duplicate bits as follows.

.. list-table::
   :header-rows: 1

   * - Row
     - end_accept
     - end_duplicate
   * - First copy of its row number, well-formed
     - 1
     - 0
   * - First copy, malformed or past 11 beats
     - 0
     - 0
   * - Any later copy of the row number
     - 0
     - 1
   * - Row cut by a flush
     - 0
     - As its first beat found it

The end goes out one cycle after the row's last beat event, so at the latest
it comes with the next row's first beat, and the store handles the end
first. Beats past the eleventh are not sent, and the end of an overlong row
still comes at its TLAST. A flush cuts the row in flight before any beat of
its cycle, so the cut row's last beat went out a cycle earlier and its end
can go with the closes of the flush.

A cut row is the latest copy of its row and is not well-formed, so it is a
missing row. Ingest ends it in the event that carries the closes of the
flush, which marks the row not arrived and not exact in the block record
before the close walk reads the record. A cut duplicate therefore leaves
its row missing at the close, zeroed by the syndrome pass, and its
duplicate end makes an accumulated block fall back at the flush. The cut
row counts as a duplicate when its first beat found one, never as
malformed.

One handled beat can close up to two blocks with its first beat, and the row
end of the cycle before can close a third, so the closes pass through a
four-entry queue in stream order, the older block first as in the close walk.
The head leaves in the cycle it arrives. The close walk reports a block on
``sam_slot_if`` at least six cycles after the beat that closed it, and walks
of eight cycles each follow one another, so every close event leads its
close record by four cycles or more, also when closes queue.

The checker sam_ing_acc_checker, bound into sam_ing, states these rules.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - a_event_mode, a_event_range
     - Opens and beats come in read mode only, and every slot and slice is
       in range
   * - a_open_closed, a_beat_open
     - A block opens into a slot with no open block, no later than its first
       beat
   * - a_beat_first, a_beat_next
     - A row's beats come in slice order in one slot, and a row's end comes
       no later than the next row's first beat
   * - a_end_row
     - Each end belongs to the row in flight, and never has both bits set
   * - a_close_open, a_close_after_end
     - A block closes once, no earlier than the end of its last row, and no
       beat of its slot comes with the close
   * - a_close_lead
     - The close record on ``sam_slot_if`` comes four or more cycles after
       the close event of its slot
   * - a_close_queue
     - The close queue never overflows

The ingest unit testbench builds every event from its own model of the row
rules and compares each kind in order, in every case of ``make
test-unit-ing``. The accumulation case counts the events of well-formed,
malformed, duplicate (both copies well-formed, malformed then well-formed,
and well-formed then malformed), late and write-mode rows, a flush in
mid-row, a block two numbers later, a reposition, the 256th row, a malformed
256th row, an open with ACCUM.ENABLE low and a reset in mid-row. Another
case cuts a duplicate copy with a flush at each of beats 1 to 10 and in an
idle cycle in mid-row, and a first copy at each beat, and checks the arrived
and exact maps at the close. Over the whole run the unit sent 113 opens,
103,901 beats (one for each buffer write), 8,906 accepted, 609 refused and
199 duplicate ends and 111 closes, and every open matched a slot
allocation.

A malformed 256th row closes its block with no row report ahead of the close
walk, which leaves the close event exactly four cycles of lead. On a copy
whose close events were delayed by one cycle, ``a_close_lead`` fails in that
case.

Solvers
-------

sam_kes holds two solvers. A column job goes to a free solver, the two taking
turns, and their results go to the Chien-Forney unit in the order in which
they finish. Each solver is a front stage, which chooses the erasures of the
column and feeds their rows, and a core, which runs the reformulated
inversionless Berlekamp-Massey algorithm in 32 steps of one cycle. The first
eps_c steps are erasure steps, one row each, and the rest are
Berlekamp-Massey steps. Because the order of the erasure steps does not change
the result, the rows are fed in ascending order.

Each core keeps the context of its job (``coljob.ctx``) beside its slot. When
both cores hold a result and their contexts differ, the result of the core
whose context equals ``ctx.prio`` goes to the Chien-Forney unit first.
Otherwise the cores take turns as before. A presented result stays selected
until it is taken, even if the other core finishes or ``ctx.prio`` changes
meanwhile. Because a presented result is locked, the priority decides only
when both results become ready in the same cycle, for example a column
through the flag count taken three cycles before a column on the fast path.

The front stage applies the rule of the algorithm specification (Byte flags).
When a job is taken, it checks whether the column's flags hold a row outside
E. If they do not, or byte flags are disabled for the block, the column is
decoded with E, and the core loads the syndromes and starts its steps in the
same cycle. Such a column takes 33 cycles, as it did before byte flags. An
idle core loads the job's syndromes in every cycle, not only when a job is
taken, so that the wide load enables come from its state register rather
than from the job handshake, which carries the reset. A
column whose flags add a row to E goes through three more cycles while the
core holds its syndromes:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Front stage
   * - 0, job taken
     - The union U of E and the flags is registered
   * - 1
     - Count of each 16-row group of U, and the map of nonempty groups
   * - 2
     - Sum of the group counts and the choice: U when byte flags are
       enabled and the sum is at most FLAG_LIMIT, E otherwise. eps_c and the
       dropped bit are registered, and the scan fetches the first two
       nonempty groups of U
   * - 3
     - The core starts its steps with the first row of the chosen map

Such a column takes 36 cycles. This is within the budget of 40, so the front
stage of a column does not need to overlap the steps of the one before it.

The scan keeps the word being fed (the 16 bits of one group), the next word,
and the map of groups not yet fetched. Each erasure step takes the lowest set
bit of the word. When the word runs out, the next word takes its place and the
lowest group left is fetched from the chosen map, so a row is ready in every
cycle and no loop is wider than 16 bits. For a column on E the scan starts
from the erasure start, the scan position of E with its first two words
fetched. The erasure start depends only on the context, so sam_kes keeps one
per context in a register (``sam_kes_start``) for both solvers. It is loaded
in every cycle outside that context's decode and in its first cycle. A column
taken in that first cycle, or outside a decode, goes through the three cycles,
because the erasure start is not yet valid then. From the erasure start of
each context, ``sam_kes_start`` also forms the first row, its locator and the
scan position past the first row, without a register, so a column on the
fast path feeds its first row in the cycle in which it is taken.

The front stage reads the context constants of the job in its core. While the
core is idle it selects the context of the job being offered
(``coljob.ctx``), because a column on the fast path feeds its first row in the
cycle in which it is taken. From the start on it selects the context held in
the core. The flags-outside-E test is formed for both contexts in each front
stage, and the first row of the erasure start and its locator come formed for
both contexts from ``sam_kes_start``. The one of the selected context is
chosen last, which keeps the context select off the wide compare and the
locator lookup.

Row 255 has locator 0. When it is in the chosen map, its erasure step leaves
the locator as it is and counts in eps_c, which sets the register length as the
algorithm specification (Column decoding) asks.

The key-equation result carries the column's eps_c (``keyeq.eps``) and its
dropped bit (``keyeq.dropped``). The Chien-Forney unit uses that eps for the
check 2(L - eps_c) + eps_c <= 32 and passes the dropped bit on with the
column's verdict (``verdict.dropped``). The four-track rule uses ``ctx.eps``,
the size of E, and does not look at eps_c.

.. list-table::
   :header-rows: 1

   * - Context signal
     - Use in the solvers
   * - ``ctx.erase_map[c]``
     - E, for the union, the choice and the erasure start
   * - ``ctx.eps[c]``
     - eps_c of a column decoded with E
   * - ``ctx.flags_en[c]``, ``ctx.flag_limit[c]``
     - The choice of U or E
   * - ``ctx.active[c]``
     - When the erasure start of context c is loaded
   * - ``ctx.prio``
     - The order of two results of different contexts

The fields of context c must not change while ``ctx.active[c]`` is high. The
solvers do not read ``ctx.erase_row``.

.. list-table::
   :header-rows: 1

   * - Front stage register
     - Bits per solver
     - Loaded
   * - Union of E and the flags, and a bit for flags outside E
     - 257
     - When a column with flags outside E is taken
   * - Group counts and nonempty-group map
     - 96
     - Cycle 1
   * - eps_c, dropped bit and choice
     - 11
     - Cycle 2
   * - Scan position
     - 57
     - Cycle 2, and at every erasure row fed
   * - Context of the job
     - 1
     - When a column is taken

The erasure starts (2 x 56 bits) and the two bits that mark them valid are
kept once in ``sam_kes_start`` for both solvers, and are loaded outside the
context's decode and in its first cycle.

Checks
~~~~~~

The solvers' bound checker, ``sam_kes_checker``, runs in the unit tests of the
solvers and in every top-level test. For each core it follows the map chosen by
the rule at the job and the rows fed, and it asserts the following:

* the count and the dropped bit given to the core follow the rule;
* every row fed is in the chosen map and is fed once;
* every row of the chosen map has been fed when the result is ready, and the
  result carries the count and the dropped bit;
* a column with flags outside E starts its steps exactly three cycles after it
  was taken, and every core finishes its 32 steps after it starts them;
* each context holds during its decode, and ``ctx.eps`` is the size of
  ``ctx.erase_map`` of the job's context at every job taken;
* the first row of the erasure start of a context that decodes is the lowest
  row of its map;
* every result carries the column, slot and context of a job held in a core,
  no context has more results than jobs taken, and at most two jobs are open;
* when both cores hold results of different contexts and none is held, the
  result presented is the one of ``ctx.prio``.

The formal proof ``kes_front`` (``make formal``) checks the front stage with
the same properties at a size of 16 rows in four groups, on the front stage
and ``sam_kes_start`` together as sam_kes connects them, with a model of the
core that takes the rows one per cycle from the start of its steps and holds
its result for any number of cycles. Jobs of both contexts arrive, each
context with its own map and flag rule. A context may change only between its
decodes while the solver holds no job of it, and the other context may change
meanwhile. The proof is unbounded, by induction at a
depth of 6. For the induction the harness also asserts that the scan position
holds exactly the rows not yet fed, and that the union, the group counts and
the choice match the rule in each cycle of the count, that the erasure start
of each context holds its map while that context decodes or the core holds its
job, and that the held context is the model's. Its cover task reaches a union
over three groups, a dropped column, a start from E with six rows, the last
row and a fast start of context 1 while context 0 decodes another map.

The proof ``kes_handshake`` checks the whole solver pair with both contexts
active and ``ctx.prio`` free in every cycle. An offer stays, unchanged with its
slot and context, until it is taken, and two results of different contexts
that are ready while none is held leave in the order of ``ctx.prio``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Target run
   * - Solver cycles per column, no flag outside E
     - 33
     - 33, unchanged
     - ``make test-unit-coldec``
   * - Solver cycles per column, flags outside E
     - 36
     - at most 40
     - ``make test-unit-coldec``
   * - Solver enables, 13 single-error columns
     - 429 cycles without flags, 468 with two flagged rows per column
     - unchanged without flags
     - ``make test-unit-coldec``
   * - Synthesis of sam_kes, slow corner
     - 48,510 cells, 6,045.7 um2, worst setup slack +223.3 ps
     - no negative slack at 2,222 ps
     - ``make synth-unit-kes``
   * - Synthesis of sam_chf, slow corner
     - 36,172 cells, worst setup slack +251.1 ps
     - no negative slack at 2,222 ps
     - ``make synth-unit-chf``

Keeping one erasure start per context for both solvers saves no area in
synthesis. With a copy in each front stage and with the shared
``sam_kes_start``, ``make synth-unit-kes`` gives the same 48,510 cells, 3,378
of them registers, 6,045.7 um2 and worst setup slack of +223.3 ps. The netlist
of the design with a copy in each front stage already held only the first
solver's erasure start registers, because synthesis had merged the second
solver's copy, which has the same inputs, into them. The shared module makes
that sharing part of the RTL instead of leaving it to synthesis.

Row unit
--------

The row unit, sam_row, holds one working row table per decode context. Each
table keeps S1 and S2 of the 256 rows in flops and a failing-row map
(``rowres.row_nz[c]``), registered from the table's next state. A row job
reads and clears rows of its own context's table only, and a column
correction updates only the table of its own context (``col_corr.ctx``).

A load starts with ``rowjob.load_start``. The unit captures ``load_ctx`` and
``load_slot`` in that cycle, so the sequencer need not hold them, reads the
256 rows of the slot from the row status table and writes them into the table
of ``load_ctx``, with the rows of ``ctx.missing_map[load_ctx]`` zeroed.
``load_done`` pulses once after the last row. The other table is not touched,
and row jobs of the other context run on during the load.

A row job goes through a five-stage solve pipeline. In stage 1 the row is read
from both tables and the table of the job's context is selected, and the
job's erasure map bit and four-track bit are taken from
``ctx.erase_map[ctx]`` and ``ctx.four_track[ctx]`` of the same context. The
context and the slot run down the pipeline into the result queue, so the
result and both corrections of the row carry them, and an applied correction
clears the row in the job's table.

The mode and the stall columns run down the pipeline with the job. Stage 4
looks up one column of a map, the anchors in a solve pass and the judged
columns in a forced pass, so the unit keeps one such map per context (350
flops) and writes the job's context's map from ``rowjob.anchor`` or
``rowjob.judged`` in every cycle in which a job of that context is offered.
The sequencer holds a context's pass fields from the first job of a pass
until its last result, so every job of a pass writes the same map, and jobs
of the two contexts can interleave in any order. The write follows the offer
rather than the handshake, to keep ``rowjob.ready`` off the 350 enables.
Carrying both maps with each job through stages 0 to 3 would take 1,400
flops. Stage 4 selects the map by the registered context of the job, which
adds one 2:1 select in front of the column select and takes the sequencer's
pass fields off that path.

.. list-table::
   :header-rows: 1

   * - A row job waits while
     - Reason
   * - its context's table is loading
     - The sequencer never issues such a job, and the checker asserts that
       none arrives
   * - a column update of its context is in the three-stage update pipeline
     - The job must read the updated row
   * - the queue and the pipeline hold eight jobs
     - Each job keeps a queue entry reserved, so the solve pipeline never
       stalls

Note that ``rowjob.ready`` depends on ``rowjob.ctx``. The sequencer must not
choose the context of its row job from ``rowjob.ready``, to avoid a
combinational loop.

The hazard rules hold per table. Column corrections of a context are never
sent while row jobs of that context are open or during that context's load,
and no two open jobs of one context name the same row. Column corrections of
one context may arrive while the other context's row jobs run.

The checker ``sam_row_checker`` runs in the unit test and in every top-level
test. It keeps the row, slot and context of every job taken in issue order and
asserts that each result carries the tags of the oldest open job, that each
correction on both streams carries those of the oldest job not yet reported,
and that no more than nine jobs are open, so none is lost or duplicated. It
also checks the load (one at a time, reads of the captured slot, no job of the
loading context), the hazard rules above per context, that each column
correction carries the slot of its context, and that a job taken while jobs
of its context are open brings the column map that they used.

The update pipeline registers each column correction before the locator
lookup, because the lookup from the port missed the clock by 77 ps in the unit
synthesis. With the second table and the maps per context, and before the
result queue's head register, the unit synthesis (``make synth-unit-row``,
slow corner) gave 52,539 cells (7,801.9 um2) and a worst setup slack of +642.2
ps at 2,222 ps. Without the maps it gave 51,216 cells (7,618.9 um2) and +643.8
ps, and with one table 28,841 cells. With the maps written only at the
handshake, the fan-out of ``rowjob.ready`` to their enables became the worst
path, at +489.6 ps.

The result queue (``sam_row_fork``) holds its head entry in a register and the
other seven of its eight entries in a store. Both correction streams and the
result are taken from that register, so the store's read pointer is not on the
path into the sequencer's post-processing. An entry written into an empty
queue, or in the cycle in which the only entry leaves, goes straight into the
head register, so no latency is added. The read pointer has three bits, and
its eighth value, which it never takes, reads the last entry, so the read has
a value at every pointer value. The checker ``sam_row_fork_checker``
asserts that the head register is full exactly when the queue holds an entry
and that the queue never overflows. Under the current port arrivals the unit
synthesis (``make synth-unit-row``) gives 51,961 cells and a worst setup slack
of +113.1 ps before buffering, on the port-to-port path from ``job.ctx`` to
``job.ready``, and the layout of the unit meets the clock (known issues,
Layout and equivalence).

Syndrome store
--------------

The syndrome store, sam_csyn, keeps three banks (NUM_BANKS). Each bank holds
the column syndromes in one macro and the column flag maps in another, both
addressed by column, and a nonzero-column map and a flagged-column map in
flops. A pass fills one bank while the two decode contexts read and update
the other two, or while one context decodes and the third bank holds the
block that waits for a context. The sequencer gives a
pass the lowest-numbered bank that is free, marks it busy when the pass
starts and frees it when the decode of its block has finished, or at once
after a re-pass that replaced no row. A bank number has two bits and can name
a fourth bank, so the reads of per-bank arrays in the store and the
sequencer select their bank by compare. The package function
``bank_select`` gives one select line per bank, none for the fourth code, and
each read is an AND-OR of the per-bank values with these lines, so no select
has a default value. The one exception is the bank-done
bit that the sequencer's pass control reads by index, which synthesis
reports as a read that can pass the third bank.

The store forms its requests to the buffer, to the staging store and to the
row flag tables, and its correction ready ``row_corr.ready``, from registers
alone, because the reset net drives about 172,000 flops and its buffer tree
leaves no room for logic between ``rst_n`` and an output. The requests are
low from the first edge of reset, which clears their state. Before that edge
they can still show the state from before the reset, and nothing is taken
then, because the buffer and ingest hold their readies low in reset.
``row_corr.ready`` is high in reset once the first edge has cleared the update
stages, and a correction offered in reset is not taken, because reset wins
over its capture. A correction offered in the first cycle after reset is
taken.

Syndrome pass
~~~~~~~~~~~~~

The pass reads the slot slice by slice, one word per cycle and the 256 rows of
a slice in order, and writes zeros in place of missing rows. Sixteen Horner
accumulators take the words. At the end of a slice their results move to a
shadow, which writes the 16 columns of the slice (15 in the last slice) into
the bank while the next slice runs. A pass of a full block with every port
ready takes 2,834 cycles from start to done (``make test-unit-csyn``).

Beside the buffer reads, the pass reads word s/2 of row r from the row flag
table for every word (slice s, row r) and keeps the half of the slice, bits
[15:0] for an even slice and bits [31:16] for an odd one. Each flag word is
read twice, once for each of its slices, because holding a word of every row
for the next slice would take 4,096 flops. A full block takes 2,816 reads of
39 bits (``make test-unit-csyn`` prints the count). These reads have their own counters and tags, so a row flag table that
holds a read back never holds the buffer back. For a missing row the pass
issues no read and takes the row as unflagged, whatever the table holds for
it. The 16 bits of each row are shifted into 16 column maps of 256 bits, and
at the end of the slice the maps move to a second shadow, which writes them
into the bank's flag macro in the same 16 cycles as the syndromes. With the
buffer and the row flag table always ready, the two streams end in the same
cycle, so the flags add no cycle to the pass. The pass is done once both
shadows have written their last slice.

A block can close on the last beat of its last row, when ingest has not yet
written the last word of that row. The pass therefore issues no flag read of its
slot while ``wr_busy`` of the slot is high. It waits at the start, and the
buffer reads go on meanwhile, so such a pass ends a few cycles late.

.. list-table:: Row flag table port of the pass
   :header-rows: 1

   * - Signal
     - Rule
   * - ``rd_valid``, ``rd_slot``, ``rd_row``, ``rd_word``
     - One read per buffer word of a row that is not missing, slice-major,
       with ``rd_word`` the slice halved, from the retained slot for a row
       taken by a combine. Low in every cycle in which ``wr_busy`` of the
       slot is high
   * - ``rsp_valid``, ``rsp_flags``
     - Expected exactly 2 cycles (RFLAG_RD_LAT) after the read is taken
   * - ``wr_valid``, ``wr_slot``, ``wr_row``, ``wr_word``, ``wr_flags``
     - Re-pass only, six writes per replaced row and per taken row. Low
       while ``wr_busy`` of the slot is high
   * - ``wr_busy``
     - Read every cycle. A request that is waiting is withdrawn if the bit
       rises, which ingest never does once the block has closed

Re-pass
~~~~~~~

A re-pass first copies the staged rows of the slot that replace their stored
rows, eleven staging reads per row. The flag word that comes with each even
slice (word k with slice 2k) waits in a queue of four and is written into the
row flag table, six writes per row. A read of an even slice goes out only
when the queue has room for its word, so a busy table slows the copy but
loses nothing. The read phase starts only after every word and every flag
word of the copy has been written, so the first flag
read follows the last flag write by at least two cycles. The replaced rows
then leave the missing set, and the pass rebuilds the syndromes and the maps
as a first pass does.

A re-pass that replaces no row ends at once and leaves the bank, its maps and
the row status table as they were.

Combine pass
~~~~~~~~~~~~

A combine is a re-pass of read 2's slot in which some rows come from the
retained slot (read 1). The sequencer requests it with ``start_combine`` and
``start_redo`` both set, the retained slot in ``start_src_slot``, the rows to
take in ``start_take``, the combined block's missing rows in
``start_missing`` and read 2's exact-at-arrival map in ``start_exact``. The
staged rows are copied first, as in any re-pass, and a staged row that
replaces its stored row wins over take. The rows taken are therefore
``start_take`` without the replaced rows and without the missing rows, and
``done_taken`` reports them with ``done``. A combine always runs its reads,
even when no staged row replaces a stored one.

In the reads, a taken row is read from the retained slot, both its buffer
words and its flag words, and goes into the column syndromes, the row
syndromes, the column flag maps and the flagged-byte count like any other
row. Each taken word is also put in a write queue of eight words and written
into read 2's slot through ``cmb_port``. A write waits for a cycle in which
the pass does not request read 2's macro at the word's slice, which is every
cycle in which the pass reads a taken row and every cycle after its slice
has ended. Each of read 2's buffer macros thus sees one access per row: a read
of its own word or the write of a taken one. Every buffer request of the read
phase, taken or not, goes out only when the queue has room for a word,
counting the reads in flight. The flag word that the pass reads for a taken
row in an even slice (word k in slice 2k) is copied into read 2's row flag
table through a queue of eight, in a cycle in which the pass reads no flag
word of read 2's slot, so each taken row gets six flag writes. Every flag read
of the pass likewise waits for room in that queue. The queues drain faster
than taken rows fill them, so these waits cost no cycle in the unit tests. The pass ends once both queues are empty.

.. list-table:: Combine port of the pass
   :header-rows: 1

   * - Signal
     - Rule
   * - ``cmb_port.req_valid``, ``req_slot``, ``req_slice``, ``req_row``,
       ``req_wdata``
     - Writes only (``req_write`` high), to read 2's slot, once for each word
       of each taken row. Low while ``buf_port`` requests the same slot and
       slice
   * - ``cmb_port.req_ready``
     - The buffer refuses the write when ingest or ``buf_port`` is on the same
       macro in that cycle

The retained slot is only read. The queues add no cycle while the pass keeps
reading, so a combine takes the time of a re-pass of the same slot and a few
cycles more when the last slice ends with taken rows. The allowance is 64
cycles. A pass that is not a combine never uses ``cmb_port`` and makes the
same buffer reads as before.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Target run
   * - Combine pass, every port ready, 0 to 243 rows taken
     - 2,944 cycles, the same as the re-pass of the slot
     - at most the re-pass plus 64 cycles
     - ``make test-unit-csyn``

The bound checker of the pass asserts that a combine never writes the
retained slot, reads it only at taken rows, never requests a macro of read 2
on both ports in one cycle, never reads and writes one slot's flag table in
one cycle, and writes every buffer word and flag word of every taken row
exactly once. A second bound checker, ``sam_csyn_take_checker``, watches the two
write queues. It asserts that the queued and reserved entries of each queue
never exceed its eight places, that every arriving word or flag word had a
place reserved, that no queue is pushed when full or popped when empty, that
the head of a waiting write keeps its address and data, and that both queues
are empty with nothing in flight when a pass starts and when it is done. The
valid of a waiting write may drop in a cycle with a clash, as the port rules
allow.

Yield to a first pass
~~~~~~~~~~~~~~~~~~~~~

The interface specification (Syndrome pass order) gives the rule. While a
re-pass or combine pass runs, ``start_ready`` is also high for a request
without ``start_redo`` as long as the pass is in its copy or neither its word
reads nor its flag reads have reached slice 10. The request is taken into a
waiting register (slot, bank and missing map), so the sequencer marks the
bank busy and moves its pass pointer as for any start. In a re-pass the word
reads and the flag reads wait for each other at the first row of every slice,
so neither runs a slice ahead. With a first pass waiting, both stop at the
first row of the next slice. A buffer request that is already waiting is
never withdrawn, so the stop may come one slice later for the word reads
when the pause meets a waiting request on row 0, and the flag reads then
follow to the same slice.

The hand-over takes one cycle once both sides have stopped, no word read is in
flight, both shadows have written their slice and the combine queues are
empty. In that cycle the phase, slot, bank, missing map, taken map, replaced
map, combine flag, next slice and flagged-byte count of the re-pass move to a
set of saved registers, and the first pass is loaded in their place and
starts as a plain pass, its bank's flags cleared. The copy, the combine
queues and the row syndrome sums are not touched: the copy is held, nothing
is queued and the row sums take words only while ``done_redo`` is set, which
is low during the first pass. In the cycle of the first pass's ``done`` the
saved registers move back and the word and flag reads restart at the first
row of the saved slice, the flag map unit with its saved count. A yield in
the copy stops the staging reads (one that is waiting completes), the copy's
buffer and flag writes and its end, and the copy goes on after the resume.
A first pass taken just before a re-pass ends, which can only happen in the
copy of an empty re-pass, starts from the waiting register once the unit is
idle.

The added logic is a 4-bit compare and a few gates on the request valid of
each side and one more source for the registers loaded at a start, all from
registers, so no new long path is made. The saved registers hold 797 bits,
three 256-bit maps and a 3-bit phase among them. The waiting register holds
262 bits, ``start_accum`` among them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Target run
   * - First pass offered to a re-pass with every port ready, cycles from
       its start to its first read
     - 2 in the copy, 174, 197 and 74 when offered at reads 100, 1,357 and
       2,504
     - one slice and its pipeline (296)
     - ``make test-unit-csyn``
   * - Combine pass with a yield, less the yielded cycles
     - 2,932, the same as the re-pass of the slot, at each of the three
       offers
     - at most the re-pass plus 64 cycles
     - ``make test-unit-csyn``
   * - Synthesis of sam_csyn with three banks and the yield, slow corner
     - 129,195 cells, worst setup slack +418.7 ps
     - no negative slack at 2,222 ps
     - ``make synth-unit-csyn``
   * - Synthesis of sam_seq with the pass-start order of the yield, slow
       corner
     - 61,794 cells, worst setup slack +94.9 ps (+270.3 ps with three banks
       before the yield, on a path from ingest's block number into the
       retained-read context that the change does not touch)
     - no negative slack at 2,222 ps
     - ``make synth-unit-seq``
   * - Block with four dead tracks behind a hold that ends about 600
       cycles before its last row: cycles from its pass being taken to its
       first read, and from its close to the end of half-iteration 2
     - 274 and 8,840 behind a re-pass of eight rewritten rows, 39 and 8,577
       behind a combine pass
     - one slice and its pipeline (296), and 10,000 (a target for two
       decode contexts)
     - ``make test-top-yieldrewrite``, ``make test-top-yieldcombine``

The bound checker of the pass asserts that a first pass in a yield never
requests the re-pass's slot or the retained slot, on the buffer or the flag
table, that no combine or flag write happens during it, that the hand-over
finds nothing in flight and that each yield is followed by one resume.

Hand-over of accumulated syndromes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A first pass started with ``start_accum`` takes the column syndromes that the
accumulators built at ingest instead of reading the slot. In its first cycle
the bank's nonzero and flagged column maps are cleared. ``accho.start`` follows
a cycle later with the slot, and from the cycle after that one slice of the
accumulator is read every 16 cycles. Each slice arrives the cycle after its
read and is loaded into the column shadow, which writes its 16 columns (15 in
slice 10) into the bank and sets the nonzero map as in a full pass. The reads
are spaced so that a slice reaches the shadow in the cycle in which the
previous one writes its last column. The shadow, its drain and the Horner
accumulators sit in ``sam_csyn_columns``, which either path loads, and the
accumulator reads in ``sam_csyn_hand``.

``accho.finish`` pulses in the cycle in which slice 10 arrives. The unit takes
the flag-word masks in that same cycle, because the accumulator can be taken
by another block from the next one. A hand-over never reads the buffer or the
row flag table. Since the flagged map was cleared, every column flag map of
the bank reads as zero until the sparse pass writes it.

Sparse pass
~~~~~~~~~~~

If the block has a missing row or a mask bit, ``sam_csyn_sparse`` starts at
``accho.finish``, while the shadow still writes slice 10. It runs two streams
side by side:

- Zero writes go to the buffer, eleven per missing row, one row after the
  other from the lowest. Nothing is read from the buffer.
- The flag words are visited in order, k = 0 to 5. Every row whose mask bit k
  is set and that is not missing is read once at word k. The 32 bits of each
  response are set at the row's place in 32 column maps of 256 bits, which
  are cleared at the start of each word. Once the last response of the word
  has arrived, the maps of slice 2k and of slice 2k+1 are written into the
  bank's flag macro if that slice holds a flag (16 writes, 15 for slice 10).
  A written map with a flag sets the flagged map. The upper half of word 5
  holds no slice and is dropped.

Every flag word is visited whatever FLAG_LIMIT and the erasure mask say. Flag
reads wait while ``wr_busy`` of the slot is high, as in a full pass. The pass
counts the bits of every response into ``done_flagged``. A row outside the
mask holds no flag in the word, so the count equals that of a full pass of
the same content. A full first pass writes nothing into the row status table,
and neither does the sparse pass. ``done`` follows once the shadow has written
its last column, the last zero write was accepted and the last map was
written, so no later reader of the slot meets a missing row before its zeros.

The sparse pass holds 8,192 flops of maps, 1,280 of masks (the rows of flag
words 1 to 5) and two instances of the sequencer's find-first-set scanner
(``sam_seq_ffs``), which also builds its erasure list. A scanner keeps its 256
rows as 16 groups of 16. It moves the lowest nonempty group into a word
register and gives the lowest row of that word from an output register, one
row per cycle in ascending order, so no search is wider than 16 bits and
every row that reaches a port comes from a register. One scanner is loaded
with the missing rows at the start and gives the next one after the eleventh
zero write of a row. The other is loaded with the rows of flag word 0 at the
start, and with those of the next word as soon as the current word has issued
its last read. The next word's reads still wait until its maps have been
cleared. A scanner gives its first row three cycles after its load, so the
first zero write and the first flag read come three cycles after the start,
and every later word finds its first row ready. The zero scanner's output
ready is the buffer's request ready, which arrives late in the cycle, so the
scanner forms its pop and refill for both values of the ready and selects
them by it last.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Target run
   * - Synthesis of sam_csyn with the accumulators, slow corner
     - 601,562 cells, 117,291.1 um2, worst setup slack +51.1 ps on the
       port path from ``rflag.wr_busy`` to ``rflag.wr_valid``, layout
       estimate missed by 25 ps, layout met (known issues, Layout and
       equivalence)
     - no negative slack at 2,222 ps
     - ``make synth-unit-csyn``
   * - Synthesis of the sparse pass alone, slow corner
     - 38,468 cells, 5,556.5 um2, worst setup slack +305.8 ps from the
       ``start`` port into the flag-word scanner
     - no negative slack at 2,222 ps
     - ``make synth-unit-csyn_sparse``

Yield to a hand-over
~~~~~~~~~~~~~~~~~~~~

A hand-over start is a first pass for the yield. The waiting register also
holds ``start_accum``, and a launch from it starts the hand-over in place of
the reads. The flag map unit of the re-pass stays paused through the
hand-over and the sparse pass, at the first row of the slice where it
stopped. The saved registers are the same as for a plain first pass, because
the hand-over changes only what a plain first pass changes (phase, slot,
bank and missing map, and the shadow, which is empty at the yield). The
sparse pass keeps its maps and counters to itself.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Target
     - Target run
   * - Hand-over with every port ready, no missing row and no flag, cycles
       from start to done
     - 179, from the stand-in and from the accumulators
     - 200
     - ``make test-unit-csyn``
   * - The same with 10 missing rows
     - 277
     - 310
     - ``make test-unit-csyn``
   * - The same with random flags (344 flag reads, every slice flagged)
     - 703
     - 720
     - ``make test-unit-csyn``
   * - The same with 8 missing rows and random flags (380 and 392 reads)
     - 739 from the stand-in, 751 from the accumulators
     - 844 and 856
     - ``make test-unit-csyn``
   * - The same with 5 missing rows, row 255 among them, and random flags
       (441 and 411 reads)
     - 800 from the stand-in, 770 from the accumulators
     - 872 and 842
     - ``make test-unit-csyn``
   * - The same with 3 missing rows and flags in single slices and in both
       slices of a word (81 reads each, 5 slices)
     - 341 from the stand-in and from the accumulators
     - 394
     - ``make test-unit-csyn``
   * - Hand-over offered to a re-pass, cycles from the offer to the start
     - 2 in the copy, 174, 197 and 74 when offered at reads 100, 1,357 and
       2,504
     - one slice and its pipeline (296)
     - ``make test-unit-csyn``

The targets are 200 cycles plus 11 per missing row, 1 per flag word read and
16 per slice with flags. The testbench feeds every block to the accumulators
as ingest sends its rows. In most cases a stand-in then overrides their sums
and masks with its own, which it changes outside their valid cycles, and the
last four cases take the accumulators' values unchanged. Each case also runs
a full pass of the same content into another bank and compares both banks
and both counts with the content. The testbench draws its port stalls and its
content from one random stream, also in cycles in which every port is ready,
so a change of timing in one case changes the content, and the flag reads, of
the cases after it.

The bound checker of the pass asserts that a hand-over never requests the
buffer or the row flag table, that nothing but a hand-over drives the
accumulator port, that a sparse pass only writes zeros into missing rows of
its slot, that it reads the row flag table only at arrived rows and words that
the mask taken at ``accho.finish`` names, that ``done`` comes only after every
zero write was accepted, and that a yield into a hand-over lasts until its
``done`` and resumes the re-pass once. The bound checker of
``sam_csyn_columns`` asserts that no slice reaches the shadow before the
previous one is written and that the two paths never load it together.

Flagged-byte count
~~~~~~~~~~~~~~~~~~

The pass counts the flag bits of the rows it reads, over all 175 columns, one
slice of a row per cycle and one cycle behind the maps. Missing rows count
nothing. The count fits 16 bits, since a block holds at most 44,800 flags.
``done_flagged`` is valid with ``done`` and holds until the next ``done``.
The store keeps the count of the last pass of each slot that rebuilt content,
so you can take ``done_flagged`` at every ``done``:

.. list-table:: Value of ``done_flagged``
   :header-rows: 1

   * - Pass
     - Value
   * - First pass
     - Flag bits of the arrived rows
   * - Re-pass that replaced rows
     - Flag bits of the arrived rows of the rebuilt content, each replaced row
       counted by its staged copy
   * - Re-pass that replaced no row
     - The value reported by the last pass of the same slot that rebuilt
       content, which is the block's first pass

The kept counts are cleared by reset.

Column jobs
~~~~~~~~~~~

A job reads the syndrome macro and the flag macro of the bank of its
context (``ctx.bank[req.ctx]``) at its column in the same cycle, and
``job.flags`` and ``job.ctx`` are valid with ``job.valid``, ``job.col`` and
``job.syn``. The syndromes are read only for a column in the
nonzero map and the flags only for a column in the flagged map, and the
others are returned as zero. The flagged map of a bank is cleared when a pass
of the bank starts its reads and is set for each column written with a
nonzero map, so a bank that no pass has filled since reset reads as
unflagged. Pass writes to a bank come first, then syndrome updates, then job
reads, and a job waits while either macro of its own bank is taken. Each
bank is judged alone, so a job of one context reads its bank in the cycle in
which an update of the other context writes the other bank. The request's
context only picks between two macro busy bits that are compared ahead of it.
The look-up of pending updates compares the bank of ``req.ctx``, so
``req.ctx`` and ``req.col`` both reach ``req.ready`` through it.

The read data go into a job FIFO of four entries (JOB_DEPTH). Its head entry
is held in a register and the other three in a store, so the solvers read
``job`` straight from flops and the store's read pointer only selects the next
head. An entry that arrives while the FIFO is empty, or while the only entry
leaves, is loaded into the head register at once. A job therefore leaves two
cycles after its request is taken. With the head register, the unit synthesis
of the store before the accumulators (``make synth-unit-csyn``, slow corner)
gave 127,319 cells and a worst setup slack of +453.8 ps, on a path inside the
syndrome pass.

Syndrome updates
~~~~~~~~~~~~~~~~

A row correction updates the column syndromes of the bank of its context
(``ctx.bank[row_corr.ctx]``) by a read-modify-write, and a column verdict
with ``ok`` clears the nonzero flag of its column in the bank of
``verdict.ctx``. One update path serves every bank, in the order in which it
takes the corrections, so updates of both contexts can be queued together.
Every stage of the path keeps the bank with its column, and a clear kills
only the updates of its own bank and column. A clear of one context in the
cycle in which an update of the same column of the other context is taken
leaves that update in place.

``pass.upd_busy[b]`` is high while any stage of the path holds an update of
bank b, including a killed read that still writes its zero. A clear takes
effect at the end of its own cycle and holds nothing after it. The
sequencer's pass boundary of a context reads only the bit of its own bank.
The read and write stages keep their bank's busy bit in flops of their own,
so that ``pass.upd_busy`` shares no logic with the bank selects of the macro
port, which drive more than 100 loads.

The path never waits for a macro, because no pass writes a bank in which a
context decodes. ``a_pass_bank`` in the store's checker asserts this.

Accumulators
~~~~~~~~~~~~

Two accumulators (NUM_ACC) in sam_csyn_acc form S_0 to S_31 of every column
while a block's rows arrive, so the block's first pass can be a hand-over of
about 180 cycles instead of a read of the whole slot. An accumulator holds one
block. Its syndromes are kept as 11 slices of 16 column vectors, 4,096 bits
each, with a valid bit per slice, and beside them the 6-bit flag-word mask of
each of the 256 rows. A take clears only the valid bits and the masks, and a
slice whose bit is clear reads as zero, so no sweep is needed and a block can
take an accumulator in the cycle after the previous block left it.

Each accumulator has a stage of eight rows (ACC_STAGE_ROWS), which holds the
row being collected and the accepted rows that wait to be added, with the
data and flags of each beat. A row's first beat takes the entry at the tail
of the stage. Its end with ``end_accept`` queues the entry, and an end
without it frees the entry again. A close drops a row that has not ended.
Beats and row numbers are written into the stage a cycle after they arrive,
which keeps the pool's decisions off the write enables. The adder takes a
row only in the cycle after its end, so the late write never shows. One adder serves both stages, one beat per
cycle. It reads a beat from the head of a stage, looks up the row's 31
locator powers X_r^j by table (all zero for row 255), multiplies the 16 bytes
by each of them in 496 general multipliers, and adds the 16 column vectors
into their slice by a read-modify-write in one cycle, with S_0 taking the
bytes themselves. The power tables and the multipliers have a register stage
each (sam_csyn_acc_term), so a slice is written three cycles after its beat
leaves the stage. The adder moves from slice 10 of one row to slice 0 of the
next without a gap. When both stages hold rows that may be added, it takes
rows from them in turn. While it adds a row, it also sets bit k of the row's
mask when any flag of slices 2k and 2k+1 is set.

An open with ``open_enable`` takes the lowest free accumulator. When neither
is free, the block waits on an accumulator whose block has closed and that no
other block waits on, the one whose block opened first if both qualify. Its rows go
into that accumulator's stage behind the rows of the closed block, which are
still added first, and the block takes the accumulator when the hand-over
ends. The adder skips a stage whose head row belongs to a waiting block, so
the other accumulator's rows are never held back.

.. list-table:: Fallbacks, one pulse of ``stat`` per block
   :header-rows: 1

   * - Cause
     - Event
     - Pulse
   * - Accumulation disabled
     - Open with ``open_enable`` low
     - ``acc_fb_disabled``
   * - No accumulator
     - Open that finds no free accumulator and none to wait on
     - ``acc_fb_none``
   * - Duplicate row
     - ``end_duplicate`` for an open accumulated block
     - ``acc_fb_dup``
   * - Stage overflow
     - A row's first beat that finds all eight entries queued, for the holder
       or for a waiting block
     - ``acc_fb_ovf``

A fallback drops the block's queued rows at once. The row that the adder has
started is finished, and the accumulator is free once its last slice is
written, at most 17 cycles after the fallback (``a_drain_bounded``). A block
that waits and falls back drops only its own rows. Note that a hand-over
that waits for a free bank shows as a stage overflow of the block that waits
on its accumulator.

The control reads the adder's accumulator from one flop per accumulator, not
from the register that selects the stage read and the sideband of every add.
It checks the overflow on a row count that follows each change of the tail at
a row end, and a duplicate end sets that count to 0, so the adder's pick of
its next row reaches a stage's tail only through the last select of a dropped
stage.

.. list-table:: Slot status on ``accho``
   :header-rows: 1

   * - Signal
     - High
   * - ``pending[s]``
     - From the open that took or waits on an accumulator, until the block
       falls back or has closed with its last accepted row written
   * - ``ready[s]``
     - From the end of ``pending[s]`` without a fallback until the hand-over
       of slot s starts

The pass unit pulses ``start`` with ``start_slot`` of a ready slot, reads
slice by slice with ``rd_valid`` and ``rd_slice``, and gets the 16 column
vectors on ``rd_data`` in the next cycle, with lane 15 of slice 10 at zero.
``mask`` shows the 256 masks of the block from the cycle of ``start`` until
``finish``. After ``finish`` the accumulator is free, or taken by its waiting
block. A hand-over read and an add never meet in one accumulator, because a
block is ready only after its last add and a waiting block adds only after
the take, so each accumulator needs one read port for both.

The storage is flops, one 4,096-bit register per slice behind an 11-to-1
read select, chosen by area as the table below shows. The adder reads and
writes a slice in every cycle, also at a row's wrap from slice 10 to slice 0
and between rows of the two accumulators, so single-port macros would need
two banks, as the encoder's column state has. Each stage entry is an array
of 11 beats of 144 bits in flops.

.. list-table:: Accumulator storage
   :header-rows: 1

   * - Choice
     - Area
     - Source
   * - Flops (built)
     - 76,583.9 um2, 444,672 cells of which 132,069 registers, worst setup
       slack +160.5 ps at 2,222 ps (slow corner), 58 ps to spare by the
       layout estimate
     - ``make synth-unit-csyn_acc``
   * - Macros, estimate
     - about 81,000 um2, 92,000 um2 with the placement halo
     - the macro size in the platform's LEF files and the flop build's cell
       list, as below

The macro estimate takes 32 macros of 64 x 256 (fakeram7_64x256, 33.25 um x
46.8 um, 1,556.1 um2 each) in two banks of 16 for even and odd slices, as the
encoder's column state has, with both accumulators in 22 of the 64 words.
That is 49,795 um2 of macros, or 60,550 um2 with the 2 um halo of the layout
configuration. Around them stays the flop build less its 90,112 slice
registers (26,277 um2 of DFFHQNx1) and their write enables, 11-to-1 selects
and adding XORs, which the cell list puts at about 19,000 um2 (mostly the
OAI22, AO32 and XOR2 cells). That leaves about 31,300 um2 of stages, term
unit, masks and pool. The macro build would also need a bypass for a row's
wrap from slice 10 to slice 0, where a read and a write fall into the same
bank, which the estimate leaves out. The accumulators were synthesized alone
through the synthesis script of the units, and their longest path runs
through a multiplier of the term unit.

Write path
----------

The encoder takes host beats only in write mode. It packs 173 user bytes into
each data row and computes the two C1 parity bytes as the row's beats pass.
Every beat also updates the C2 column state, the 31-byte remainder and the
running XOR of each column, which is read and written one 16-column slice per
beat. After row 223 the encoder sends the 31 parity rows and the extension row
from that state, which then starts from zero for the next block. One bubble
cycle per row keeps a read and a write off one macro at the wrap from slice 10
to slice 0, so a block leaves in 3,072 cycles.

The formatter sends each row on ``wr`` and writes it into the block's slot
through the buffer's ingest port, which nothing else uses in write mode. Each
beat's write request leaves a register in the cycle after the beat is taken.
The buffer never refuses its ingest port, so the register needs no ready, and
a write still in it keeps the formatter busy. A block takes the lowest free
slot at its first row, and the encoder waits there while no slot is free.
Verify rows are framed and checked like read rows. An exact row is marked in
the slot's verified map, and a bad row enters the rewrite queue. At each row
boundary the head of the queue goes out ahead of the next new row, read back
from the slot through the drain port and flagged as a rewrite. A verify window
closes on a verify row of a block started two or more blocks later and on
VFY_TIMEOUT. Each slot keeps a four-bit start count for the first of these,
because block numbers can jump at a write to WR_BLOCK. A close marks every row
that is neither verified nor queued as queued in one cycle and copies those
rows into the slot's pending map. A walk of 16 rows a step then counts and
pushes them, one per cycle in which no verify row is judged, so a lost verify
row is rewritten rather than waited for. A block is done when all 256 rows are
verified. It is flagged for full rewrite on a full queue, at a row's retry
limit or at DEADLINE, and its queue entries are then purged. Descriptors go to
the drain in block order with no data, and each slot is freed at its hand-off.

A bad verify row sets its bit in the slot's queued map whether or not the bit
is already set, because setting a set bit changes nothing. The queued bit
read by the registered verify row then only decides whether the row is
counted and pushed, and its 256-row select is not on the path into the map.
A block start clears the map of a free slot only, and a bad verify row needs
a held slot, so the two never meet in one cycle. The unit synthesis
(``make synth-unit-fmt``, slow corner) gives 48,194 cells and a worst setup
slack of +115.8 ps, from the output queue's read pointer to ``wr_tuser``.

Two muxes give the shared ports to the mode in force: sam_bufport_mux on the
buffer's ingest and drain ports, and sam_desc_mux on the drain's descriptor
input. The side that is not selected sees no ready, response or slot release,
and bound assertions check that it never requests. The registers change the
mode only once the path being left is idle (for read mode every slot free and
no block open in ingest, for write mode no written block held and no partial
block in the encoder), so no request or response is in flight at a switch.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Stage
     - Rate
     - Worst case per block
   * - Syndrome pass
     - 1 word per cycle
     - 2,816 cycles after the last row
   * - Column pass
     - 2 solvers of at most 40 cycles, Chien 16 cycles, 1 correction per cycle
     - about 5,700 cycles with four dead tracks (175 columns x 32 corrections)
   * - Row pass
     - 1 row per cycle
     - about 300 cycles
   * - Drain
     - 1 beat per cycle
     - 2,422 beats

Low power comes from the architecture. Columns and rows with zero syndromes
are skipped, passes after the first two touch only list entries, corrections
are byte writes, and the solver and Chien registers run on enables, so a clean
block costs two full-block buffer reads and no solver cycle.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Organisation
   * - Block buffer
     - 6 x 44,800 bytes
     - 66 macros of 256 x 128 (slot x slice)
   * - Column syndromes
     - 3 x 175 x 256 bits
     - one 256 x 256 macro per bank
   * - Column flag maps
     - 3 x 175 x 256 bits
     - one 256 x 256 macro per bank
   * - Row status
     - 6 x 256 x 16 bits
     - one 2,048 x 39 macro
   * - Descriptor queue
     - 16 x 1,024 bits
     - one 64 x 256 macro
   * - Finished descriptors, one per slot
     - 6 x 1,024 bits
     - one 64 x 256 macro in the sequencer
   * - Working row tables, one per context
     - 2 x 256 x 16 bits
     - flops
   * - Encoder column state
     - 175 x 32 bytes
     - 32 macros of 64 x 256, two banks of 16 (even and odd slices)
   * - Rewrite queue
     - 64 x 27 bits (slot, block, row)
     - flops
   * - Rows of a verify window close
     - 6 x 256 bits
     - flops
   * - Staging store
     - 64 x 176 bytes
     - four 256 x 128 macros, 16 entries each, 11 of 16 words used
   * - Staging flags
     - 64 x 6 x 32 bits
     - one 2,048 x 39 macro, 384 words used
   * - Row flag tables
     - 6 x 256 x 6 x 32 bits
     - six 2,048 x 39 macros, one per slot, 1,536 words used
   * - Re-pass row syndromes
     - 256 x 16 bits
     - flops
   * - Combine write queues
     - 8 words of 128 bits, 8 flag words of 32 bits
     - flops

Every array over 4,096 bits sits behind the RAM wrapper, sam_ram_sp, which
maps it to an ASAP7 fakeram macro. The simulation models of the macros in
rtl/ram/models are the project's own: one parameterized model
(sam_ram_macro_model) behind a thin wrapper per macro, which keeps the macro's
name and pins for the layout. Their read data is defined only in the cycle
after a read.

Timing constraints
------------------

The design runs on one clock of 2,222 ps with 20 ps of uncertainty.
syn/constraints.sdc constrains the whole design and every unit alone, and the
units are laid out one at a time. Each signal between two units is given one
arrival time, counted from the clock edge at the registers. The receiving unit
takes it as its maximum input delay, and the driving unit must reach its port
100 ps before it, which leaves room for the top-level wire and the mode
multiplexers. The driver's share, the wire and the receiver's share of a
signal therefore add up to the period less the uncertainty, and a path that
passes through both layouts meets the clock. Inputs are driven by a BUFx2 cell
and outputs load 3 fF.

Every register of the design is taken to be clocked at the same time, and
every input may change 20 ps after the edge at the earliest, so an output holds
for 20 ps after the clock of the register that launches it. Synthesis and
placement, with an ideal clock, time the ports against a virtual clock at the
edge. Once the clock tree is built, syn/port_clocks.tcl counts each port's
delays from the clock of a register or macro at its other end, at each corner.
An input counts from the earliest register it reaches, and an output from the
latest register that launches it. A port keeps one reference, so its other
delay is moved by the widest gap to the port's other registers over both
corners, and an output reached from an input in the same cycle is moved further
where that path needs it. Every path through a port is then timed at least as
strictly as against its own register's clock, except where the timer credits
the path with a common part of the two clock paths. That happens where a
port's reference is the register at its other end, and the check is then
lenient by up to that clock's difference of late and early arrival. The delays are moved in a
hook after the clock tree step, whose own repair runs after them, and again in
the signoff timing of every layout and in the re-timing of a finished layout
(``make sta-unit-NAME``). A layout whose signoff timing has not moved them
fails.

The single reference costs margin where the clocks behind one port spread.
Such a port is checked pessimistically for setup into its earliest registers
and for hold into its latest, and an output fed by several inputs takes the
worst of their bounds (known issues, Port clocks from the clock trees).

Most signals arrive at 900 ps, because the units do more logic behind their
inputs than in front of their outputs. When a unit computes an output from an
input in the same cycle, the output arrives later than the input by the logic
between them plus the 100 ps of wire, so such a chain steps through the units.

The buffer weighs every port's request against the others to form their
readies, which go back to the syndrome store, the drain and the formatter's
read port, and to steer every macro's address and write data. Ingest and the
formatter therefore send the ingest port's request from registers, and it
arrives early. The whole-design synthesis times such chains in one piece.

.. list-table:: Arrivals other than 900 ps
   :header-rows: 1

   * - Signal
     - Arrival (ps)
     - Reason
   * - ``rst_n``, ``cfg.*``, ``ctx.prio``
     - 600
     - Reach outputs through logic in several units
   * - ``ing_port.req_valid``, ``ing_port.req_slot``,
       ``ing_port.req_slice``, ``ing_port.req_row``
     - 600
     - Sent from registers in ingest and the formatter. The buffer weighs
       them into the other ports' readies and into every macro's address,
       which takes about 1,400 ps from the slot
   * - ``syn_port.req_wdata``
     - 800
     - Leaves the syndrome store's copy queue registers, and the buffer
       spreads it over all 66 macros in about 1,330 ps
   * - ``drain_port.req_ready``
     - 1,550
     - Weighs the requests of all three other buffer ports, and its clients
       have time to spare behind it
   * - ``wrow.ready``
     - 1,000
     - The formatter computes it from its own registers and from the reset,
       within about 160 ps
   * - Other ``wrow`` fields
     - 700
     - The formatter loads them into its buffer request and its issue
       pipeline
   * - Other ``req_ready``
     - 1,450
     - The buffer's arbitration takes up to 470 ps from a request, and ingest
       forms the row syndrome readies from the requests. The buffer takes
       ``ing_port.req_ready`` from the reset alone, and no client uses it in
       its logic
   * - ``slot.alloc_block``
     - 500
     - The sequencer turns it into the descriptor within about 1,000 ps
   * - ``slot.release_slot``
     - 400
     - Sent from a register and decoded across the slot's staging entries
   * - ``slot.release_valid``, ``slot.stage_block``
     - 500
     - Sent from registers and compared with the tags of every staging
       entry and the block of every late row
   * - ``slot.alloc``
     - 1,290
     - Leaves ingest at about 1,150 ps
   * - ``slot.closing``
     - 1,450
     - Leaves ingest at about 1,300 ps, from the row classification, and
       only sets the staging windows in the sequencer
   * - ``slot.close_*``
     - 1,100
     - Leave the walk's queue head in ingest at about 1,030 ps
   * - ``colreq.col``, ``colreq.ctx``
     - 650
     - Picked by the sequencer's arbiter within about 400 ps, and looked up
       in the syndrome store for its ready
   * - ``colreq.ready``
     - 1,400
     - The syndrome store computes it from ``colreq.col`` and the bank of
       ``colreq.ctx`` within about 420 ps, and the sequencer takes it into
       its arbiter and worklist in about 610 ps
   * - ``rflag.wr_busy``
     - 700
     - Formed in ingest from its registered flag write
   * - ``rflag.wr_valid``, ``rflag.rd_valid``
     - 1,050
     - The syndrome store computes them from ``rflag.wr_busy`` within about
       180 ps and from the reset within 330 ps
   * - ``pass.start_redo``, ``pass.start_ready``
     - 700, 1,000
     - The syndrome store computes the ready from the re-pass start within
       80 ps
   * - ``cmb_port.req_valid``, ``cmb_port.req_ready``
     - 1,000, 1,550
     - The combine port's request leaves the pass state at about 900 ps, and
       the buffer weighs it against the other ports
   * - ``rst_wr.req_ready``
     - 1,350
     - Ingest forms it from the row status read request about 260 ps after
       it, across its tall core
   * - Other ``rst_wr`` fields
     - 1,000
     - The row status writes of a pass leave the syndrome store at about
       960 ps
   * - ``slot.drop``
     - 1,150
     - Leaves ingest at about 1,000 ps
   * - ``slot.stage_open``
     - 1,000
     - The sequencer computes it from ``cfg.hold_cycles`` within 220 ps
   * - ``desc.desc``
     - 1,700
     - The sequencer computes it from the slot bus in the same cycle
   * - ``desc.ready``
     - 1,000
     - The drain computes it from the reset
   * - ``ctx.erase_map``
     - 800
     - Sent from a register and needed by the solver's start logic
   * - ``coljob.ctx``, ``rowjob.ctx``
     - 800
     - Sent from registers. The solvers' front stages select the context's
       erasure and flag settings by ``coljob.ctx``, and the row unit
       computes its ready from ``rowjob.ctx``
   * - ``row_corr_buf.ctx``, ``row_corr_syn.ctx``
     - 700
     - Sent from the row unit's result queue register. The sequencer's
       anchor update needs ``row_corr_syn.ctx``
   * - ``key.*``
     - 1,150
     - The solver computes the key from ``ctx.prio`` within about 310 ps
   * - ``stat.kes_active``, ``stat.chf_active``
     - 1,800
     - Follow a job or a key through the solver and the Chien search
   * - ``rflag.wr_ready``, ``rflag.rd_ready``, ``stage.rd_ready``
     - 1,250
     - Ingest computes them from the request's slot or index within 190 ps
   * - ``coljob.ready``, ``rowjob.ready``
     - 1,100
     - The solvers form ``coljob.ready`` from the reset and their idle
       cores, and the row unit computes ``rowjob.ready`` from
       ``rowjob.ctx`` within 80 ps
   * - ``rd_tready``, ``hin_tready``, ``vfy_tready``, ``pready``
     - 1,100
     - Computed from the reset in ingest, the encoder, the formatter and the
       register block

The constraints find a port's arrival by its name, and a name stands for one
signal at each of its ends. Where a unit names its port differently from the
other end, or gives one port name to two interfaces (``job`` of the syndrome
store and of the row unit, for example), the port is looked up under the name
of its signal. The buffer's clients take the buffer's port names, and every
other such port takes the name of its interface instance in sam_top.

.. list-table:: Ports looked up under their signal's name
   :header-rows: 1

   * - Signal
     - Ports
   * - ``ing_port``
     - ingest ``buf_port``, formatter ``buf_wr``
   * - ``drain_port``
     - formatter ``buf_rd``, drain ``buf_port``
   * - ``syn_port``
     - syndrome store ``buf_port``
   * - ``colreq``
     - syndrome store ``req``
   * - ``coljob``
     - syndrome store ``job``, solvers ``job``
   * - ``rowjob``, ``rowres``
     - row unit ``job``, ``res``
   * - ``acc_in``
     - ingest ``acc_out``
   * - ``col_corr_buf``
     - Chien-Forney ``corr_buf``, buffer ``col_corr``
   * - ``col_corr_row``
     - Chien-Forney ``corr_row``, row unit ``col_corr``, sequencer
       ``col_corr``
   * - ``row_corr_buf``
     - row unit ``corr_buf``, buffer ``row_corr``
   * - ``row_corr_syn``
     - row unit ``corr_syn``, syndrome store ``row_corr``, sequencer
       ``row_corr``
