Verification
============

Samarinda-ECC is verified against one transaction-level reference model, a C
library in ``dv/model`` that encodes blocks, applies channel errors, replays the
dead-track detector and decodes by the rules of the algorithm specification.
The model and every test are written from the specification. The top-level
testbench in ``dv/tb`` drives ``sam_top`` through its ports, calls the model
over DPI-C and checks every block against it: content, h, post-processing
rounds, flags and the per-codeword maps of the descriptor. Twelve units, the
column decoder as a whole and the model bindings also have testbenches of their
own in ``dv/unit``. Expected values always come from the model or from an
independent implementation in the testbench, never from the design.

Top-level testbench
-------------------

The stimulus builds each block in the model, spoils it with the channel of the
test and schedules its rows with track skew, duplicates, late rows and
malformed rows. A test that asks for byte flags also gets the detector's flags
from the channel model: bursts of multi-bit byte errors, most of them flagged,
false flags on good bytes, and the directed patterns of the flag tests below. The driver sends the rows on ``rd`` at line rate or at the
rate of the test and never waits for TREADY. It puts each beat's flags in
TUSER bits [45:30] and sets random flags on lanes outside TKEEP (lane 15 of
beat 10 and the beats past a long row's end), which ingest must ignore. A
monitor rebuilds each row and its 175 flags by the well-formed rules and feeds an ingest reference that opens and closes blocks by
the block-number rules, freezes the erasure mask and reports rows to the
model's dead-track detector in stream order.

Each descriptor on ``sts`` is matched to the next opened block. The scoreboard
decodes that block in the model with the frozen mask, the cap and the vote
threshold of its time, the flags of the rows' kept copies and the FLAG_LIMIT in
force when the probe saw the decode start, and with ``stop_h`` set to the
reported h when the block was ended early. The testbench keeps every
FLAG_LIMIT write with its cycle, so a re-decode takes the value at its own
start. It then compares the following.

.. list-table::
   :header-rows: 1

   * - Check
     - Reference
   * - Descriptor, all 16 beats, the flagged-byte count and the dropped-column
       count included
     - Model decode and the ingest reference (mask, missing rows, kept copies
       and their flags)
   * - Host data, 2,422 beats
     - Model user bytes after the decode
   * - Buffer words read by the syndrome pass, and zero fills of missing rows
     - Received rows
   * - Buffer words read by the drain, rows 0 to 223
     - Model bytes after the decode
   * - Row syndromes loaded from the row status table
     - Received rows
   * - Column syndromes of the first column pass
     - Received block
   * - Nonzero row and column syndromes at the end of the decode
     - Model row and column failing maps
   * - Bytes corrected by rows and by columns, per block
     - Model counts (``sm_row_corrections``, ``sm_col_corrections``)
   * - Status record pushed into the block-status queue
     - Descriptor beats 0 and 1
   * - Open order and slot or drop outcome inside ingest
     - Ingest reference
   * - Late rows staged, rows replaced, re-decode and its descriptor
     - Staging rule replayed on the late rows, model re-decode (``sm_redecode``)
       with the staged copies' flags
   * - RETAINED on every descriptor, RETAIN_STATUS, the four retention
       counters
     - Retention reference (see Two reads of one block)
   * - Combined block: content, h, flags, taken-row count and descriptor
     - Model combine (``sm_combine``) of the re-read and the retained read
   * - PREEMPT, and the end of a hold by the rule of two free slots
     - Free slots counted by the retention reference
   * - Combine pass request and combine pass length
     - Combine budgets of the interface specification, the first pass of the
       same slot
   * - No column with zero syndromes sent to a solver in a first column pass
       (tests with flags)
     - Column jobs seen by the probe
   * - Erasure choice of each solver for every column job: no flag outside E,
       or E and F_c below, at or above FLAG_LIMIT, with the erasure count, the
       dropped bit, flags inside E and the extension row flagged
     - Model flag rule for that column (``sm_col_flag_choice``) with the E,
       flags and FLAG_LIMIT of the model's decode of the same content
   * - Held column and row syndromes at every pass start and decode end
     - Syndromes recomputed from the buffer macros
   * - Slot of every buffer correction at the buffer's intake, at its bank
       queue and at its macro write
     - Block in the decoder when the correction's job was issued
       (``sam_corr_slot_checker``)

A passive probe bound into ``sam_top`` (``sam_tb_probe``) watches the internal
interfaces that these checks need. It also keeps a cycle-by-cycle shadow of
IRQ_STATUS, IRQ_EN and the block-status queue from the status events and the
APB transfers. Every read of IRQ_STATUS, IRQ_EN, STATUS (queue level),
BSQ_DATA0 to BSQ_DATA3 and CNT_QUEUE_OVF is compared with the shadow, and so is
``irq`` in every cycle. At the end of a test the counters, DEAD_TRACKS, STATUS,
IRQ_STATUS and the queue are read and checked, and STATS_CLR must clear every
counter. CNT_FLAGGED and CNT_FLAG_DROP are checked against the sums of the
model's counts over the scored blocks, and a test with flags and ``+regs``
also checks the FLAG_LIMIT write rules (a write of 32 or more stores 31, bits
[7:0] are written).

A second module bound into ``sam_kes``, once for each solver
(``sam_tb_front_cover``), records the front stage's erasure choice for every
column job with the decode in progress: the column, whether the job's flags
add rows to E and how the union compares with FLAG_LIMIT, the count and
dropped bit handed to the core, and whether the flags touch rows of E or the
extension row. Once the model has decoded the same content, the scoreboard
compares every choice of that decode with the model's rule for the column,
the first decode and a re-decode each with its own. A choice made while no
decode is active fails the test, and so does a test whose recorded choices
are not all compared, apart from those of decodes that a reset dropped. This
catches choices of a decode that no descriptor was paired with. The rows that the front stage then feeds to
its core are not compared here. The ``kes_front`` proof covers them, and a
wrong row shows as a mismatch of the corrections and maps.

Late rows are kept with their block. When a block is scored, the
scoreboard replays the staging rule of the interface specification on them:
the window ends at the ingest, flush and mode events of the ingest reference,
at the first decode's end when it was clean or early, and otherwise at HOLD
cycles after that end or when fewer than two slots are free, whichever comes
first. The rows staged in time go into the model, which then decodes the block
again from its first-decode content with the non-exact rows replaced. The
decode ends and free slots come from the probe, so a row that arrives within a
few cycles of the window's end can be judged either way, and the tests keep
their rows clear of it. The staging store's 64 rows are counted over the
blocks already scored.

Long-decode blocks
~~~~~~~~~~~~~~~~~~

A block that needs many half-iterations is built by ``sm_ch_long_decode`` in
the channel model as a staircase of L chain columns at eps = 0. Chain column k
holds 16 errors of three or more bits and one single-bit error in its link
row, one error more than the column code corrects, so the first column pass
fails on it. The link row of column k also holds one of the heavy errors of
column k - 1. The first row pass corrects link row 0, and from then on each
column pass decodes the next chain column and each row pass corrects the link
row that this column has just cleaned. A heavy error left alone in a row is
located but refused by the two-bit filter. A row that still holds two or more
errors must never be corrected, so the heavy values of each row are drawn
again until no such state of the row locates a chain column with a value that
passes the filter. The block ends clean without post-processing at
h = 2 L + 2, after L row corrections and 16 L column corrections. The function
decodes a copy in the model and returns 0, which stops the test, when the
pattern does not end that way. A self-test in ``make model-check`` builds 16
such blocks of 1 to 170 links.

The staircase needs a column check, and at eps = 32 none is left, so a long
block must be decoded with an empty mask. The function therefore keeps its
errors off a set of avoided tracks and off a number of rows of every other
track (``+long_exact``, default 1), and the dead-track detector declares no
track dead on a long block. The stream passes its dead tracks as the avoided
ones. With ``+dtd_window=8`` a window holds one block's rows of a track, so
the detector takes those tracks back on the long block, and the next block has
its four tracks dead again. With the default window of 32 rows the long block
would keep the mask of the blocks before it and be decoded at eps = 32, which
was not run.

``+long_every=N`` makes every Nth stream entry from ``+long_offset`` (default 1)
a long-decode block of ``+long_links`` links (default 150). Nothing else of the
test's channel is applied to it. One link costs about 137 cycles of decode on
the single-context design, from the ``longdec`` test run at 20, 80, 110 and
150 links (5,675, 13,855, 17,956 and 23,417 cycles), and the default
of 150 links decodes in 23,417 cycles from the start of the first pass to the
end, 1.34 block periods, at h = 302 (``make test-top-longdec``). This stays below
DEADLINE (34,880 cycles from the first pass) and below 29,000 cycles counted
from the end of the syndrome pass, as the two-context design counts it.

The probe's decode start is the decoder's take, and an idle decoder takes a
block at the start of its syndrome pass, 2,794 to 2,827 cycles before the pass
ends in ``make test-top-deadwait``. The decode
lengths above therefore include the syndrome pass, and a block's wait for the
decoder is counted as 0 when it was taken before its pass ended.

``+long_count=N`` keeps only the first N long-decode blocks of the stream.
``+long_erased=MASK`` builds them with ``sm_ch_long_decode_erased``, which
overwrites every row of the given tracks with random bytes, so that the block
is decoded at eps = 8 per track. The tracks must be among the dead tracks of
the stream, so the detector declares them dead on the long block and the
other dead tracks live. A chain column then holds (32 - eps) / 2 heavy errors,
and each link also fills the erased rows and puts them on the row list. The
erased bytes of the chain columns are heavy and drawn from the last link back,
so that no state of an erased row is miscorrected by a row solve. At eps = 16
a link costs about 16 cycles more than at eps = 0, and 172 links decoded in
26,379 cycles from the end of the syndrome pass in ``make test-top-deadchain``
when the decoder had one context. With two contexts the long-decode blocks of
that test share the engines with the blocks beside them and end by DEADLINE
(Target measurements).
The staircase is bounded by the 175 columns and by CAP, since h = 2 L + 2, so
no long-decode block decodes past DEADLINE = 29,000 alone. A one-block run of
``longdec`` with ``+long_links=174 +long_erased=00002004
+dead_tracks=10022004 +dtd_window=8`` took 29,441 cycles from the take, about
26,600 from the end of the syndrome pass. At eps = 24 (``+long_erased=00022004``)
the construction was refused for 172 and 174 links.

Two decode contexts
~~~~~~~~~~~~~~~~~~~

The probe follows each context on its own. A context is bound to a block at
``u_seq.dec_take`` with ``u_seq.dec_take_ctx``, and its decode is followed
from the cycle in which ``ctx.active`` of that context rises, a few cycles
later, to the cycle in which it falls, when the block's record has been
written. The slot and bank of a context are taken from the cycles in which it
is active, because the fields may change in the cycle after its end. Column
requests, column jobs and row jobs are counted to the decode of their ``ctx``
tag, and the end of half-iteration 2 is the cycle in which ``u_seq.ctx_h`` of
the context reaches 2.

The syndrome invariant is checked per context. A check is armed when the
context becomes active and at every change of its h, and it is taken at the
context's next column request or row job, from the context's bank and its own
working row table (``u_row.g_table[c]``). The check at the decode end is taken
in the cycle in which the context falls. Each check then waits until its own
slot has settled: the buffer holds no correction for the slot, no correction
of the slot is offered to the buffer and the update path of the bank is idle,
for three cycles. The other context's corrections may go on meanwhile.

Buffer corrections may trail a decode end and reach the buffer while the
context already decodes the next block, so the bytes corrected by rows and by
columns are counted per slot, from the two correction streams into the
buffer, to the decode that holds the slot. The sequencer's own counts are
still summed and compared with the model at the end. A solver's erasure
choice is paired with the column job of the same column in order, and it
belongs to the decode of that job's slot. An early end (PREEMPT or DEADLINE)
belongs to a decode that ended within the last two cycles, else to the oldest
block still decoding. The retention reference predicts preemption of the
decode that holds the oldest slot-holding block, in either context.

The scoreboard matches descriptors to blocks in block order, whatever the
order and interleaving of the decodes, because each decode is kept under its
block number. The model's decode of a block does not change. Each test
reports one line of figures for the contexts.

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured as
   * - Last row to h = 2
     - From the block's last row on ``rd`` to the cycle in which its
       context's h reaches 2, first decodes only
   * - Wait for a context
     - From the end of the block's syndrome pass to its binding, 0 when it
       was bound before the pass ended
   * - Takes beside a busy context
     - Bindings while the other context was busy, from its own binding to
       its end, compared with CNT_OVERLAP at the end of every test. A
       context is free from the cycle in which its end is seen, so a take in
       that cycle does not count
   * - Decode ends of both contexts within two cycles
     - Two context ends at most two cycles apart. Two ends in one cycle write
       their records one after the other, so this is the nearest view of them
       from the top level
   * - Younger blocks ending first
     - A decode end while an older block, by close, still decodes in the
       other context
   * - Contexts taken while corrections trailed
     - A binding while the buffer still held corrections for the slot of the
       context's previous block

The streams that need one context (``concurrent1``, ``deadwait`` and the first
five blocks of ``ctxreuse``) write DECODE.CONTEXTS with the firmware step
``decode=N``, for example ``+fw=0:decode=1``.

Syndrome accumulation
~~~~~~~~~~~~~~~~~~~~~

Every test runs with ACCUM.ENABLE at its reset value of 1 unless it says
otherwise, so the existing streams take the hand-over and the sparse pass
wherever the design can accumulate. ``+accum=N`` writes ACCUM before the
stream, and the firmware step ``accum=N`` writes it before the rows of a
stream entry, for example ``+fw=2:accum=0``.

At the end of every test CNT_ACCUM must equal the number of read descriptors
with ACCUMULATED that the host port saw since the last reset. A test can also
bound each counter with ``+acc_count``, ``+acc_disabled``, ``+acc_none``,
``+acc_dup`` and ``+acc_ovf``, given as one value or as ``LOW:HIGH``. The
disabled and duplicate causes follow from the stream, so their bounds are
exact. The NONE and overflow causes depend on how fast earlier blocks leave
the accumulators, so a test that aims at one of them gives a range from 1,
and a test at line rate whose purpose needs accumulation bounds them at 0.
Each test prints the counters beside the first column job figure.

The stimulus has four knobs for the cases of the accumulators:

.. list-table::
   :header-rows: 1

   * - Knob
     - Stimulus
   * - ``+dup_at=ENTRY:ROW:KIND``
     - A second copy of the row. Kind 0 is an exact copy after the row, 1 a
       malformed copy after it, and 2 a well-formed copy with other bytes
       before it
   * - ``+interleave_at=ENTRIES``
     - Rows 128 to 255 of the entry go beside the same rows of the next
       entry, each one first. With row 255 of the next entry missing, the
       first row of the entry after that arrives right behind the entry's
       last row
   * - ``+reverse_at=ENTRIES``
     - The rows of the entry arrive from row 255 down to row 0
   * - ``+bank_flags``
     - Even entries carry flags on rows 96 to 111 over slices 2 and 3 with
       errors in row 100. Odd entries have rows 0 to 23 missing and four
       errors in column 45, which a stale flag on row 100 would push past
       the column code

With ``+regs`` the reset test also checks that ACCUM resets to 1, keeps bit 0
of a write under PSTRB, that the five counters reset to 0, ignore writes and
clear with STATS_CLR, that CNT_ACC_FB_OVF at 0x0F0 answers without PSLVERR,
and that 0x0F4 answers with it. A mid-traffic reset reads ACCUM and the five
counters back at their reset values, and ``+first_accum`` makes ACCUM the
access in the first cycle after the reset, ahead of the ID read.

Two reads of one block
~~~~~~~~~~~~~~~~~~~~~~

The model keeps, with every decoded block, its erasure mask and the record
that the rank rule reads: the arrival state and exact bit of each row and its
syndromes at the end of the last decode, with h. ``sm_rank`` gives the rank of
a row's copy, ``sm_combine`` forms the combined block in the re-read's handle
from the re-read (with its staged rows) and the retained read, and decodes it
from a clear state. ``sm_source`` tells where each combined row came from and
``sm_taken`` counts the rows taken from the retained read. ``sm_block_reread``
gives a fresh read of a written block on a clean channel. The self-test
(``make model-check``) checks the rank of each kind of copy, the tie to the
re-read, staged rows, exact bits and flags of the chosen copies, the mask of
both reads, a combined block combined again, and eight blocks with five dead
tracks in each read, two in both, where each read fails alone and every
combined block ends clean.

A test can read a block again. ``+reread=ENTRY:SOURCE`` makes a stream entry a
new read of an earlier entry's block, with the same number and the same
written data but a channel of its own, and ``+pairs`` makes every odd entry a
re-read of the entry before it. The dead tracks of a re-read come from
``+reread_dead``, and ``+dead_at=ENTRY:MASK`` sets them for any one entry.
``+malformed_at`` and ``+flip2_at`` put a malformed row or a row with two
flipped bits into a chosen entry. Firmware steps run over APB before the rows
of an entry, given as ``+fw=ENTRY:STEP`` (``+pair_fw`` before every re-read
and ``+first_fw`` before every later first read of a paired stream). Entry
``blocks`` runs after the last entry.

.. list-table:: Firmware steps
   :header-rows: 1

   * - Step
     - Action
   * - ``flush``, ``arm``, ``release``
     - CTRL.FLUSH, CTRL.RETAIN_ARM or CTRL.RETAIN_RELEASE written as 1
   * - ``armrelease``
     - CTRL.RETAIN_ARM and CTRL.RETAIN_RELEASE written as 1 in one write
   * - ``retain=V``, ``deadline=V``, ``hold=V``
     - RETAIN, DEADLINE or HOLD written
   * - ``wait``, ``wait=ENTRY``, ``waitfree``
     - RETAIN_STATUS polled until a block (the block of the entry) is
       retained, or until none is. With RETAIN.ENABLE 0, ``wait`` waits for
       the end of the block's first decode, so that the block ends as it does
       with retention on
   * - ``combining``
     - RETAIN_STATUS polled back to back until COMBINING is set, so that the
       next step falls inside the combine pass
   * - ``drain``
     - Wait until every opened block has its descriptor
   * - ``idle``
     - STATUS polled until IDLE, then STATUS and RETAIN_STATUS checked
   * - ``mode``
     - Write mode asked for, awaited, and read mode back
   * - ``open=N``
     - N blocks opened by their row 0 alone, numbered on from the newest
   * - ``stall=N``, ``gap=N``, ``reset``
     - Host stall of N cycles, a pause, a reset with an access and a row beat
       in the first cycle after it

Every read is a block of the model of its own, and ingest's close takes the
reads of one number in stream order. Read 1 of a combine test must set FAILED
or REREAD to be retained. Most combine tests end read 1 at a small DEADLINE,
or leave it undecoded, and write DEADLINE to 34,880 before the re-read, so that
read 1 fails whatever its channel. ``combineplain`` lets read 1 fail its
decode on the channel alone.
With ``+stream_rand`` the stimulus draws from a random source of its own, so
two runs of one stream with other register settings see the same blocks.

The retention reference (``sam_tb_retain.svh``) follows the retention rules
cycle by cycle from the probe's slot openings and drops, decode ends, pass
ends, drain hand-offs and free-slot count, and from the APB writes of CTRL and
RETAIN. It keeps which block is retained, its slot, whether it is armed, every
re-read of the armed copy in open order and every release cause, and it counts
CNT_RETAINED, CNT_COMBINED, CNT_COMBINED_CLEAN and CNT_RETAIN_FREED. Each
release cause acts in the cycle the interface specification gives, and only
the combine's ownership of the slot, from the decision to the end of the
combine pass, makes the reference ignore them. CTRL.RETAIN_ARM,
CTRL.RETAIN_RELEASE and CTRL.FLUSH act at the end of the cycle after their
access phase, a release wins over an arming of the same write, and RETAINED
is predicted for every hand-off after the releases of the same cycle. Where a
RETAIN or MODE write ends in the cycle of a hand-off, the specification leaves
the order open and the descriptor's own RETAINED is taken. Every read of
RETAIN_STATUS is compared with the word that the reference held in the read's
setup phase. A change by a CTRL command must show at exactly that lag, and a
change by the sequencer's own events can show up to two cycles later.

The reference also watches ``sts`` for the retained block's own descriptor,
because the retained slot drains like any other slot until that descriptor has
been sent. From then on STATUS must count the slot as free, within four cycles
of the last beat. The probe gives the reference every opening with the slot
that the sequencer offers in that cycle, so a block that takes the retained
slot releases the copy in the cycle of its opening, ahead of any hand-off of
the same cycle. Such a take before the descriptor has been sent or during a
combine fails the test, and the block must then close in the retained slot.
STATUS showing no free slot after the send while a block is retained, with no
opening in the eight cycles before, also fails the test. Any decode of a
re-read that ends clean frees the copy at its end.

In read mode the free-slot count of STATUS is also compared in every cycle
with the slots held, counted from each opening with a slot to the last beat of
that block's descriptor on ``sts``, the retained block's included, and with
the retained slot counted as held from the combine decision to the end of the
combine pass. A cycle is compared only when none of these events came in the
eight cycles before it. After a mode change or a write-mode descriptor the
comparison stops for the rest of the test.

The reference also counts the free slots as the preemption rule and the hold
rule see them. A second bound tap (``sam_tb_pass_tap``) gives it the start
and end of every decode with its h, PREEMPT, and the starts, buffer requests
and ends of the syndrome pass engine. A slot is held from the opening of its block to the last beat
of that block's descriptor, and the retained slot is free once its descriptor
has been sent, until a combine takes it. A block that opens with a slot and
brings the count to zero has taken the last free slot, whether it took the
retained slot or another one. When no block that opened before the decoding
block still holds a slot, the reference then predicts a preemption of that
decode. PREEMPT without a prediction fails the test. A predicted decode that
ends without PREEMPT or DEADLINE fails the test when its h is more than one
above the h at the opening and no post-processing round ran, because the
early end is due at the next pass boundary. An opening within four cycles of
a descriptor's last beat or of the decode start, or within eight cycles of the
combine taking or freeing the retained slot, can be judged either way and is
not checked. The scoreboard takes the end of a hold by the two-free-slot rule
from the same count and notes any block for which STATUS shows that end more
than four cycles away. After a mode change it takes the STATUS count, because
write blocks take slots that the reference does not see. Note that a block
that takes the retained slot never ends a hold itself, because the retained
slot was then the only free slot and the hold had already ended when the
last other slot was taken.

The combine decision is predicted. A bound tap (``sam_tb_retain_tap.sv``)
gives the reference the cycle of the sequencer's decision and its outcome.
In that cycle the reference requires a re-read of the armed copy at the head
of block order whose first decode ended failed and not early, that was not
decided before and whose staging window has closed. It predicts a combine
when the copy is still armed after the releases of the cycle and a slot other
than the retained one is free after the openings of the cycle, and fails the
test when the sequencer chose otherwise. A descriptor sent in the last four
cycles may not have freed its slot in STATUS yet, and only then is the
sequencer's outcome taken, and counted in the test's summary line. COMBINED
must match the prediction both ways, and a RETAIN_STATUS read that showed
COMBINING requires COMBINED. Where a test fixes the slots,
``+combine_expect=ENTRY:V`` also checks the decision itself.

For a COMBINED descriptor the scoreboard decodes the re-read alone in the
model, stages its rewritten rows by the staging rule, and calls
``sm_combine`` with the retained read kept from its own scoring. The
descriptor (mask of both reads, missing rows, REPLACED, the taken-row count,
h, flags and maps), the host data and the drain words are then checked
against the combined block. The combine pass is checked like a re-pass:
rows kept from the re-read are read once, missing rows are written once as
zeros, and staged rows are written once. A row taken from the retained copy
may be written through the buffer's combine port, which the probe does not
see, so it is only checked to be written and read at most once, and its data
where it is read. Reads of a slot whose descriptor has been handed to the
drain are the combine's reads of the retained copy. They are counted apart,
because the retained block's own pass is checked only when its descriptor
reaches the host, which a stalled host can delay past the combine. The
probe's replaced-row map is not compared for a combined block.

Both combine budgets of the interface specification are checked in every
test that combines, from the pass engine that the second tap follows. The
sequencer must request the combine pass within 256
cycles of the combine decision, which bounds the source map. The reads of the
combine pass, timed from its first buffer read to its end and net of the
cycles in which the buffer refused a request, may take at most 64 cycles more
than the reads of the first pass of the same slot in the same run, which read
that slot whole. The cycles before the first read, in which a re-pass copies
its staged rows, are left out on both sides and reported in the summary line.

When the combine pass yields to a first pass, the tap leaves out the cycles
that the specification excludes. They are counted from the cycle after the
combine pass's last accepted buffer request before the hand-over (``launch``
with ``yield_go``) to the cycle after the first pass ends (``done`` without
``done_redo``), as the ``csyn`` unit test counts them. Buffer requests from
the hand-over to that end belong to the first pass, and one to the combine's
slot or the retained slot fails the test. A pass end is matched to the oldest
pass of its own kind, because the first pass ends before the combine pass
that yielded to it. In ``make test-top-yieldcombine`` the combine pass yields
once for 2,853 cycles, and its reads then take 2,832 cycles net against 2,833
for the first pass of the slot. In ``make test-top-combinec2`` one combine
pass yields three times in its copy, before its first read, for 8,517 cycles
in all. Without them it takes 2,901 cycles from start to end, as the combine
passes without a yield do. A yield before any request of the pass is counted
from the cycle after its start or its last resume.

A combined block whose pass was not checked fails the test. The test also
reports the combine pass length less the yielded cycles, the number of
yields, the longest plain re-pass and the cycles
from the later of the window's close and the re-read's decode end to the
combine pass start. IRQ ERASE_OFF is expected when any
block was decoded with track erasures off, also the first decode of a re-read
that was then combined with a smaller mask.

The syndrome invariant is checked in every top-level test. At the first job
of each pass and at each decode end the probe copies the held syndromes of the
decoding block: the 175 column entries of its syndrome bank (zero where the
bank's nonzero flag is clear) and the 256 entries of the row unit's working
table. Once the buffer's correction queues have stayed empty for three
cycles, it reads the slot from the buffer macros, takes out the corrections
of the pass that followed the copy, recomputes every row and column syndrome
in the model (``sm_syn_compare``) and compares them. The syndromes recomputed
at the decode end also decide whether a block reported clean has every
syndrome zero. ``+no_syn_check`` turns the check off, to measure its cost.

Bound checkers run in every top-level test. ``dv/checkers`` holds the
AXI4-Stream rules on all six streams, the APB4 rules and the block invariants
(h within the cap, clean or failed, a clean block has no failing bit, an
anchored column is changed only after its release, no row of a four-track
block is row-decoded). The unit checkers of ``rtl/sam_checkers.f`` are built in
too, and a failing unit assertion stops the run. The row and drain checkers,
which have no bind of their own, are bound in ``dv/tb/sam_tb_bind.sv`` as in
their unit testbenches.

``sam_corr_slot_checker`` in ``rtl/top`` is bound into ``sam_top`` and follows
every buffer correction from its job to its macro write. At each column request
and row job it notes the slot that the job's context holds, in a table per
context and column or row. A correction taken by the buffer must carry the slot
noted for its own context and column or row, because the context may already
hold its next block while the corrections of the last one trail. The checker
then carries the slot itself through the skid registers and the bank queue in
the order the buffer takes them. Every macro write of a correction engine must
land on a word that an issued correction of that slot targets. The checker
also asserts that no port of the buffer touches a slot with a pending
correction and that a slot is freed only with nothing pending. The buffer's own
checkers assert that the per-slot counts never underflow, add up to the
entries and words held, and that a slot reported idle holds nothing past the
ports.

A checker must not depend on the start state of its own registers, and must
hold after a reset of one cycle. The AXI4-Stream checks that an output is low
in reset apply from the second clock edge with ``rst_n`` sampled low, because
the outputs hold only once the first edge has acted. An assertion that
compares a signal with its value one cycle earlier (``$past``, ``$changed``,
``$rose`` or ``$fell``) also requires the sampled ``rst_n`` high at this edge
and the one before. ``disable iff (!rst_n)`` alone is not enough, since the
testbench raises ``rst_n`` at the edge that ends reset, and after a one-cycle
reset the earlier sample was taken before reset acted.

Syndrome accumulation
~~~~~~~~~~~~~~~~~~~~~

The model predicts the accumulation outcome of each block from what ingest's
reference saw: ACCUM.ENABLE at the open, which the testbench takes from the
register writes it observes on the APB port, and a row number that arrived
twice in the block, well-formed or not. A block that falls back on either
cause must have ACCUMULATED clear, and so must every drop record. A block that
the model lets accumulate may still fall back because no accumulator was free
or its stage filled, and the scoreboard counts such a block as a timing
fallback. Every other descriptor field and every drained byte is checked
against the model as before, whichever path the block took.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - ACCUMULATED
     - Clear on a block with ACCUM.ENABLE 0 at its open, on a block with a
       duplicate row and on every drop record
   * - Counters at the end of every test
     - CNT_ACCUM, CNT_ACC_FB_DISABLED and CNT_ACC_FB_DUP equal the model's
       counts, and CNT_ACC_FB_NONE plus CNT_ACC_FB_OVF equals the timing
       fallbacks. ``+acc_timing_fallbacks=N`` requires exactly N timing
       fallbacks, and the line-rate streams require none
   * - Missing rows in the buffer
     - At the first job of a block's first decode, every row that had not
       arrived well-formed at the close reads zero in all 11 slices of the
       slot. When a combine pass ran before that decode, the missing rows are
       those of the combined block by the rank rule (both copies ranked 0 or
       1)
   * - Column flag maps
     - The flag map of each column job of a first decode's first column pass
       equals the flags of the kept copies of the arrived rows. Columns with no
       job are not seen, because the store's flag macro is not read by the
       probe
   * - Syndrome words
     - The sparse pass of an accumulated block reads no buffer word and
       writes each missing row once, with zeros
   * - First column job
     - With ``+acc_rule``, an accumulated block's first column job comes
       within 400 cycles of the rule's start, plus 11 per missing row, 1 per
       row flag word with a flag and 16 per slice with a flag

The held-versus-buffer check of the syndrome invariant is taken at every
decode start as before, whether the block was accumulated or not, so the
bank that a hand-over and sparse pass filled is compared with the syndromes
recomputed from the slot's buffer, missing rows as zeros. The rule's start is
the later of the close inside ``sam_top`` and the first cycle in which a
context is free, or bound to the block, and no row table load of another slot
runs. A load is taken to run from its first row status read to the response
for row 255.

Every test reports a line for the first column job: over all first decodes
and over the accumulated ones, the highest and mean time from the close to
the first column job, from the rule's start to that job, and from the close
to h = 2. It also reports the buffer words read per decoded block by
syndrome passes and by the drain. ``+lost_tracks=MASK`` keeps every row of
the masked tracks from arriving, and ``+accum=N`` writes ACCUM before the
first block.

The runs below were made on the tree merged with the accumulators, the
hand-over and the sparse pass, with simulator seed 1. Times are wall-clock
seconds on the shared machine.

.. list-table::
   :header-rows: 1

   * - Command
     - Result
     - Seconds
   * - ``make test-top-accsame``
     - Pass. 3 of 4 blocks accumulated, 1 fell back with ACCUM.ENABLE 0. All
       4 descriptors and drained blocks equal to the run with ACCUM.ENABLE 0
     - 104 and 137
   * - ``make test-top-accsame16``
     - Pass. 12 of 16 accumulated, 4 fell back with ACCUM.ENABLE 0. All 16
       descriptors and drained blocks equal. Close to first column job of an
       accumulated block 420 cycles highest, 415 mean. Close to h = 2 of an
       accumulated block 5,647 highest and 5,528 mean, against 13,015 and
       8,273 over all blocks with ACCUM.ENABLE 0
     - 450 and 191
   * - ``make test-top-syncloss8``
     - Fails the latency target on every block and the 400-cycle rule on
       block 107 (see the known issues). Last row to h = 2 22,939 highest,
       21,510 mean. All 8 accumulated, no timing fallback, every block clean
       at h = 2. Close to first column job 5,838 highest, 1,008 mean. Close to
       h = 2 11,543 highest, 6,674 mean
     - 57
   * - ``make test-top-syncloss``
     - Fails the latency target on every block and the 400-cycle rule on
       block 163, the same case as block 107 of ``syncloss8``. Last row to
       h = 2 22,941 highest, 22,752 mean. All 64 accumulated, no timing
       fallback, no drop or early end, every block clean at h = 2. Close to
       first column job 5,841 highest, 405 mean. Close to h = 2 11,546
       highest, 6,065 mean
     - 406
   * - ``make test-top-syncloss0``
     - Fails the latency target on every block. Last row to h = 2 25,473
       highest, 25,282 mean. All 64 fell back with ACCUM.ENABLE 0. Close to
       first column job 8,377 highest, 2,937 mean. Close to h = 2 14,082
       highest, 8,597 mean, so accumulation takes 2,536 cycles off the
       highest and 2,532 off the mean
     - 406
   * - ``make test-top-throughput``
     - Pass. All 64 accumulated, no timing fallback, the 400-cycle rule met
       by every block. Close to first column job 329 highest, 327 mean. Close
       to h = 2 6,072 highest, 5,927 mean
     - 1,268
   * - ``make test-top-throughput0``
     - Pass. All 64 fell back with ACCUM.ENABLE 0. Close to first column job
       2,850. Close to h = 2 8,593 highest, 8,450 mean, so accumulation takes
       2,521 cycles off the highest and 2,523 off the mean
     - 1,060
   * - ``make test-top-clean``
     - Pass. Every block accumulated. 2,464 buffer words read per block, all
       by the drain, and no zero fill
     - 159
   * - ``make test-top-randinit``
     - Pass, with the register checks of ACCUM and the counters
     - 96
   * - ``make test-top-ctxevents``
     - Pass. The mid-traffic reset sets ACCUM.ENABLE back to 1, which the
       model follows from the register port
     - 310

The streams ``linerate``, ``flagthroughput`` and ``concurrent`` and their
runs with ACCUM.ENABLE 0 were not run on the merged tree.

Running the tests
-----------------

.. list-table::
   :header-rows: 1

   * - Command
     - Runs
   * - ``make test``
     - Model cross-check, every unit test and every short top-level test
   * - ``make test-top``
     - Every short top-level test, ``LONG=1`` adds the long ones
   * - ``make test-top-long``
     - The long top-level tests (64 blocks each, 11 in ``deadchain``)
   * - ``make test-top-NAME``
     - One top-level test, ``dv/tests/NAME.test``
   * - ``make test-top-retainsame``, ``make test-top-retainsame16``,
       ``make test-top-retainsamedrop``
     - The stream of ``retainsame.test`` (long), ``retainsame16.test`` or
       ``retainsamedrop.test`` run with RETAIN.ENABLE 0 and then 1. Every
       block that neither run combined is compared descriptor by descriptor,
       RETAINED aside, every drop record is compared whole, and each run must
       send every record of the other
   * - ``make test-top-accsame``, ``make test-top-accsame16``
     - The stream of ``accsame.test`` or ``accsame16.test`` (long) run with
       ACCUM.ENABLE 1 and then 0. Every block that neither run combined is
       compared descriptor by descriptor, ACCUMULATED and RETAINED aside,
       with a digest of its drained bytes, and every drop record is compared
       whole
   * - ``make test-top-throughput0``, ``make test-top-linerate0``,
       ``make test-top-flagthroughput0``, ``make test-top-concurrent0``,
       ``make test-top-syncloss0``
     - The long line-rate stream of the same name with ACCUM.ENABLE 0, for
       the figures of the syndrome pass path
   * - ``make test-unit-NAME``
     - One unit test, ``dv/unit/NAME``
   * - ``make model-check``
     - Model self-test, and the encoders and column decoder against galois
       and reedsolo
   * - ``make gl-test``
     - Outside CI. The clean-channel test with two blocks on the synthesized
       netlist in the simulator, from unknown registers, each output compared
       with an RTL copy in every cycle
   * - ``make gl-test-write``
     - Outside CI. The write test ``wrewrite`` with two blocks on the
       synthesized netlist, with rewrites, compared in the same way
   * - ``make gl-test-mode``
     - Outside CI. The mode test ``wmode`` with two blocks on the synthesized
       netlist: a read block, two written blocks and the written blocks read
       back
   * - ``make gl-test-combine``
     - Outside CI. The combine test ``undecodedcombine`` on the synthesized
       netlist: read 1 is left undecoded and retained, firmware arms it, and
       the failed re-read is combined with it and decoded again, compared in
       the same way. It last passed on the netlist of the RTL before
       accumulation (tools document, Gate-level runs)
   * - ``make gl-xreset``
     - Outside CI. The synthesized netlist from unknown registers through a
       10-cycle reset, the register reset values and error responses, with
       every control output known from the first reset edge
   * - ``make test-sim-assert``
     - Seven top-level tests on the RTL in the sign-off simulator, with
       every bound checker and the C model, each in four states from
       unknown registers and with the design in two states from a random
       start (below)

A top-level test is a line of plusargs in ``dv/tests/NAME.test``, with its own
fixed seed. The build, with assertions, the bound checkers and coverage, goes to
``build/tb``, and you can move it with
``TB_BUILD`` so that two builds do not collide. A test prints a line per block
and a set of figures, and ends with ``NAME: N passed, N failed``. Any failure
ends the run with ``$fatal``, so the exit code is nonzero. ``+verbose=1`` prints
every block open and close.

``make test`` runs its parts side by side on ``JOBS`` workers, every core by
default. The top-level testbench is built first with every core, because the
longest tests wait for it, and the model cross-check and the unit tests take
half the workers while it builds. Each unit testbench is built with two
compile jobs, because verilating, linking and simulating use one core each.
Once the testbench is built, the top-level tests go ahead of the remaining
unit tests, longest first by their time in the last run, else by block count.
Every test writes its own log to ``build/logs/KIND/NAME.log``, and a line is
printed as each one starts and ends. When all have ended, the logs are
printed in full in a fixed order, each followed by its verdict, and then the
count of each kind. A test that runs longer than ``TEST_TIMEOUT`` seconds
(3,600 by default), or the top-level build twice as long, is stopped and
fails. ``make test-units`` and ``make test-top`` run one kind in the same way.

When ccache is installed (``.ci/run`` installs it), the simulator builds
share their compiled objects through it, in ``build/ccache`` unless
``CCACHE_DIR`` is set. A unit testbench built after the first one takes the
Verilator runtime from the cache, for example. Each run of ``make test``
leaves its coverage data in ``build/cov/data`` for ``make coverage``.

Assertions in the sign-off simulator
------------------------------------

The requirements ask that every proved property also runs as a concurrent
assertion in the simulator used for sign-off. ``make test-sim-assert`` runs
top-level tests on the RTL in that simulator with the probe, the checkers of
``dv/checkers``, every unit checker of ``rtl/sam_checkers.f`` and the C model
over DPI-C. The tools document names the simulator and gives the command
line of a run. The target reads its sources from
the lists alone: ``rtl/sam_rtl.f``, ``rtl/sam_ram_models.f`` and
``rtl/sam_checkers.f`` from the top folder, ``dv/tb/tb.f`` from its own folder,
the unit folders and the macro models as libraries, and every model file of
``dv/model`` but the self-test. A file added to a list is picked up with no
change here.

Each test of ``SIM_ASSERT_TESTS`` runs twice. ``NAME`` runs in four states,
so every register and macro word of the design starts unknown and must be set
by the reset. ``NAME-rand`` runs ``sam_top``, with everything bound into it, in
two states from random values drawn with ``SEED``, as the Verilator runs start
from random values. Each simulation takes one core. Why both forms run, and
how a ``unique`` or ``priority`` case that no item matches is judged, is given
in the tools document (Assertion run on the RTL).

A run passes when the simulator exits 0 and the test's closing line reads
``NAME: N passed, 0 failed``. A unit checker reports with ``$error``, which
makes the simulator exit 1, and the checkers of ``dv/checkers`` count their failures
into the closing line. The runs go side by side on ``JOBS`` workers, longest
first by their time in the last run, and each writes
``build/sim-assert/NAME.log`` and prints a line as it starts and ends. At the
end each run gets a verdict line, a failure with its error lines, and the
last line is ``N passed, M failed``. A failing run named ``sim/NAME`` in
the known issues is reported as a listed known issue and not counted in M
when its entry names each of its failures, as in ``make test``. The target fails when M is not 0. A run is stopped
after ``SIM_ASSERT_TIMEOUT`` seconds (600 by default). The target fails when the
simulator is not installed.

.. list-table::
   :header-rows: 1

   * - Test
     - Why it is in the run
   * - clean
     - Clean channel: the read path, drain and registers without corrections
   * - corrections
     - Row and column corrections, the stall and vote steps, the solvers,
       Chien search and the buffer's correction queues
   * - dead4
     - Four dead tracks: the detector, erasures and the four-track rule
   * - wrewrite
     - Write path: encoder, formatter, verify checker and rewrite queue
   * - rewrite
     - Staged rows, held blocks and their re-decode
   * - wmode
     - Mode changes both ways with traffic, so the port-owner and mode
       assertions of the register, descriptor mux and buffer-port mux
       checkers see an owner change
   * - randinit
     - A one-cycle reset from an unknown or random start

A scan runs first. slang elaborates the same sources with no top, so that a
module that nothing instantiates or binds becomes a top of its own, and
``tools/sim_assert_scan.py`` walks the design: every concurrent assertion
(assert or assume) under ``tb``, the modules with assertions that are compiled
but not run there, and every assertion whose property, with its named
sequences and properties, uses ``or``, ``within``, goto repetition ``[->N]``
or nonconsecutive repetition ``[=N]``. Verilator accepts these operators but
does not check them. On three planted faults, one for each of ``or``,
``within`` and ``[->N]``, Verilator 5.052 ran to the end with no report and
the sign-off simulator reported each one. The scan fails, and with it the target, when an
assertion with one of these operators has no instance under ``tb``. Its
result is ``sim/scan`` in the verdicts, and the assertions it finds are
written to ``build/sim-assert/operators.tsv``.

The scan of this target, run alone at this commit, finds 404 concurrent
assertions in 36 modules, 1,292 instances under ``tb``, and no assertion in
``rtl/`` or ``dv/`` uses these operators. Before the per-slot correction
checks it found 389 in 35 modules and 1,062 instances. The simulation runs of
the target were not repeated for those checks. The formal harnesses in
``formal/`` hold immediate assertions only.

.. list-table:: Assertions with ``or``, ``within`` or ``[->N]``
   :header-rows: 1

   * - File
     - Assertion
     - Operator
   * - none
     - none
     - none

Every checker module with assertions runs under ``tb`` in every run of the
target, among them the checkers that carry the proved properties as concurrent
assertions (drain queue, syndrome flow, sequencer, formatter, and the
buffer-port and descriptor muxes for the port owners, see Coverage, proofs and
mutants).
A fault planted in the solver core (mutant M01) failed ``dead4`` in four states
on ``a_core_run`` of the solver checker, a ``[*N]`` sequence, as well as on the
scoreboard.

With the row and drain checkers bound, the 14 runs and the scan (16 s) took
257 s of wall time and 365 s of CPU time with ``JOBS=1``, its share in CI on
8 cores, on the 8-core machine while other builds loaded it (load average 23
at the start and 8 at the end). One run took 8 to 33 s. With ``JOBS=2``,
beside a top-level Verilator build and a load average of about 30, the target
took 559 s of wall time and 392 s of CPU time, and one run 26 to 124 s.
Every run passes with ``SEED=1``, and ``clean`` in both forms with
``SEED=2``. The two-state runs and ``randinit`` failed on checker faults until
the reset checks took the form given under Top-level testbench.

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - clean
     - Clean channel, h = 2 and no solver cycle, two full-block reads per block
   * - single
     - One flipped bit per 20 rows
   * - colerr
     - Errors in 10 columns, up to 16 rows each
   * - colfail
     - Two columns of 20 single-bit rows, fixed by rows and a second column pass
   * - corrections
     - Stall, miscorrection and column errors on a noisy channel, both
       correction counts large
   * - row255
     - Errors on the extension row, an extension-row codeword, a missing
       extension row
   * - stall0, stall24
     - Smallest stall cleared by the stall step at eps 0 (2 x 17) and eps 24
       (2 x 5)
   * - stall32
     - 2 x 2 pattern at eps 32 ends failed
   * - miscorrect
     - Planted C2 miscorrection undone by the vote
   * - vote2
     - Two planted C2 miscorrections, on disjoint halves of the tracks, both
       released in one vote step
   * - cap2, cap3
     - Decode stopped at a cap of 2 and 3
   * - dead4
     - Four dead tracks with sync loss, four-track rule, first two
       half-iterations timed
   * - dr1
     - Live row with two errors at eps 32
   * - dead5
     - Five dead tracks, ERASE_OFF, decode with missing rows only
   * - eps33
     - Four dead tracks plus a missing row, eps 32 when the row is in the mask
       and 33 (UNDECODED) when it is not
   * - missing
     - Missing, malformed and duplicate rows, a block with 40 missing rows
   * - malformed
     - One of each malformed kind (track field, TKEEP, short row, long row) in
       every block
   * - synclive
     - Sync loss on live rows, one track flagged throughout and declared dead
   * - dtdwrite
     - DTD_WINDOW and DTD_THRESH written in mid-stream, a track dying and
       coming back
   * - skew
     - Wrap from 65533 with skew, late rows, duplicates, reposition by -1000,
       flush between blocks
   * - wrap
     - Wrap from 65532 with skew 60, reposition at d = -4 across the wrap,
       forward jump to 3000
   * - late
     - Late rows of closed blocks while no block is open
   * - flush
     - Flush between rows and in mid-row, with one and with two open blocks
   * - early
     - DEADLINE changed per block, early ends
   * - deadline
     - DEADLINE small against multi-pass blocks, ends after h 1, 3 and 5
   * - preempt
     - Stream at six times line rate, preemption of the decoding block
   * - trail
     - Stream at six times line rate with rows sent without gaps, CAP 1 and
       16 errors in each of the 16 columns of bank 3. Each decode ends right
       after a column pass that leaves corrections queued in that bank, while
       the next block's syndrome pass is already running, so the decoder
       takes the next block before they are written. The test fails unless
       that happens, and it reports how long the corrections trail. In
       ``make test-top-trail`` at this commit 7 of the 8 blocks were taken
       with corrections of the block before still in the buffer, for 47
       cycles past the take, and all 8 blocks and all 16 held-syndrome checks
       matched
   * - preempt0
     - The preempt stream on another seed with RETAIN.ENABLE 0, so the
       preemption bins do not rest on the retention rules alone
   * - hoststall
     - Host stalls, slots fill, drop records
   * - trackdie
     - Track dies in mid-block while the host stalls, detection time
   * - irqstorm
     - Register traffic during a stream of short blocks: clears, pops, IRQ_EN
       changes, queue overflow. Clears and pops are aimed at record pushes,
       predicted from the steady gap between records handed to the drain
       together and, for the first of a group, from the start of the last
       decode. The stream has 60 blocks, so more than 16 records follow the
       last pop even though dropped blocks share their records
   * - reset
     - Reset in mid-row, register reset values
   * - resets
     - Resets during the syndrome pass, the decode and the drain
   * - corrreset
     - Two resets whose first edge ends a cycle in which the row unit offers a
       row correction to the syndrome store, at the first and at the twelfth
       offer of a row pass, with three failing columns of 24 single-bit rows
       per block. The blocks after each reset decode and the counters start
       again from zero
   * - corrflush
     - As corrreset with two flushes, one with no block open and one that
       closes a block of three rows, each acting in a cycle with an offered
       row correction. The flush starts once eight cycles in a row have had an
       offer, and the test fails if it acts in a cycle without one
   * - randinit
     - One-cycle reset from a random initial state
   * - rewrite
     - 40 bad rows on five tracks in three blocks, their exact copies sent
       during the syndrome pass, during the first decode and after it ended
       failed. Each block is decoded again and ends clean
   * - rowfix
     - First decode corrects 40 rows in one column, anchors it and fails on 40
       bad rows. 30 of them are rewritten, and the re-decode ends clean
   * - holdend
     - Failed last block with no traffic after it, held until HOLD, then
       decoded again. A failed block without rewritten rows held as long
   * - holdflush
     - Hold ended by a flush, and by a write of MODE, which takes effect once
       the held block has drained
   * - holdslots
     - Host stalled, hold ended by fewer than two free slots
   * - hold0
     - HOLD = 0, late copies only counted and discarded
   * - holdsmall
     - HOLD = 250 with 40 rewritten rows sent after the first decode ended
       failed, so the window closes while the copies arrive
   * - holdedge
     - HOLD = 1. Copies sent right after the block closed, during the first
       decode and after it ended, so each edge of the window is met
   * - holdmax
     - HOLD at its largest value, windows closed by a block four numbers on,
       and host back-pressure
   * - holdstress, holdtwo
     - Copies of three blocks right after the close, during the syndrome pass
       and during the first decode with ``hout`` and ``sts`` ready 40% of
       cycles, and two held blocks with HOLD = 2
   * - stagedclean
     - Rows staged for blocks that end clean, no re-decode
   * - latebehind
     - An exact copy of a bad row sent 0 to 7 idle cycles after the last beat
       of its block's 256th row, and right behind the first row of block
       N+2 that closes a block whose dead tracks were withheld. Each copy is
       staged and its block decoded again clean
   * - flushcutdup
     - Rows 0 to 254 of eight blocks, then a second copy of a row with other
       bytes cut by CTRL.FLUSH at beats 1 to 10, paused or in the flush's own
       cycle, with ACCUM.ENABLE 1 and 0. The row is missing, CNT_DUP counts
       the copy and an accumulated block falls back as for a duplicate
   * - flushcutdead
     - The cut copy of row 56 in a block with four dead tracks and row 3
       withheld, so eps is 33 and the block ends UNDECODED
   * - closemalformed, closemalformedstaged
     - Row 128 withheld, then sent last and malformed (TKEEP 0xFFFF on beat
       10, TKEEP 0xFFF0 on beat 3, TLAST on beat 5), with a well-formed copy
       on the next beat, at HOLD = 0 and at its reset value, where the copy
       is staged
   * - linerate8
     - Eight blocks of the line-rate correction run
   * - throughput
     - Long. 64 blocks, four dead tracks, one flipped bit per eight live rows
   * - linerate
     - Long. 64 blocks at line rate, four dead tracks and one flipped bit in
       each of 28 live rows, every block clean with the data written
   * - activity
     - Long. 64 blocks at one flipped bit per 20 rows
   * - livetrack
     - Long. 64 blocks at one flipped bit per row on every track
   * - longdec
     - One long-decode block of 150 links alone. It must end clean at h = 302
       with the data written, and its decode must last 1.2 to 1.5 block
       periods
   * - concurrent8
     - Eight blocks at line rate, entries 1 and 5 long-decode blocks, the
       others with four dead tracks and one flipped bit per eight live rows.
       The test requires no drop, no early end, h = 2 within 10,000 cycles of
       the block's last row for every block, and every block matched to the
       model. It reports the highest and mean time to h = 2, the longest wait
       for a context and CNT_OVERLAP
   * - concurrent
     - Long. The same stream over 64 blocks, every fourth block long, with the
       checks of ``concurrent8``
   * - concurrent1
     - Long. The stream of ``concurrent``, which reports the blocks past
       10,000 cycles, the early ends and the drops without requiring any of
       them. Every block is still matched to the model. It writes
       DECODE.CONTEXTS to 1 before the first block
   * - ctxredo0
     - Block 0 fails on 40 bad rows whose exact copies arrive during its
       first decode, and long-decode block 1 is taken by context 1 beside
       it. Block 0 is re-decoded in context 0 while context 1 still holds
       the long block (``cg_ctx`` bin ``redecode_beside_ctx0``). Both blocks
       must end clean and match the model
   * - ctxredoyounger
     - Long-decode block 0 in context 0, then block 1 failing on 40 bad rows
       whose exact copies arrive after its first decode. Block 1 is
       re-decoded in context 1 while the older long block still decodes
       (``cg_ctx`` bin ``redecode_younger``). Both blocks must end clean and
       match the model
   * - ctxrepasswait
     - Five blocks at three times line rate. Block 0 fails on four bad
       tracks and its rows are rewritten three blocks later, blocks 1 and 2
       are long-decode blocks, and blocks 3 and 4 follow them. When block 0's
       staging window closes, both contexts hold the long blocks and block
       3's pass holds the third bank, so the re-pass waits for a bank
       (``cg_ctx`` bin ``repass_waits_bank``). Every block must match the
       model and block 0's re-decode must end clean
   * - ctxrepassorder
     - Six blocks at three times line rate with DEADLINE at 60,000. Block 0
       fails on four bad tracks and its rows are rewritten three blocks
       later, and blocks 1 to 4 are long-decode blocks. The rows of block 4
       wait until the pass of block 3 has started, so when block 0's staging
       window closes, blocks 1 and 2 hold the contexts, block 3 holds the
       third bank and the re-pass waits for a bank. The re-pass ends while
       blocks 2 and 3 decode. When block 2 ends, block 0's re-decode must
       take the free context ahead of block 4, whose first pass starts with
       the freed bank. The test requires first decodes to enter in block
       order, no first decode to enter between the end of a re-pass and the
       entry of its re-decode, and descriptors to leave in block order. Every
       block must match the model with no early end, and block 0's re-decode
       must end clean
   * - deadwait
     - Four blocks at line rate, entry 0 a long-decode block of 150 links and
       the others with four dead tracks and one flipped bit per eight live
       rows. DEADLINE is written to 2,000 once block 1 has waited 3,000
       cycles after its syndrome pass, and written back to 29,000 after its
       decode. Block 1 must end at h = 1 flagged DEADLINE and REREAD, the
       long block clean or by DEADLINE, and blocks 2 and 3 at h 2 or more
       without an early end. The lowering is needed because with one context
       the block in the decoder always reaches an unchanged DEADLINE first
   * - deadchain
     - Long. Three long-decode blocks of 172 links at eps = 16, then eight
       four-dead-track blocks with one flipped bit per eight live rows, at
       line rate with the default DEADLINE. Each block's wait for the
       decoder, its time from its last row to h = 2, its end and h are
       reported. No block may be preempted, DEADLINE may be set only once a
       block's count from the end of its syndrome pass has reached DEADLINE,
       and a block not ended by DEADLINE must end within 6,000 cycles (one
       column pass) of it. The test requires h = 2 within 10,000 cycles of the
       last row for every four-dead-track block
   * - ctxreuse
     - Eight blocks with 16 errors in each of 16 columns of one bank, at six
       times line rate and CAP = 1, with DECODE.CONTEXTS 1 for the first five
       and 2 from then on. Context 0 takes a block while the corrections of
       its last block still trail in the buffer. Every block must match the
       model and the held syndromes of each new block must equal the buffer
       at its decode start (design review D1)
   * - ctxtrail
     - Ten blocks as in ``ctxreuse`` with 40 such columns and two contexts,
       where failed blocks are retained one after the other while openings
       take the retained slot. A descriptor is handed to the drain in the
       cycle in which an opening takes the retained slot of the block before
       it, and the new block must be retained in that cycle
   * - ctxredo
     - Re-decodes after staged rows, one while a long-decode block decodes in
       the other context and one with the other context idle. The held row
       syndromes at each re-decode's start must equal those of the buffer
       (D2)
   * - ctxcombine
     - A combine whose re-read ended failed and whose context took the next
       block before the combine decision, and whose combined decode runs
       beside a decode in the other context (D2, D3)
   * - ctxretain
     - Two failed blocks, the older held until after the younger has ended
       its decode, then retained, read again and combined. The combine must
       use the retained block's own record (D3)
   * - ctxyield, ctxyieldcombine
     - The streams of ``yieldrewrite`` and ``yieldcombine``: a hold that ends
       just before a four-dead-track block's last row, with a rewritten row
       and with a combine. Every first decode must reach h = 2 within 10,000
       cycles of its last row (D5)
   * - ctxends
     - A random stream of four-dead-track and long-decode blocks that reports
       whether the two contexts ended within two cycles of each other. It
       fails only on a mismatch with the model
   * - ctxyounger
     - A long-decode block followed by two four-dead-track blocks, so that a
       younger block ends its decode first. Descriptors must still come in
       block order, with no early end
   * - ctxrowfirst
     - The stream of ``concurrent8``, checked on the row job stream. While a
       first decode below h = 2 offers row jobs and the other context, not in
       that state, offers one too, the input must go to the first decode,
       and a job of the other context may be taken during the first decode's
       row pass only when it was offered and held in the cycle before. This
       check runs in every top-level test, and ``ctxrowfirst`` needs at
       least one such contest. It also reports the row passes of a first
       decode that began in the middle of a row pass of the other context,
       with the wait of their first job and the other context's jobs still
       unanswered then. In ``make test-top-ctxrowfirst`` all 11 contests went
       to the first decode and no such pass began (see the known issues)
   * - flagb1
     - Flags that change from beat to beat, byte 3 of beat 4 of row 40
       flagged and lane 15 of beat 10 set in every row, with malformed,
       missing and duplicate rows. Malformed count, detector state and
       results against the model (design review B1)
   * - flagb2
     - FLAG_LIMIT 31 with three dead tracks, a fourth track flagged on every
       byte and a live row with two errors, never clean with wrong bytes, and
       the FLAG_LIMIT write rules (B2)
   * - flagb3
     - Blocks that close on the last beat of row 1 arriving last, by a flush
       and by a row of block N+2, each in a slot whose previous block had
       other flags (B3)
   * - flagzero
     - Columns with no wrong byte and 32 flags, which never reach a solver,
       beside flagged bursts. No dropped column (B4)
   * - flagtwopass
     - Columns with one flag more than the limit, dropped in the first and
       third half-iterations and counted once, and columns exactly at the
       limit (B4)
   * - flaglimit0
     - FLAG_LIMIT 0: flags off, flagged bytes still counted, no dropped
       column (B4)
   * - flagext
     - Flags on the rows of three dead tracks (inside E) and flagged errors
       on the extension row (B4)
   * - flagextat
     - Three dead tracks, FLAG_LIMIT 25 and flagged errors on the extension
       row only, so that each of their columns has a union exactly at the
       limit
   * - flagredecode
     - Re-decode with flagged rewritten rows replacing rows, and FLAG_LIMIT
       changed between the first decode and the re-decode (B4)
   * - flagdup
     - Duplicate rows with other flags: a stray copy first, a malformed copy
       last and a well-formed copy last, whose flags are kept (B4)
   * - flagdead5
     - Five dead tracks with flags, ERASE_OFF turns the flags off
   * - flagresets
     - Resets during the syndrome pass, the decode and the drain with flagged
       traffic and FLAG_LIMIT 20, which reset returns to 30
   * - flagmode
     - Write mode and back with flagged read traffic around the change
   * - flagbenefit, flagbenefit0
     - Long. 64 blocks whose every column holds 17 to 30 wrong bytes in
       bursts over many tracks, most flagged, with some false flags and a few
       unflagged errors, at the default FLAG_LIMIT and at 0. With flags every
       block must end clean with the data written, and no live track may be
       declared dead
   * - flagthroughput
     - Long. 64 blocks at line rate, three dead tracks, flagged bursts that
       keep most columns within the limit and one flipped bit per eight live
       rows
   * - combine, combine0
     - Long. 32 blocks each read twice, five dead tracks in each read with
       two of them dead in both and one flipped bit per eight live rows.
       Every read alone fails, and with RETAIN.ENABLE 1 every re-read is
       combined and ends clean with the data written. With RETAIN.ENABLE 0
       no read ends clean. Both counts are reported
   * - combinec1
     - Read 1 with five dead tracks (ERASE_OFF) and a malformed row 3, read 2
       with four of them dead (eps 32) and two flipped bits in row 3. No
       combined block ends clean with wrong bytes (design review C1)
   * - combinec2
     - RETAIN_RELEASE, a mode change and two blocks opening with one slot
       free, each inside the combine pass. Each re-read is combined, the
       release and the mode change are ignored, and the second block is
       dropped (C2)
   * - combinec3
     - A line-rate stream after a re-read with the default HOLD, where the
       combine runs, a re-read whose window closes with no other slot free,
       where it is refused, and a re-read with ``hout`` stalled (C3)
   * - combinec4
     - From block 65533: an unarmed copy freed by a flush and a block of its
       number, an armed copy combined after a flush, an armed copy 65535
       passed by block 0, and an unarmed copy freed by a reposition to its
       number (C4)
   * - combinec5
     - IDLE and six free slots with a block retained, a mode change with an
       unarmed and with an armed copy, and a re-read after the armed copy was
       freed (C5)
   * - retainclean, retainearly
     - A re-read that ends clean alone frees the copy. A re-read ended at the
       deadline keeps the copy armed, and a third read is combined with it
   * - retaindrop
     - Host stalled after the retained block's descriptor has been sent and
       five other slots held, the re-read takes the retained slot and is
       decoded alone
   * - retainunsent
     - Host stalled before the retained block's descriptor has been sent and
       five other slots held. The retained slot is not free, so the re-read
       is dropped and the copy stays retained and armed
   * - retaintwo
     - Every block ends at the deadline, only the first is retained
   * - retainrereads
     - Two re-reads of the armed copy pending at once, with a flush between
       them and no drain. The first is combined, and the second finds no
       armed copy and is not combined
   * - retainrearm
     - RETAIN_ARM written twice while armed, then again while the held
       re-read waits for its decision, so the next block above the retained
       number releases the copy and the combine is refused
   * - retainoff
     - RETAIN.ENABLE written as 0 with a block retained. The copy is still
       armed and combined, and the combined block, ended at the deadline,
       is not retained
   * - retainboth
     - RETAIN_ARM and RETAIN_RELEASE in one write release the copy and arm
       nothing, so the re-read is not combined
   * - undecodedreread
     - A re-read with 40 missing rows, left undecoded, combined with the
       retained copy
   * - combine3
     - Both reads with the same five dead tracks, so the combined block is
       undecoded and retained, then combined again with a third read
   * - combinehold0
     - As combine3 with HOLD = 0 and eight rewritten rows of the first
       re-read, which arrive late and are not staged. Both re-reads are
       combined. The test cannot see a release of staged rows, which ingest
       ignores when none is staged, so the unit cases with HOLD = 0 check
       that none is offered
   * - stagedcombine
     - Eight rewritten rows of the re-read staged during its decode and the
       retained copy in one combine pass
   * - undecodedcombine
     - Read 1 with 40 missing rows, not decoded, combined with a re-read that
       fails with five dead tracks
   * - yieldrewrite
     - A failed block with eight rewritten rows whose hold ends by HOLD about
       600 cycles before the last row of a block with four dead tracks. That
       block's syndrome pass is taken during the re-pass and begins its reads
       in a yield, and the test fails without a yield. The figures of the
       block are printed with ``+pass_delays``
   * - yieldcombine
     - The same with a combine pass (41 rows taken from the retained copy
       and eight staged rows) in place of the re-pass
   * - flagcombine
     - Flagged bursts in both reads, flags taken with their rows, flagged-byte
       and dropped-column counts of the combined block
   * - combine32
     - The same four tracks dead in both reads, combined at eps 32
   * - retainreset
     - Reset with a block retained and with a combine pass in flight, with an
       access and a row beat in the first cycle after each reset
   * - retainrefuse
     - The armed copy released by RETAIN_RELEASE after the re-read's decode
       ended failed and before its window closed. The re-read loses its mark
       with the copy but is still decided, and the combine is refused with
       no copy kept
   * - retainswap
     - The armed copy released while the re-read waits for its decision,
       then the undecoded block before the re-read retained when its hold
       ends. The decision meets the new copy, which is not armed, so the
       combine is refused with an unarmed copy kept
   * - retainswaparm
     - As retainswap with RETAIN_ARM written after the new copy is retained.
       The decision meets an armed copy that the re-read was never marked
       against, so the combine is refused for the lost mark
   * - retainrelease
     - The re-read held, its window closed by a flush, and RETAIN_RELEASE
       ending one cycle later, in the cycle of the decision, so the combine
       is refused with no copy kept. The release is timed to the cycle
   * - retainrelease0
     - As retainrelease with RETAIN_RELEASE written right after the flush
   * - retaintake
     - The re-read held while four more blocks fill every other slot, so the
       combine is refused with no other slot free, then ``hout`` stalled and
       a sixth block takes the retained slot
   * - combinerank
     - Read 1 ended at the deadline after three half-iterations, so its
       corrected rows rank 3, a row missing in both reads, a row missing in
       read 2 on a track of read 1's mask, and two flipped bits in one row
       of both reads. Every rank of the rule that the other tests miss is
       taken
   * - combinemissing
     - As combinerank, with rows of read 1 at rank 2, 3 and 4 missing in
       read 2 and two flipped bits in read 2 on a row that read 1 corrected,
       so read 1 ranks 2 to 4 against a lost row and 3 against rank 2
   * - retainsame
     - Long, run by ``make test-top-retainsame``. The ``combine`` stream with
       RETAIN.ENABLE 0 and 1: every block not combined has the same
       descriptor, RETAINED aside
   * - retainsame16
     - As retainsame with 16 blocks, short, run by
       ``make test-top-retainsame16``
   * - retainsamedrop
     - Run by ``make test-top-retainsamedrop``. Every block ends at the
       deadline, and two host stalls fill the slots, so a block takes the
       retained slot and others are dropped. Descriptors and drop records
       must match the run with retention off
   * - accsame
     - Run by ``make test-top-accsame``. Four blocks with four dead tracks,
       missing rows, a duplicate row per block and flagged bursts, with
       ACCUM.ENABLE 1 and then 0
   * - accsame16
     - Long, run by ``make test-top-accsame16``. As accsame over 16 blocks
       in random order of arrival, with malformed rows as well
   * - syncloss8
     - Eight blocks at line rate with track 28 never arriving and tracks 2,
       13 and 17 dead, so that every block closes on the first row of the
       block two numbers later and is decoded at eps = 32. The test requires
       no timing fallback, no drop, no early end, h = 2 for every block within
       10,000 cycles of the last row it receives, and the 400-cycle rule. It
       reports the highest and mean time from the last row to h = 2
   * - syncloss
     - Long. The stream of ``syncloss8`` over 64 blocks, with the throughput
       target as well
   * - retainpreempt
     - The retained block's descriptor sent, then five blocks opened while
       the next block decodes with four dead tracks. The fourth takes the last
       other slot and preempts nothing, and the fifth takes the retained slot
       and preempts the decoding block, which is the oldest holding a slot
   * - retainpreempt0
     - As retainpreempt, with four blocks opened while the host stalls, so a
       block decoded before the decoding one still holds its slot. The block
       that takes the retained slot preempts nothing
   * - retainhold
     - The retained block's descriptor sent and four later blocks held behind
       a stalled host, the last of them failed and held with one other slot
       and the retained slot free. Its rewritten rows are staged, a block
       that takes the last other slot ends the hold, and the next block takes
       the retained slot. The held block is decoded again with the staged rows
   * - retainhold0
     - As retainhold with the host stalled before the retained block's
       descriptor has been sent, so the retained slot is not free. The hold
       ends when the failed block's decode ends, its rewritten rows are
       discarded, and the last block is dropped

Two decode contexts
~~~~~~~~~~~~~~~~~~~

The tests below drive situations that only arise with two blocks in decode at
once. They run with ``+ctx_watch``, which reads STATUS every ten cycles or so
for the whole stream. Each read is checked against the decodes that the probe
sees inside ``sam_top``: the number of bits set in CTX_BUSY must equal the
number of decodes in progress in some cycle from five cycles before the read,
which covers the lag of STATUS, to 256 cycles after it. A context is busy from
its take, which comes before the probe sees the decode start (``ctx.active``),
and the test reports the longest such lead. The watch also checks two rules of the
interface specification. Write mode is never active while a context is busy,
and after DECODE.CONTEXTS is written to 1 both contexts are never busy again
once one of them has become free, and context 1 is never busy again once
both have been free. At the end of such a test CNT_OVERLAP must equal the
number of decodes that the probe saw start while another decode held a
context. The watch pauses around a reset so that the ID read still starts in
the first cycle after it.

You can place long-decode blocks by stream entry with ``+long_at``, and
``+long_flags`` gives them the byte flags of the test as well. The firmware
steps ``decode=N`` (write DECODE and read it back), ``busy=MASK`` (poll
STATUS until CTX_BUSY equals the mask), ``waitpass``, ``waitdecode`` and
``waitend`` (wait for an entry's syndrome pass, decode start or decode end) and
``flaglimit=N`` place the register writes. A write of 2 to DECODE while a
block waits for a context with DECODE.CONTEXTS at 1 must let that block enter
within ``+ctx_enter_max`` cycles (8) of the end of the access phase.

With ``+regs`` the reset test also checks that DECODE resets to 2, that a
write of 0 stores 1 and a write of 3 stores 2, that PSTRB selects byte 0, that
CNT_OVERLAP at 0x0D8 answers without PSLVERR.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ctxpreempt
     - Twelve blocks at six times line rate with four dead tracks, entries 0
       and 6 long-decode blocks. The slots fill while the long block and a
       younger block decode. Every preempted block must be older than every
       block decoding beside it at its end, and a block beside it may be
       preempted only after the descriptor of the older one has left
   * - ctxdeadline
     - Two long-decode blocks and a short one at three times line rate with
       DEADLINE 12,000. Both long blocks must end flagged DEADLINE and not
       PREEMPT, between 12,000 and 18,000 cycles after their syndrome passes,
       and their decodes must overlap, so one ran in each context
   * - ctxcount
     - Long blocks at entries 0, 1 and 3. Once both contexts are busy,
       DECODE is written with 0, which stores 1. Block 2 waits until both are
       free and then runs alone. Once block 3 decodes and block 4 waits,
       DECODE is written with 3, which stores 2, and block 4 must enter at
       once. The watch checks CTX_BUSY against the rules, and CNT_OVERLAP is
       checked at the end
   * - ctxevents
     - Pairs of long-decode blocks with a flush, a mode change and a reset
       each placed while STATUS shows both contexts busy. The flush must end
       no decode, write mode must take effect only once both contexts are
       free, and after the reset STATUS must show no context busy, DECODE 2
       and CNT_OVERLAP 0, with the ID read starting in the first cycle after
       reset. Blocks after the reset decode in both contexts again
   * - ctxstaged
     - Block 0 fails on 40 bad rows, its exact copies arrive after its
       decode, and HOLD (10,000) ends its window while long-decode blocks 1
       and 2 hold both contexts. No third block holds a bank, so the re-pass
       runs at once. The re-decode must become ready with both contexts busy,
       end clean, and enter ahead of any first decode waiting at that moment
   * - ctxcombinebusy
     - A failed read retained and armed, its re-read, then two long-decode
       blocks. The combine decision comes with the re-read's descriptor, so
       the long blocks behind it hold both contexts through the combine pass.
       The combined block must become ready with both contexts busy and end
       clean. The long blocks avoid the dead tracks of both reads, so the
       detector takes those tracks back on them
   * - ctxflags
     - A long-decode block with byte flags in context 0, FLAG_LIMIT written
       to 4 once it decodes, then two flagged blocks. Each block must use the
       limit in force at its own decode start, so the scoreboard's model
       decode with that limit must match, and two blocks with different
       limits must decode at once
   * - ctxdead4
     - A block at eps = 0 beside a four-dead-track block, at six times line
       rate, the tracks dying at entry 1 and coming back at entry 3
   * - ctxstall
     - The host stalls from block 0 at four times line rate while long
       blocks 1 and 2 decode. STATUS must show every slot held with both
       contexts busy, no block may be preempted, and later blocks are dropped
   * - ctxbeside
     - A long-decode block and two four-dead-track blocks at line rate. The
       block beside the long one must reach h = 2 within 10,000 cycles of its
       last row while the long block floods the solvers, and every block must
       match the model without an early end

The ten cases were run on the two-context design with the per-context probe
and scoreboard (``make test-top-NAME``). Each takes 6 to 34 seconds. All ten
pass once the probe takes a block into a context after the decode end seen in
the same cycle. Before that, ``ctxcount`` failed on the probe's CNT_OVERLAP
count only. With the probe that follows context 0 alone, every one of them
fails on that probe's checks.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Figures
   * - ctxpreempt
     - Pass
     - Blocks 100, 103 and 104 preempted, each with a younger block decoding
       beside it. 2,151 STATUS reads with both contexts busy and no free slot
   * - ctxdeadline
     - Pass
     - Blocks 100 and 101 end by DEADLINE, decoding from 5,835 to 20,698 and
       from 11,662 to 26,578
   * - ctxcount
     - Pass
     - Block 104 enters context 1 8 cycles after DECODE is written with 3.
       CNT_OVERLAP 4
   * - ctxevents
     - Pass
     - 5,519 STATUS reads with both contexts busy, no write mode with a
       context busy
   * - ctxstaged
     - Pass
     - The re-pass of block 100 ends at cycle 25,848 with both contexts busy,
       and the re-decode starts at 42,214, ending clean
   * - ctxcombinebusy
     - Pass
     - The combine pass ends at cycle 34,937 with both contexts busy, and the
       combined block starts at 49,517 and ends clean
   * - ctxflags
     - Pass
     - Blocks 100 and 101 decode at once with FLAG_LIMIT 30 and 4
   * - ctxdead4
     - Pass
     - CTX_BUSY leads the probe's decode start by 36 cycles at most
   * - ctxstall
     - Pass
     - 1,675 STATUS reads with every slot held and both contexts busy, no
       preemption
   * - ctxbeside
     - Pass
     - The four-dead-track blocks reach h = 2 8,596 and 8,568 cycles after
       their last rows

Syndrome accumulation
~~~~~~~~~~~~~~~~~~~~~

Each test runs a few blocks, and every descriptor is judged by the model as
in every other test. The counter bounds of each test are in its
``dv/tests/NAME.test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - accbankflags
     - Flagged and unflagged blocks in turn with ``+bank_flags``, so that a
       bank passes from a block whose sparse pass wrote flag maps to one with
       no flag, 24 missing rows and four errors in column 45
   * - accflaglimit
     - FLAG_LIMIT at 0, written to 30 at row 1 of the third entry, between
       the close of the second block and its decode start
   * - accnextfirst
     - ``+interleave_at`` with the last row of the next block missing, so the
       first row of block N+2 arrives behind block N's last accepted row and
       opens while block N+1 holds the other accumulator
   * - acchoststall
     - A host stall of 100,000 cycles with accumulation on and blocks
       dropped, followed by blocks that complete and are accumulated
   * - accdupclean
     - Two blocks falling back on duplicates, then four clean blocks that
       must all accumulate
   * - accrepassclose
     - Re-passes of two held blocks at three times line rate while later
       blocks close clean
   * - accfbdisabled
     - ACCUM.ENABLE 0 for the whole stream
   * - accfbnone
     - Four blocks opened by their row 0 alone, so that both accumulators
       are held by closed blocks that other blocks wait for
   * - accfbdup
     - An exact copy, a malformed copy and a stray copy in three blocks
   * - accfbovf
     - Two long decodes at three times line rate, so that a hand-over waits
       for a bank and the block waiting for it fills its stage
   * - accenablemid
     - ACCUM.ENABLE written to 0 before the third entry and to 1 before the
       fifth
   * - accreposition
     - A reposition of 10 back closing both open blocks
   * - accflush
     - A flush closing both open blocks
   * - accmalformed
     - A malformed copy after a well-formed row in two blocks
   * - accmissing
     - Missing and malformed rows filled by corrections
   * - accorder
     - Extension-row errors, and two blocks whose rows arrive from row 255
       down
   * - accrepass
     - A re-pass of an accumulated block with rewritten rows
   * - acccombine
     - The ``combinemissing`` stream, a combine of an accumulated block
   * - accmode
     - Write mode asked for and taken back while blocks accumulate
   * - accflushrow
     - FLUSH in the middle of a row at beats 5 and 3
   * - accreset
     - Resets at rows 10 and 120 with a row cut in the stage, ACCUM read in
       the first cycle after each
   * - accbacktoback
     - A flush closing two accumulated blocks while two long decodes hold
       two banks, so the hand-overs run back to back with one free bank

``flagbenefit0`` now runs with accumulation on, because ACCUM resets to 1.
It is long and was not run on the integrated tree.

The results below are from ``make test-top-NAME`` on the integrated tree
with the sparse pass changes, with the run time of each test on this
machine, four tests at a time.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Time (s)
     - Counters and notes
   * - accfbdisabled
     - Pass
     - 46
     - DISABLED 4, no hand-over
   * - accfbdup
     - Pass
     - 46
     - DUP 3, one block accumulated
   * - accmalformed
     - Pass
     - 33
     - DUP 2
   * - accdupclean
     - Pass
     - 54
     - DUP 2, the four clean blocks after them accumulated
   * - accenablemid
     - Pass
     - 46
     - DISABLED 2, CNT_ACCUM 4
   * - accfbnone
     - Pass
     - 43
     - NONE 1, seven blocks accumulated
   * - accfbovf
     - Pass
     - 33
     - OVF 1, seven blocks accumulated, the rule's start to the first
       column job at most 304 cycles
   * - accflush, accreposition
     - Pass
     - 47, 51
     - Six blocks accumulated, no fallback
   * - accmissing
     - Pass
     - 45
     - Six hand-overs with missing rows only
   * - accorder
     - Pass
     - 20
     - Four blocks accumulated
   * - accnextfirst
     - Pass
     - 52
     - Six blocks accumulated, no fallback
   * - accflaglimit
     - Pass
     - 32
     - Four hand-overs with flags only
   * - accreset, accmode, accrepass
     - Pass
     - 34, 33, 40
     - No fallback
   * - accbacktoback
     - Pass
     - 33
     - Six blocks accumulated, the rule's start to the first column job at
       most 300 cycles
   * - acchoststall
     - Pass
     - 100
     - 13 hand-overs after the stall, no hang
   * - accbankflags
     - Fail
     - 53
     - Block 103 falls back by overflow at line rate, so CNT_ACCUM is 5 of
       6 (see Known issues). No block decodes with a stale flag
   * - accflushrow
     - Pass
     - 45
     - OVF 1 after the second flush. A first bound of 0 on the timing
       causes, which the specification does not require, was dropped
   * - accrepassclose
     - Pass
     - 21
     - The first column job of block 103, which closed during a re-pass,
       came 292 cycles after its close. The scoreboard first failed the
       pass of block 103, taken in a yield of block 100's re-pass, for going
       ahead of block 102's waiting re-pass, which the specification allows,
       and now leaves such a pass out
   * - acccombine
     - Fail
     - 22
     - The combine pass bound has no first pass of the slot to be timed by
       (see Known issues)

Write-path testbench
--------------------

A test whose plusargs carry ``+write`` runs the write-path environment
(``dv/tb/sam_tb_wr_*.svh``) in place of the read stream. It drives ``hin``
with random user data, idle cycles between beats and framing errors on demand,
paces ``wr_tready`` (never stalled, random stalls, the tape rate of 44,800
bytes per 17,440 cycles as a byte credit, or phases that toggle it), plays every written row back on
``vfy`` after a delay with a fixed skew per track, and writes CTRL, WR_BLOCK,
RETRY, VFY_TIMEOUT and DEADLINE over APB.

The reference is the write model in ``dv/model/sam_write.c``. Its framing part
turns the host beats that were taken into the user bytes and framing flags of
each block and encodes the block with the model encoder. Its transaction part
follows the Verify, Rewrite queue and Block end rules from the events the
testbench sees: each row's first and last beat on ``wr``, each verify row with
its fault, and each descriptor. It keeps every written block's verified map,
queued rows, rewrite counts and end, and a mirror of the rewrite queue.

.. list-table::
   :header-rows: 1

   * - Check
     - Reference
   * - Every row on ``wr``: 11 beats, TKEEP, TLAST, TUSER constant, track
     - Row beat format
   * - Every row's 175 bytes, new rows and rewrites
     - Model encoder on the framed host bytes
   * - New rows in row order, block numbers from WR_BLOCK and their wrap
     - WR_BLOCK written by the test
   * - Each rewrite serves a queued row of a block that is not flagged, in
       queue order, and no new row starts more than 32 cycles after a row was
       queued while that row still waits. Rows queued by a window close get
       304 cycles more (one per row and the margin), because they may enter
       the queue over the cycles after the close
     - Queue mirror
   * - Write descriptor, all 16 beats
     - Block state: DONE or FULL_REWRITE and reasons, framing flags,
       REWRITES, VFY_BAD and the verified map
   * - Descriptor order, none before row 255 of its block, and none later
       than 200 cycles after its block ended once the blocks before it have
       left (so a late deadline or a late timeout shows)
     - Blocks in written order
   * - CNT_WR_BLOCKS to CNT_HOST_ERR, IRQ_STATUS, ``irq``, the head record
     - Model counts
   * - Decoded data of the written blocks read back on ``rd`` through the
       channel model
     - Framed host bytes

Where an outcome depends on timing, the model checks the rule's bounds. A
window close or a deadline is placed at the row times seen on ``wr``, and a
verify row is not played within 48 cycles (plus the length of the row that
armed the timer) of its block's timeout or deadline. When DEADLINE is
shorter than the margin plus three rows, the verify rows of a block are also
held back from its row 254 until its deadline is armed. A rewrite sent within 48
cycles of a window close of its block, or of a bad verify row of the same
row, may or may not have been queued again, so such a row, a bad verify row
that arrives just after a rewrite of its row started, and a queued row that
later verifies exact, make an uncertain
entry that may or may not be sent. Verify rows of a block that has ended but
whose descriptor has not yet been seen may be counted or discarded. These
cases widen VFY_BAD, CNT_VFY_BAD and CNT_VFY_DISCARD to a range, and each
test prints how many uncertain entries it made.

To place a flush, a MODE write or a reset against the end of a block, the
testbench holds ``wr_tready`` low on the last beat of the block's row 255,
drives the APB write or ``rst_n`` at falling edges so that it acts in a chosen
cycle, and raises ``wr_tready`` for exactly the cycle that puts the beat the
given number of cycles before the action. The same is done for the read-path
tests corrreset and corrflush, which watch the row unit's correction stream to
the syndrome store at falling edges.

.. list-table:: Write-path tests
   :header-rows: 1

   * - Test
     - Covers
   * - wenc
     - Encoded rows against the model, host idle cycles, random ``wr`` stalls
   * - wcycles
     - Cycles per block with ``wr`` never stalled and no host gaps
   * - wloop, wloopdead
     - Write, then read the blocks back on ``rd`` with bit flips, and with a
       dead track
   * - wrewrite
     - Flipped, sync-loss and malformed verify rows, rewrites, every block done
   * - wovf
     - 65 bad rows of one block while ``wr`` is held, OVERFLOW, purge, slot
       reused by later blocks with no old row sent (design review DR6)
   * - wdeadline
     - Verify rows of a block held back past DEADLINE = 2,000
   * - wdiscard
     - Verify rows of a freed block and of a block never written
   * - wlost0, wlost
     - Lost and malformed verify rows, the last blocks' lost rows queued by
       VFY_TIMEOUT and rewritten, with DEADLINE = 0 and with the defaults
   * - wdead
     - Dead write track, every block flagged at the retry limit
   * - whost
     - Short block, long block, TKEEP hole, HOST_ERR
   * - wmode
     - MODE = write with a read block half in, ``hin`` and ``vfy`` held off,
       ``rd`` beats in write mode discarded and counted, MODE = read during
       the last host block, then the written blocks read back
   * - wmodepend
     - As wmode, with ``rd`` beats also sent while MODE = read is pending
   * - wirq
     - Dead write track and the three host framing errors, with RECORD,
       FULL_REWRITE and HOST_ERR each cleared once after it was first raised
       and raised again by later blocks
   * - wreset
     - Reset in mid-write, then a transfer offered on every port in the first
       cycle after it
   * - wwrap
     - WR_BLOCK from 65532, written between blocks, wrap to 0
   * - wskew
     - Verify skew larger than a block, so a stream close finds rows of its
       block still on their way
   * - wrand, wrandskew, wrandtape, wrandqueue
     - Random stimulus on fixed seeds: per-block counts of flipped, sync-loss,
       malformed and lost verify rows, verify skew and per-row jitter up to
       8,000 cycles, random ``wr`` stalls or the tape rate, and host gaps.
       In wrandqueue a window close queues rows while a rewrite is on ``wr``
   * - wdeadrand, whostrand, wretryrand
     - Random faults with DEADLINE = 3,000 (every block flagged), with host
       framing errors, and with RETRY = 2 and a dead write track
   * - wretrymin
     - RETRY written as 0 (stored as 1) with a dead write track and random
       faults, so blocks are flagged at their first failed rewrite
   * - wburst, wburstskew
     - Verify bursts of 60, 64 and 66 bad rows with ``wr`` held, so the
       rewrite queue fills to just short of, exactly at and past RWQ_DEPTH,
       and bursts of 64 and 40 rows among random faults and skew
   * - wjump
     - WR_BLOCK written in mid-block four times: to 65535 and through the
       wrap, forward past two numbers, far forward, and back below the held
       numbers, with verify skew of 4,000 cycles
   * - wstall
     - ``wr`` stalled 60% of cycles and host gaps of 50% at the same time,
       with rewrites and a lost row per block
   * - wdeadmin, wtimeoutmin
     - DEADLINE = 1, and VFY_TIMEOUT at its minimum of 4,096 with
       DEADLINE = 5,000, lost rows and slow host blocks
   * - wmodefault, wmoderand
     - As wmodepend, with rewrites, lost rows, ``wr`` stalls and verify
       jitter. In wmoderand read mode takes effect while the last write
       descriptor is still on ``sts``
   * - wresetbusy
     - Reset early in the third block with rewrites queued and verify rows of
       earlier blocks still on their way, then an access on every port in the
       first cycle after it
   * - wresetrand
     - Reset in mid-block with random faults and 2,500 cycles of skew
   * - wresetburst
     - Reset 1,000 cycles into a verify burst of 66 bad rows with ``wr``
       held and the host waiting on ``hin``, an access on every port in the
       first cycle after it, then a second burst that overflows the queue
   * - wedgeflush
     - CTRL.FLUSH (with MODE kept at write) acting 0 to 3 cycles after the
       last beat of row 255 of five blocks written back to back. Verify rows
       return in the cycle after each row, and rows 0 to 2 and 253 to 255 of
       every block come back bad, so rewrites read rows of a block that has
       just started and of the block before it
   * - wedgereset, wedgereset1
     - Resets 0 to 2 cycles after the last beat of row 255 (at 0 the beat is
       never taken), with 8-cycle resets and a 1-cycle reset, early verify
       and the same bad edge rows, then the later blocks written in full
   * - wedgemode
     - As wmodepend, with MODE = read written in the cycle of the last beat of
       the last block, whose edge rows are still to be rewritten
   * - wedgetoggle
     - ``wr_tready`` toggling every cycle, low for stretches of up to 3,000
       cycles, high and random in turn, with early verify and up to 18 bad
       rows per block, so rewrites and new rows interleave
   * - wrate, wratedead
     - Long. Host rate at the tape rate with rewrites from flipped rows and
       from a dead track
   * - wflagb1
     - Random byte flags on verify rows, lane 15 of beat 10 always set, with
       flipped, sync-loss and malformed rows and rewrites. Flags change no
       verify outcome (design review B1)
   * - wflagmode
     - As wmode, with flags on the verify rows and false flags on the rows
       read back

.. list-table:: Write-path targets
   :header-rows: 1

   * - Target
     - Figure
     - Command
   * - 3,072 cycles per block with ``wr`` never stalled
     - Encoder cycles per block
     - ``make test-top-wcycles``
   * - Host rate of 1,000 x 256 / (256 + k) MB/s at the tape rate
     - Host rate and rewrites per block
     - ``make test-top-wrate``, ``make test-top-wratedead``

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - model
     - Model DPI bindings: encoder, column decoder, block decode, detector
   * - ing
     - Framing rules, two open blocks, late and reposition edges, wrap, flush
       in mid-row and with a first beat, drops, bursts of one-beat rows, reset
       in mid-row, staging of late rows (commit, not exact, sync loss,
       malformed, duplicate, full store, window closed and release in mid-row,
       flush in mid-row, reads held off by row writes), newest block, write
       mode discards and idle, syndrome write-backs beside table writes and
       reads, row flag words (changing from beat to beat, a duplicate row
       whose second copy changes one beat pair against words formed from the
       beats sent, port reads and writes beside ingest writes, reads right
       after a close)
   * - dtd
     - Windows of 1 and 4,096 rows, hysteresis, restart, detection time,
       reset
   * - buf
     - Bank arbitration with ingest first, correction queues, correction
       ports that refuse only behind a held correction (queue plus head and
       skid registers, 34 corrections behind a busy macro), reads after
       writes to one word, read counts, combine copies of a whole slot beside
       its syndrome reads (alone, every write taken beside a read, and with
       ingest writes), combine writes in random traffic refused only for
       ingest or the syndrome pass on their macro, reset with a request on
       every port after it, and the per-slot idle bits (one slot kept busy
       behind a macro that ingest holds while another slot drains and reads
       back corrected, and every correction slot that turns idle compared
       word for word with the model)
   * - csyn
     - Pass timing, missing rows, updates and clears in the same cycle,
       back-pressure, reset in mid-pass, re-pass (copy order, replaced map,
       exact rows kept, zeroed missing rows, column syndromes and every row's
       S1 and S2 against the content, with back-pressure on staging reads,
       buffer and write-backs), re-pass with nothing to replace, nonzero flags
       against the syndromes after a zero write, column flag maps on the jobs
       of the banks against a model of the row flag table (stale flags of
       missing rows, back-pressure on reads and writes, replaced rows' staged
       flags written before their reads, a table still written for low rows
       at the pass start), flagged-byte counts including the first pass's
       count on a re-pass with nothing to replace, flag bits read in a pass
       of a full block, and yields: a first pass offered to a re-pass in its
       copy, in its first slice, mid-pass and just before its last slice
       boundary starts at the next boundary (within 296 cycles with every
       port ready), one offered in the last slice waits for the re-pass to
       end, the first pass's results are checked as for any pass, and the
       resumed re-pass's are checked against the content as for a pass
       without a yield. One yield comes in the copy after its last write,
       with the first pass's requests held back by the buffer. Combines yield in the same places, with and without
       back-pressure, and stay within their bound less the yielded cycles.
       The first passes fill the third bank. Two decode contexts in banks 0
       and 2 while a pass fills bank 1, with jobs, updates and clears of both
       interleaved at random: every job's syndromes, flag map and context
       come from the bank of its own context, jobs are taken in the cycles in
       which the other bank is updated, ``upd_busy`` of a bank is high the
       cycle after an update of that bank is taken and low within 16 cycles
       of its last one, and both banks and one of them alone are seen
       updating. The same hot columns in both banks, and a clear of one
       context beside an update of the same column of the other (40 pairs,
       offsets 0 to 4 cycles), checked by a sweep of both banks
   * - acc
     - The two accumulators of the store, driven by ingest events and read by
       a hand-over reader in the place of the pass unit. A block of all 256
       rows in random order, malformed and missing rows with flags, a
       duplicate row, flushed blocks and a row cut by the flush, two blocks
       interleaved, blocks that wait on a held hand-over (the first on the
       block that opened first) and a third that finds none, a waiting block
       that overflows its stage, a waiting block that falls back at a
       duplicate end in the cycle in which the next block opens on its
       accumulator and sends its first beat, accumulation disabled, reset in
       the middle of a row, and 40 blocks of random traffic. The syndromes and masks of
       every hand-over are compared with a reference computed from the
       accepted rows by the testbench's log and antilog tables, every
       fallback pulse with a reference pool that follows the assignment
       rules, and pending and ready of every slot in every cycle. An
       overflow of a holder's stage is accepted and counted, because the
       reference does not model the adder's timing
   * - kes
     - Both solvers against the model over erasure sweeps and random columns,
       and byte flags: union below, at and above FLAG_LIMIT, flags inside E,
       row 255 flagged, limits 0 and 31, flags disabled, eps_c = 31 with
       errors, four dead tracks with flags, random maps. Each column's eps,
       dropped bit and exact cycle count are checked, and the slot and
       context of each result against its job, with jobs of mixed slots.
       Two blocks with their own erasure sets are decoded in the two
       contexts with their columns interleaved and ``ctx.prio`` drawn in
       every cycle. In the priority case a column through the flag count and,
       three cycles later, a column of the other context on the fast path
       finish together 16 times, eight times with each context as
       ``ctx.prio``, and the result of ``ctx.prio`` must go first
   * - chf
     - Chien search, Forney values, extension row and verdict, with the fits
       check and the dropped bit taken from each key's own eps, and each
       correction and verdict with its own key's slot and context, with keys
       of mixed slots and of both contexts back to back
   * - coldec
     - Solvers and Chien-Forney chained, four-track columns, enable counts,
       the byte-flag cases of the kes test with verdicts and corrections, and
       the solver cycles per column with and without flags outside E. Both
       testbenches take their blocks, column queues, drains and byte-flag
       case list from one class of the coldec package (``column_feed``),
       which each extends with its clock and the ready rates of its sinks.
       Jobs of mixed slots check that every correction and verdict keeps its
       job's slot. Ten pairs of blocks with their own erasure sets run in the
       two contexts with their columns interleaved, the key and every
       correction and verdict checked for the job's context, and
       ``ctx.prio`` drawn in every cycle
   * - row
     - Row table load, votes, column updates, solves, four-track rule, job
       rate, reset, and the job's slot and context on each result and
       correction, with jobs of mixed slots. The cases use both tables. A
       load of context 1 runs beside a full-rate pass of context 0, whose 256
       jobs may wait at most two cycles. Jobs of both contexts are
       interleaved in one stream, one context with four dead tracks, and both
       tables are compared with the reference after the pass. Column
       corrections of one context arrive while the other context's row pass
       runs, in both directions, and a vote pass reads them back. Passes of
       the two contexts in different modes (solve beside forced, forced
       beside solve, two-column stall beside solve), each with its own anchor
       and judged maps and stall columns, are interleaved job by job. The
       pass fields are random on the input between jobs and the load fields
       after load_start, and the reset case loads context 1 in the first
       cycle after reset
   * - seq
     - Passes, erasures, post-processing, cap, deadline (also one that passes
       while the block waits for the decoder), preemption, stream,
       reset, throughput, a full order queue with its spill record, holds of
       failed blocks (window closed by a newer block, a flush, a mode change,
       the HOLD bound and full slots), re-passes with and without replaced
       rows, re-decodes and their descriptors, blocks decoded behind a held
       block, HOLD = 0, a stream with holds, and the byte-flag context and
       counts (the limit sampled at decode and re-decode start, limit 0 and
       ERASE_OFF, a column dropped in several passes counted once, all 175
       columns dropped, undecoded blocks, re-decodes and re-passes that
       replace no row, the counts in descriptors and status records), the
       slot on column requests and row jobs, a combine decided while the
       decoder works on the next block, whose rows would rank differently
       (``combine_after_decoder_reuse``), and buffer corrections that
       trail their decode end by 2,500 to 3,000 cycles, so that the decoder
       takes the next block at once while each hand-off and re-pass waits for
       its own slot. The
       retention cases cover each release cause of the retained slot, a
       refused combine, a release while the re-read's descriptor is loaded,
       a block opening in the cycle of the combine decision and the freed
       slot offered right after the combine pass. The cases that combine run
       with HOLD = 500, and three of them again with HOLD = 0
       (``combine_taken_hold0``, ``combine_open_spare_hold0``,
       ``combine_end_offer_hold0``), where the re-read never had a staging
       window and its combine pass must release no staged rows. In
       ``combine_flushed`` the re-read is flushed while it fills, with HOLD
       = 500, so it has no window either. The
       testbench's pass unit takes a first pass while a re-pass runs, as in
       a yield, and checks that no second re-pass is requested meanwhile and
       that the first pass never gets the re-pass's bank. The testbench's
       engines follow each job's context: the syndrome store keeps
       ``upd_busy`` and the column map per bank, the column path and the row
       unit answer with the job's context and slot, the row unit keeps one
       working row table per context and takes one table load at a time.
       The cases above run with DECODE.CONTEXTS = 1, and four of them again
       with 2 (see Sequencer with two decode contexts)
   * - out
     - Drain of single blocks, full queue, reset in drain, long run
   * - csr
     - Register map, strobes, errors, queue, counters and saturation,
       interrupt, first access after reset, and the decode-context registers:
       DECODE resets to 2 and stores 1, 1, 2 and 2 for writes of 0, 1, 2
       and 3 (with random upper bits), ``cfg.two_contexts`` follows it from
       the edge that ends the access phase, STATUS.CTX_BUSY for each value of
       ``stat.ctx_busy`` and its setup-phase value when it changes before the
       access phase, CNT_OVERLAP counting, clearing with STATS_CLR,
       saturating in the 8-bit instance and changing between the phases of a
       read, and PSLVERR at 0x0DC but not at 0x0D4 or 0x0D8
   * - enc
     - Encoded rows against the model over back-to-back blocks, host gaps,
       random and long write stalls, each framing error, intake in read mode
       and with a mode change pending, reset in mid-block and the first host
       beat after reset. At full rate it measures the block time (3,072
       cycles), the host wait cycles (650 per block) and the row bubbles (one
       per row)
   * - fmt
     - Formatter with the real buffer and a descriptor sink, encoded rows from
       the model and a verify loopback with faults: clean blocks, bad and
       malformed verify rows, stalls on every port, lost rows closed by stream
       and by timeout with DEADLINE = 0 and the defaults, a dead track at the
       retry limit, deadline, out-of-order ends, queue overflow with purge and
       slot refill, discards, WR_BLOCK writes, a burst of one-beat rows,
       stream closes by start order after WR_BLOCK jumps forward and back, an
       exact copy arriving while the rows of a close are pushed, a queue
       that fills part way through a close, reset in mid-traffic and a first
       row in the first cycle after reset

Sequencer with two decode contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-unit-seq`` runs these cases with DECODE.CONTEXTS = 2 after the
cases of the table above. Throughout, the testbench checks that the two
contexts never hold one slot or one bank, that ``ctx.prio`` follows the
arbitration rule whenever both blocks are in the middle of a pass (a first
decode below h = 2 wins over the other block, a re-decode never takes that
rule, otherwise the older block in block order wins), that a row job offered
and not taken keeps the row job input and that otherwise every row job
contention goes to ``ctx.prio``, that CNT_OVERLAP's
pulse comes once for each block that enters while the other context is
active, and that a re-decode loads its table only after its own pass has
ended.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and check
   * - ``two_contexts_interleaved``
     - Two blocks with row passes decode at once, with column latency jitter
       and reordering. The younger enters before the older ends, and the
       results of the two contexts alternate at least four times
   * - ``ctx_busy_status``
     - One block in each context. STATUS.CTX_BUSY equals each context's
       active flag, one cycle late at most
   * - ``two_decode_ends_one_cycle``
     - Two clean blocks wait at a pass boundary on their banks' busy update
       paths, which are released in one cycle, so both reach their decode
       end together. Both records are written, each in its own slot, in two
       rounds
   * - ``younger_block_ends_first``
     - A short block enters beside a long one and ends first. It is not
       handed on before the older block
   * - ``preempt_two_decoding``
     - Two blocks decode and three wait, and a block opens in the last slot.
       The oldest block ends early by preemption, the younger decoding block
       ends normally
   * - ``deadline_each_context``
     - DEADLINE = 600 ends the first column pass of a four-dead-track block
       in each context
   * - ``contexts_written_while_busy``
     - CONTEXTS written from 2 to 1 while context 1 decodes: the next block
       enters only after context 1 is free. Written from 1 to 2 while context
       0 decodes: the waiting block enters context 1 within one cycle
   * - ``redecode_beside_decode``
     - An undecoded block is held and decoded again while a long first
       decode, kept at a pass boundary until then, runs in the other context.
       The re-decode's table load follows its re-pass, and the priority is
       checked with the younger re-decode below h = 2
   * - ``arbitration_first_h2_then_order``
     - Two long first decodes entered back to back, with the engines taking
       half the offered jobs. The priority is checked both while both are
       below h = 2 and while only the younger is
   * - ``row_jobs_interleave``
     - A block enters once a long first decode in the other context has
       passed h = 2, with the row unit taking 40 % of the offered jobs. The
       case passes when the younger block's row jobs win the row job input
       by the first-decode rule while the older block's row jobs are in
       flight, within four rounds
   * - ``flush_and_mode_two_decoding``
     - FLUSH, then a pending mode change, each while two failed held blocks
       decode. Both windows close, both blocks are released after their
       decode ends, and STATUS.IDLE stays low while a context decodes
   * - ``combine_both_contexts_busy``
     - A re-read ends failed beside an older long block, its context takes
       the next block, and the drain is held until the older block's context
       is taken again too. The combine is then decided with both contexts
       busy and the re-read's context reused
   * - ``random_errors_ctx2``, ``random_stream_ctx2``,
       ``hold_stream_ctx2``, ``trailing_corrections_ctx2``
     - The cases of the same names without the suffix, with two contexts

Cover points
------------

Each cover point is hit by the named test with its fixed seed, and the test
prints it among its figures. Where a seed could miss it, the test names it in
``+expect`` and fails when it is missed (flush, dtdwrite, malformed, resets,
irqstorm, deadline, dead5, eps33, hoststall, preempt, cap2, miscorrect,
stall0, stall24, flagtwopass, flagext). The flag expectations count the
solvers' own choices: a column dropped in two passes of one decode, flags on
rows of E, and the extension row flagged. The other points follow from how the stimulus is built.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Observed at
     - Test
   * - Block-number wrap 65535 to 0 with two blocks open
     - Ingest reference, descriptors
     - skew, wrap
   * - Reposition at exactly d = -4, and far backwards
     - Ingest reference, open order
     - wrap, skew
   * - Forward jump closing both open blocks
     - Ingest reference, open order
     - wrap
   * - Late row with a block open, and with none open
     - CNT_LATE
     - skew, wrap, late
   * - Duplicate row, stray copy first and malformed copy last
     - CNT_DUP, descriptor
     - missing, skew
   * - Malformed row of each kind
     - Driver form counts, CNT_MALFORMED
     - malformed
   * - Flush between rows and in mid-row, one and two open blocks
     - Flush counters of the environment
     - flush
   * - Row cut by a flush, dropped without a count
     - Ingest reference, counters
     - flush
   * - Detector settings written in mid-stream
     - DEAD_TRACKS after each write, masks
     - dtdwrite
   * - Track dead, then live again
     - DEAD_TRACKS, masks
     - dtdwrite
   * - Sync loss on live rows
     - Row exact map (beats 12 to 15), masks
     - synclive
   * - eps = 32 and the four-track rule
     - Block checker, descriptor
     - dead4, dr1, stall32
   * - eps above 32 from the mask and one missing row
     - Descriptor UNDECODED, host data
     - eps33
   * - More than four dead tracks
     - Descriptor ERASE_OFF, IRQ ERASE_OFF
     - dead5
   * - Extension row in error and erased
     - Descriptor, host data
     - row255
   * - Vote step and stall step
     - Descriptor post-processing rounds
     - miscorrect, vote2, stall0, stall24
   * - CAP, DEADLINE and PREEMPT ends
     - Descriptor, model decode with ``stop_h``
     - cap2, deadline, preempt
   * - Drop record over consecutive dropped blocks
     - Drop descriptor, CNT_DROPPED
     - hoststall, trackdie
   * - IRQ_STATUS clear in the cycle of a set of the same bit
     - Register shadow, read back at once
     - irqstorm
   * - BSQ_POP in the cycle of a push, queue partly full and full
     - Register shadow, STATUS read back at once
     - irqstorm
   * - Queue overflow, QUEUE_OVF and CNT_QUEUE_OVF
     - Register shadow
     - irqstorm
   * - Status bit masked by IRQ_EN
     - ``irq`` against the shadow in every cycle
     - irqstorm
   * - Reset during the syndrome pass, the decode and the drain
     - Decoder context and host data at the reset
     - resets
   * - Row beat, APB setup and host TREADY in the first cycle after reset
     - First-cycle check, stream checkers
     - reset, resets
   * - Late rows staged during the syndrome pass, during the first decode and
       after it ended failed, each block decoded again
     - Probe events at the moment of sending, descriptor REDECODED
     - rewrite
   * - Hold ended by HOLD, by a flush, by a MODE write and by free slots,
       and HOLD = 0
     - Re-decode pass against the window's close, hand-off time
     - holdend, holdflush, holdslots, hold0
   * - Copies arriving across each edge of the staging window, HOLD = 1,
       250 and its largest value
     - Staging decided per row at its arrival, no in-order syndrome pass
       started between the window's close and the re-pass
     - holdedge, holdsmall, holdmax, holdstress, holdtwo
   * - Rows staged for a block that ends clean
     - CNT_STAGED, no re-decode
     - stagedclean
   * - Rewrite queue full, and a row refused by it
     - ``cg_rwq``, OVERFLOW in the descriptor, CNT_RWQ_OVF
     - wovf
   * - MODE change requested while the old path is busy, in both directions
     - ``cg_mode``, STATUS.MODE_ACTIVE, ``hin`` and ``vfy`` held off
     - wmode, wmodepend, holdflush
   * - FULL_REWRITE and HOST_ERR cleared and raised again
     - ``cg_irq``, IRQ_STATUS at the end
     - wirq
   * - Flagged columns below, at and above FLAG_LIMIT
     - ``cg_flags`` in the solvers' front stage, descriptor dropped-column
       count
     - flagb1, flagtwopass, flagb2
   * - Flags inside E on both paths, extension row flagged, and flagged
       outside E below and at FLAG_LIMIT
     - ``cg_flags`` in the solvers' front stage, descriptor flagged-byte count
     - flagext, flagextat
   * - Dropped column
     - ``cg_flags`` in the solvers' front stage, CNT_FLAG_DROP
     - flagb2, flagtwopass

Every top-level test also samples the cover points below in covergroups,
which ``make coverage`` records with Verilator's ``--coverage-user``. The
read-path groups are in the probe (``dv/tb/sam_tb_probe.sv``). The write-path,
mode and interrupt groups are in a second bound module
(``dv/tb/sam_tb_cover.sv``), which samples the formatter's queue flags, the
mode and idle signals of the register block, IRQ_STATUS and the ``sts`` port.
``cg_flags`` is in a third module (``dv/tb/sam_tb_front_cover.sv``), bound
into ``sam_kes`` once for each solver, which samples the solver's front stage.
``cg_combine`` is in a fourth module (``dv/tb/sam_tb_combine_cover.sv``),
bound into ``sam_seq``, which samples the retention unit and the source map of
the combine. ``cg_ctx`` is in a fifth module (``dv/tb/sam_tb_ctx_cover.sv``),
bound into ``sam_top``, which samples the sequencer's decode contexts, entry
and arbiter, the solvers' hand-off to Chien-Forney and the yield of the
syndrome pass. Every test prints the hits of the second, fourth and fifth
modules in its figures, and the read-stream tests also print those of the
probe and the flag hits of each solver.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
   * - ``cg_block``
     - eps 0, 1 to 31, 32 and above 32. End converged, at the cap, by
       preemption, by the deadline, undecoded, and dropped (one per drop
       record). Extension row in error, and erased. Held block re-decoded.
       The two extension row bins come from the block's last decode: erased
       when row 255 is in the decoder context's erasure map as the decode
       starts, and in error when the column path writes a nonzero
       correction to row 255 while it is not in that map
   * - ``cg_open``
     - Two blocks open in ingest at once
   * - ``cg_vote``, ``cg_stall``
     - Vote release and stall solve on one and on two columns
   * - ``cg_rwq``
     - Rewrite queue empty again after holding entries, full (64 places
       taken), and overflowing (a row refused and counted in CNT_RWQ_OVF)
   * - ``cg_mode``
     - Change to read and to write, each after traffic in the old mode (a
       descriptor sent since the last change) and each requested while the old
       path was busy and taken once it was idle
   * - ``cg_irq``
     - Each IRQ_STATUS bit, RECORD to REDECODED, raised by its event and
       cleared by a write. A reset does not count as a clear
   * - ``cg_flags``
     - A column job with flags outside E whose union with E is below, at and
       above FLAG_LIMIT (bins of ``limit``), a job with flags on rows of E on
       each path (fast with flags on E only, and slow), a job with the
       extension row flagged, the extension row flagged outside E with the
       union below and at the limit, where row 255 joins the erasures, and a
       dropped column. Sampled in each solver's front stage in the cycle the
       core starts: as the job is taken when it goes straight to its steps,
       else one cycle after the compare of the union's count with
       FLAG_LIMIT. The limit bins come from that compare, the dropped bin
       from the dropped bit handed to the core, and the flags inside E and
       on the extension row from the job's flag map while byte flags are
       enabled
   * - ``cg_combine``
     - Release of the retained slot by each cause of the release table, taken
       from the release pulse and the cause terms of the same cycle: its
       combine, a re-read ending clean, RETAIN_RELEASE, a pending mode change,
       a block taking the slot, an unarmed copy passed by an opening after a
       flush and by a reposition (one bin each), an armed copy passed by a
       block above it, and a reset with a block retained. Each cause is also
       crossed with a flag that it was the only cause of its release.
       RETAIN_RELEASE and a pending mode change each have a bin for arriving
       while the combine owns the copy, where they are ignored. The combine
       decision in its own cycle: combined, refused with no copy kept,
       refused with an unarmed copy kept, refused with an armed copy that the
       re-read is not marked against, and refused with no other slot free. Every row of a combine at the end of its
       pass: chosen from read 1 at rank 1 to 4, from read 2 at rank 1 to 4,
       a tie at rank 0 to 4, a staged row of read 2 that wins over a higher
       rank of read 1, and a staged row that ties with read 1 at rank 4.
       The same rows in a cross of read 1's rank (0 to 4) with read 2's
       rank (0 to 4), where a staged row of read 2 ranks 4
   * - ``cg_ctx``
     - Arbitration at the column request and at the row job input, by the
       winning context and by the rule behind ``ctx.prio`` (first decode or
       older block), and at the solvers' hand-off by the winning context.
       Each early end (PREEMPT, DEADLINE, CAP) in each context. A block
       taken by each context while the other is busy (an overlap), a
       re-decode doing so in each context, and such a re-decode older and
       younger than the other context's block. Both contexts busy, two
       decode ends in one cycle, both records waiting to be written,
       DECODE.CONTEXTS changed to 1 and to 2 while a context is busy, a
       first pass and a re-pass waiting for a bank, a block offered with
       both contexts busy, with DECODE.CONTEXTS at 1 and context 0 busy and
       with it at 1 and only context 1 busy, and a re-pass yielding to a
       first pass

The cause terms are the retention unit's own, so the check that every release
pulse has at least one of them only keeps the bins complete if the release
expression changes. Whether a release was allowed is judged by the retention
reference, which takes the causes from the register writes, the slot events
and the mode registers, and compares RETAINED in every descriptor and every
RETAIN_STATUS read. The decision falls in exactly one bin, or the test fails.
Because a re-read is marked only against a kept, armed copy, and every
release and every new copy clears the marks, a lost mark is told apart by the
copy that the decision meets. The first three refusals are therefore all
refusals for a lost mark (the copy was released since the re-read opened),
except that a release in the cycle of the decision also counts as no copy
kept. The test fails when a marked re-read meets no armed copy.

The other causes have no bin while the combine owns the copy. A block above
the armed copy does not count once the re-read has opened, unless RETAIN_ARM
is written during the pass, an opening after a flush or a reposition releases
only an unarmed copy, and the owned slot is never allocated. A clean end would
need a third read of the block decoded within the pass. Their hits are still
printed with the test's figures.

The row ranks are computed from the source map's inputs by the rank rule
when the map starts. The test fails when the map's take or missing bits
differ from the rule one cycle later, and when the rows that the combine pass
takes from the retained slot differ from the rule with every row replaced by
a staged row ranked 4. A row of read 2 cannot be chosen at rank 0, because
read 1 then ranks at least as high, so that bin does not exist. All 25 pairs
of the rank cross can occur and none is ignored. Each read ranks its copy
from its own arrival, its own erasure mask and its own decode, and the two
reads of a block lose rows and tracks independently, so any rank of read 1
can meet any rank of read 2. A staged row adds nothing unreachable, because
it ranks 4, which an exact row of read 2 reaches as well. A combine
with a copy of another block number also fails the test. Each of these
checks counts as an assertion failure of the testbench.

The bins of ``cg_combine`` and the short tests that hit them are listed
below. A failing run stops before Verilator writes its coverage data, so
the bins of a test count only once it passes.

.. list-table::
   :header-rows: 1

   * - Bin
     - Tests
   * - ``release_cause.combine``
     - combinec1, combinec2, combine3 and every combining test
   * - ``release_cause.reread_clean``
     - retainclean, combine32
   * - ``release_cause.retain_release``
     - retainrefuse, retainswap, retainrelease
   * - ``release_cause.mode_pending``
     - combinec5
   * - ``release_cause.slot_taken``
     - retaintake
   * - ``release_cause.open_after_flush``
     - combinec4, flush
   * - ``release_cause.open_by_reposition``
     - combinec4
   * - ``release_cause.armed_block_ahead``
     - combinec4
   * - ``release_cause.reset``
     - retainreset
   * - ``decision.combined``
     - combinec1, combinec2, combinec4 and every combining test
   * - ``decision.refused_released``
     - retainrelease, retainrefuse
   * - ``decision.refused_unarmed``
     - retainswap
   * - ``decision.refused_not_reread``
     - retainswaparm
   * - ``decision.refused_no_slot``
     - retaintake
   * - ``cause_alone`` (each cause as the only one)
     - The tests of its ``release_cause`` bin
   * - ``ignored_while_owned``
     - combinec2
   * - ``row.read1_rank1``
     - combinerank
   * - ``row.read1_rank2``
     - combinec2, combinec4, flagcombine
   * - ``row.read1_rank3``
     - combinerank
   * - ``row.read1_rank4``
     - combinec2, combinec4, combine3
   * - ``row.read2_rank1``
     - combine3, undecodedcombine
   * - ``row.read2_rank2``
     - combinec1, flagcombine
   * - ``row.read2_rank3``, ``row.read2_rank4``
     - combinec2, combinec4, combine3
   * - ``row.tie_rank0``
     - combinerank
   * - ``row.tie_rank1``, ``row.tie_rank4``
     - combinec1, combinec2, combine3
   * - ``row.tie_rank2``
     - retainreset, combinerank
   * - ``row.tie_rank3``
     - combinerank
   * - ``row.read2_staged_over_read1``, ``row.tie_staged_rank4``
     - stagedcombine
   * - ``ranks`` with read 1 at rank 0
     - combinerank (against rank 0), combinec1 (against rank 2), combine3
       and undecodedcombine (against ranks 1, 3 and 4)
   * - ``ranks`` with read 1 at rank 1
     - combinerank (against ranks 0, 1, 3 and 4), flagcombine (against
       rank 2)
   * - ``ranks`` with read 1 at rank 2
     - combinemissing (against rank 0), combinec2 (against ranks 1, 3 and
       4), combinerank (against rank 2)
   * - ``ranks`` with read 1 at rank 3
     - combinemissing (against every rank), combineplain (against ranks 1
       to 4)
   * - ``ranks`` with read 1 at rank 4
     - combinemissing (against every rank), combine3 (against ranks 1 to 4)

Decode contexts
~~~~~~~~~~~~~~~

``cg_ctx`` takes the RTL's own signals in the cycle in which the design acts.
An arbitration bin counts every cycle in which both contexts offer a job at
that input and the arbiter is free to choose. At the column request and at
the row job input no job may be waiting there for a ready. At the hand-off
both solver cores must hold results of different
contexts, and neither may already be presented and waiting for Chien-Forney. The sequencer registers ``ctx.prio``, so
the rule behind it is taken from the first-decode flags of the cycle before:
the first-decode rule when exactly one context is in h < 2 of a first
decode, otherwise the older-block rule. The solvers see only ``ctx.prio``,
so their bins name the winner alone. A change of DECODE.CONTEXTS is taken
from ``cfg.two_contexts``, so a write of the value already stored has no
bin. The other bins count each occurrence once, in the cycle it begins.

Five bins are waived in ``dv/coverage_waivers.txt`` with their reasons.
They can be reached, but no short test reaches them. The row job bin of
context 1 winning by the older block needs both contexts in a row pass at once
while context 1 holds the older block and the first-decode rule does not
decide. Context 1 holds the older block only after context 0 has ended its
block and taken a younger one, and the row passes of a decode past h = 2 last
a few jobs. The other four need two decodes aligned to the cycle. A lone
solver result is
taken or held at once, so the hand-off priority decides only when both cores
finish in the same cycle, which the ``kes`` unit test drives with each
context as ``ctx.prio``. Two decode ends in one cycle need both pass
boundaries in that cycle, and two records waiting need the second end within
the four cycles of the first record's write. The coverage report marks these
bins as waived while they stay at zero.

.. list-table::
   :header-rows: 1

   * - Bin
     - Tests
   * - ``arbitration_point.col_ctx0_first``, ``col_ctx1_older``
     - yieldrewrite, ctxyield, ctxcombinebusy
   * - ``arbitration_point.col_ctx0_older``
     - concurrent8, ctxends, ctxcount, preempt
   * - ``arbitration_point.col_ctx1_first``
     - concurrent8, ctxdeadline, ctxredoyounger
   * - ``arbitration_point.row_*``, ``key_ctx0``, ``key_ctx1``
     - Waived
   * - ``early_end_point.preempt_ctx0``, ``preempt_ctx1``
     - preempt, ctxpreempt
   * - ``early_end_point.deadline_ctx0``
     - deadline, early
   * - ``early_end_point.deadline_ctx1``
     - ctxdeadline
   * - ``early_end_point.cap_ctx0``
     - cap2, trail
   * - ``early_end_point.cap_ctx1``
     - trail, ctxreuse
   * - ``entry_point.overlap_ctx0``
     - trail, ctxdeadline, ctxredo0
   * - ``entry_point.overlap_ctx1``
     - concurrent8, trail, ctxdeadline
   * - ``entry_point.redecode_beside_ctx0``
     - ctxredo0
   * - ``entry_point.redecode_beside_ctx1``
     - ctxredo, yieldrewrite, ctxredoyounger
   * - ``entry_point.redecode_older``
     - ctxredo, yieldrewrite, ctxredo0
   * - ``entry_point.redecode_younger``
     - ctxredoyounger
   * - ``occasion_point.both_busy``
     - trail, concurrent8 and every test with an overlap
   * - ``occasion_point.ends_together``, ``records_waiting``
     - Waived
   * - ``occasion_point.contexts_to_one_busy``
     - ctxcount
   * - ``occasion_point.contexts_to_two_busy``
     - ctxcount, ctxreuse
   * - ``occasion_point.first_pass_waits_bank``
     - preempt, ctxpreempt, ctxcount, ctxevents, ctxstaged
   * - ``occasion_point.repass_waits_bank``
     - ctxrepasswait, ctxrepassorder
   * - ``occasion_point.block_waits_both_busy``
     - ctxdeadline, preempt, ctxpreempt, ctxrepassorder
   * - ``occasion_point.block_waits_contexts_one``
     - ctxcount, ctxreuse
   * - ``occasion_point.block_waits_context1``
     - ctxcount
   * - ``occasion_point.repass_yields``
     - yieldrewrite, ctxyield, ctxredo, ctxstaged

Syndrome accumulation
~~~~~~~~~~~~~~~~~~~~~

``cg_acc`` in ``sam_tb_acc_cover`` is bound at ``sam_top`` and reads only
interface signals there: the fallback pulses of ``stat``, the open and close
of ``slot_bus``, ACCUM.ENABLE from ``cfg``, and the requests, starts and
done of ``synpass`` with ``accum_pending`` and ``accum_ready`` of each slot.
A hand-over is a start with ``start_accum`` that is neither a re-pass nor a
combine, and it lasts to the next done of a first pass. Its sparse pass
kind is taken from ``start_missing`` and from ``done_flagged``, so a
hand-over whose flags all lie outside the flagged-byte count would be binned
as without flags. The occasion bins are read as follows. An open with
ACCUM.ENABLE set, with both accumulators taken and one of them by a closed
block, that is not followed by a NONE fallback within 8 cycles waits for a
hand-over. A hand-over request that the pass unit holds back is the nearest
view of a hand-over waiting for a bank, because the free banks are not on
an interface at the top. Both accumulators hold closed blocks when the
hand-over in progress and the slots with ``accum_ready``, or with
``accum_pending`` after their close, number two or more. Each occasion is
counted once, in the cycle it begins. The bins that would need the free
banks or the accumulators' own state use these views because the signals
that would decide them exactly (the bank free flag of the sequencer's slots
and the accumulator owner of each slot in the store) are inside units.

.. list-table::
   :header-rows: 1

   * - Bin
     - Aimed at by
   * - ``cause_point.disabled``
     - accfbdisabled, accenablemid
   * - ``cause_point.none``
     - accfbnone
   * - ``cause_point.duplicate``
     - accfbdup, accdupclean, accmalformed
   * - ``cause_point.overflow``
     - accfbovf, accflushrow, accbankflags
   * - ``sparse_point.handover_only``
     - accdupclean, accflush and most others
   * - ``sparse_point.missing_only``
     - accmissing, accnextfirst
   * - ``sparse_point.flags_only``
     - accflaglimit
   * - ``sparse_point.missing_and_flags``
     - Not hit by these tests. accbankflags is not one, because its flagged
       blocks have no missing row
   * - ``occasion_point.open_waits_for_handover``
     - accfbnone (2), accflush, accbacktoback, accfbovf
   * - ``occasion_point.handover_held_back``
     - accfbnone (3), accflush, accbacktoback, accmissing, accnextfirst
   * - ``occasion_point.both_accumulators_closed``
     - accflushrow (2), accfbnone, accfbovf, accflush, accbacktoback,
       accmissing, accnextfirst. A first count that took a hand-over
       together with its own slot's ready bit hit it in every test

Target measurements
-------------------

Each target is measured by the test named here, which prints the figure and
fails when the target is missed.

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
     - Command
   * - One block per 17,440 cycles over 64 blocks, four dead tracks and one
       flipped bit per eight live rows
     - Block throughput
     - ``make test-top-throughput``
   * - First two half-iterations within 10,000 cycles of the last row
     - Block close to end of half-iteration 2
     - ``make test-top-throughput``, ``make test-top-dead4``
   * - Clean channel: two full-block reads per block, no solver cycle
     - Buffer word reads per block, solver and Chien cycles
     - ``make test-top-clean``
   * - Solver and Chien enables at most 5% of block time at one flipped bit
       per 20 rows
     - Activity
     - ``make test-top-activity``
   * - Random track declared dead within 64 of its rows
     - Track declared dead after its failure
     - ``make test-top-throughput``, ``make test-top-trackdie``
   * - Live track at one flipped bit per row never declared dead
     - Tracks ever dead
     - ``make test-top-livetrack``
   * - Line rate with four dead tracks and one flipped bit in each of 28 live
       rows, every block clean with the data written
     - Clean blocks, block close to end of half-iteration 2, decoder cycles
     - ``make test-top-linerate``
   * - One block per 17,440 cycles and the first two half-iterations within
       10,000 cycles with three dead tracks, flagged bursts and one flipped
       bit per eight live rows
     - Block throughput, block close to end of half-iteration 2, solver
       cycles per column job
     - ``make test-top-flagthroughput``
   * - Every block clean with the data written when every column holds 17 to
       30 wrong bytes, most of them flagged, and no live track declared dead
     - Clean blocks, lowest exact count of a filled detector window
     - ``make test-top-flagbenefit`` (and ``make test-top-flagbenefit0`` at
       FLAG_LIMIT 0 for comparison)
   * - Long-decode blocks beside four-dead-track blocks with two contexts: no
       drop, no early end, every block at h = 2 within 10,000 cycles of its
       last row
     - Decode contexts line (last row to h = 2, wait for a context,
       CNT_OVERLAP)
     - ``make test-top-concurrent8``, ``make test-top-concurrent``

The two-context streams were run on the merged design with the sequencer's
two contexts. ``concurrent1`` writes DECODE.CONTEXTS to 1 and requires none of
the figures.

.. list-table::
   :header-rows: 1

   * - Run
     - Last row to h = 2, highest and mean
     - Past 10,000
     - Longest wait for a context
     - CNT_OVERLAP
     - Early ends and drops
   * - ``make test-top-concurrent8``
     - 8,572 and 7,838 cycles
     - 0 of 8
     - 0 cycles
     - 2
     - none
   * - ``make test-top-concurrent``
     - 8,595 and 7,846 cycles
     - 0 of 64
     - 0 cycles
     - 16
     - none
   * - ``make test-top-concurrent1``
     - 12,088 and 8,718 cycles
     - 16 of 64, each right behind a long-decode block (12,029 to 12,088)
     - 3,215 cycles
     - 0
     - none
   * - ``make test-top-deadchain``
     - 8,595 cycles highest over the eight four-dead-track blocks
     - 0 of 8
     - 0 cycles
     - 3
     - the three long-decode blocks end by DEADLINE, 29,036 to 29,091
       cycles after their syndrome passes

A long-decode block of 150 links takes 29,378 to 29,738 cycles from its take
to its end in ``concurrent`` beside the other context's blocks, against 23,437
to 23,475 in ``concurrent1`` with one context, because the two contexts share
the solvers, Chien and the row unit. The two in ``concurrent8`` take 29,497
and 29,502 cycles. The long-decode blocks of 172 links in ``deadchain`` take
31,846 to 31,901 cycles. Each 64-block stream took 3 to 7 minutes of wall time
on the coverage build, run three at a time, and ``deadchain`` took 41 s.

Coverage, proofs and mutants
----------------------------

``make coverage`` merges the line coverage and the covergroups of every unit
test and short top-level test. It takes the data that ``make test`` left on the
same builds, and first runs, side by side (``JOBS`` at a time), every test whose
data is missing or older than its testbench build or its test file. Only
passing runs are merged. Only the synthesizable
RTL is counted, so the macro models and the bound checkers are left out. The
target fails below 90% of the RTL's lines or branches, on a failing run that
its entry in the known issues does not excuse, on a cover point that no run hit, and on a waiver
whose line no longer matches. The waivers are in ``dv/coverage_waivers.txt``,
and a waiver without a reason is refused.

The report in ``build/cov/report.txt`` gives the figures per file and unit,
lists the lines and branches not covered and every cover point with its hits,
and ends with the cover points not hit, each by covergroup, coverpoint and bin
(for example ``cg_rwq.queue.full``). Each run prints its exit code and time,
and the times are kept in ``build/cov/times``. The next ``make coverage``
starts the runs that took longest first, so that a long test such as
``queuefull`` does not start last while the other jobs sit idle. The
top-level testbench build and ``queuefull`` are the longest path of the
target.

``make formal`` runs every SymbiYosys file in ``formal/``, side by side on
``JOBS`` workers (the number of cores by default, and its share of the cores
in CI), and judges them when all have ended. Each property is an immediate
assertion in a small harness around one unit, and a bounded proof gives its
depth in the first line of its ``.sby`` file. The newer files also run a
cover task, which must reach the cases that matter (back-to-back updates of one
column, a clear while busy, a read of a later descriptor, a long decoder step),
so that a proof cannot pass on assumptions that exclude them. A proof that
fails, ends in an error or stays undecided fails the target, unless it is
listed in the known issues.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Kind
   * - ``buf_corr``
     - Every correction of the buffer's correction engine lands exactly once,
       and has landed once its slot's pending count is zero
     - Bounded, 12 cycles
   * - ``kes_handshake``
     - A solver result is held, unchanged with its slot and context, until
       taken, and two results of different contexts ready while none is held
       leave in the order of ``ctx.prio``
     - Unbounded, induction
   * - ``kes_front``
     - The rows fed to a solver's erasure steps are the map chosen by the
       byte-flag rule for the job's context, each once, with its count and
       dropped bit, at 16 rows with jobs of both contexts
     - Unbounded, induction at depth 6
   * - ``seq_slots``
     - One queued block per held slot, ordered pointers
     - Bounded, 20 cycles
   * - ``seq_progress``
     - Every block the decoder takes ends within 126 cycles, in at most nine
       steps of at most 14 cycles each, at the small sizes below
     - Unbounded, induction at depth 16
   * - ``csyn_upd``
     - Every column-syndrome update lands exactly once in its own column,
       unless a clear of that column follows it, and this holds as soon as
       the ``upd_busy`` bit of the column's bank is low, whatever the other
       banks hold
     - Bounded, 9 cycles
   * - ``acc_term``
     - Every product of the accumulator's term unit equals byte *
       alpha^(j(254 - r)), and zero for row 255, for every row, byte, lane and
       j. Each product is compared with the package multiplier applied to the
       byte and a power taken from antilogs built by doubling 1, and that
       multiplier is compared with a shift-and-reduce product for every pair
       of bytes
     - Complete, a 3-cycle run from any state of the feed-forward pipeline
   * - ``acc_ctrl``
     - An accumulator adds a row at most once per slice, and only after
       ingest accepted it into the block that holds or waits on the
       accumulator, for one watched row of one watched slot
     - Bounded, 15 cycles, which reaches the adds of the first eight slices
       of a row
   * - ``out_queue``
     - Descriptors leave the drain's queue in push order, with their own
       slot, drop flag and words, and the queue never overflows
     - Unbounded, induction at depth 6
   * - ``seq_retain``
     - The retained slot is never allocated to ingest while it is retained
       and never offered while a combine owns it. It is released once per
       retention, only by the end of the combine pass while a combine owns
       it, and at most one block is retained. The decoder offer keeps block
       order: a re-decode whose re-pass has ended is offered first, otherwise
       the oldest block whose first pass has started, and no block that
       opened before it still waits for its first decode
     - Unbounded, induction at depth 3
   * - ``seq_owner``
     - With two decode contexts, a bank serves one block: the contexts never
       share one, and a running syndrome pass shares its bank only with the
       context that decodes the same slot. A slot is in one context at most,
       and a block offered to the contexts is in neither
     - Bounded, 20 cycles
   * - ``seq_entry``
     - One block enters decode per cycle, only while offered and into a free
       context, only while fewer contexts than DECODE.CONTEXTS are busy, and
       whenever that holds. Context 1 takes a block only while context 0 is
       busy, and the context that takes a block is busy in the next cycle
     - Unbounded, induction at depth 5
   * - ``seq_arb``
     - The engine arbiter keeps one row table load in flight, starts each
       requested load once with its context's slot and returns its done to
       that context alone. Each job reaches the engine with its own
       context's fields, a handshake there belongs to that context alone,
       contention goes to ``ctx.prio`` (at the row job input whatever either
       context has in flight) and descriptor writes go one at a time
     - Unbounded, induction at depth 4

The update proof watches syndrome 0 of one column chosen by the solver, with
one marked update of value 1 among zero-valued ones. The path is linear and
its control ignores the values, so this covers every value, and syndrome 0
sums the row values, so a lost, duplicated or misdirected update shows there.
The queue proof writes the push number and word index into the low byte of
every descriptor word. For induction it also asserts that the pointers and the
staging stage follow the push, commit and pop counts, and that every queued or
staged word in the RAM holds its own number, so the proof covers the full
queue and the pointer wrap at the design's 16 entries. The same properties run
in simulation as concurrent
assertions: ``sam_out_queue_checker`` in ``rtl/out`` is bound in
``make test-unit-out`` and the top-level tests. ``sam_csyn_flow_checker`` in
``rtl/csyn`` is bound in ``make test-unit-csyn`` and the top-level tests, and
checks each bank once its own ``upd_busy`` bit is low.
``sam_kes_checker`` in ``rtl/kes`` holds the properties of the front-stage
proof at the full size and is bound in ``make test-unit-kes``,
``make test-unit-coldec`` and the top-level tests. ``sam_kes_core_checker``
beside it is bound in the same runs and checks that each core's registered
erasure test and step coefficient, formed a cycle ahead, equal the values
that the step would form from its count, step, last locator and discrepancy.

Progress
~~~~~~~~

The progress proof runs one decode context, ``sam_seq_dec`` as the
sequencer instantiates it, with its pass control, erasure context, byte flags,
post-processing and bank selects. Every bank shows the same column map,
update status and deadline, so the context's bank select passes them through
whichever bank it holds, and a ``defparam`` sets the settle count. A block
moves through steps: the context, the row-table load, each pass and the
judge. The harness counts the cycles of the
block from its take to its end and of the current step, and asserts that the
step count follows from the decoder state, h and the post-processing rounds.
This lets induction close at a depth just above one step instead of a whole
block. The sizes are small:

.. list-table::
   :header-rows: 1

   * - Setting
     - Value in the proof
   * - CAP
     - 3, the smallest cap that reaches post-processing
   * - DEADLINE and VOTE
     - Free, held from reset
   * - Preemption requests
     - Free in every cycle
   * - Settle cycles at a pass boundary (``SETTLE_CYCLES``)
     - 2 (8 in the design)
   * - Nonzero column syndromes
     - Columns 0 and 16
   * - Nonzero row syndromes and erased rows
     - Rows 0 and 1, no masked track
   * - Partner latency
     - 2 cycles

The solver, Chien, row and syndrome units are free partners that keep the
rules of the interface specification: a request is taken within 2 cycles,
every answer follows a job and comes within 2 cycles, corrections, syndrome
updates and buffer writes end within 2 cycles of the last answer, and the
syndrome pass of the block and the row-table load end within 2 cycles. The
bound grows with these figures. It is not a measure of the design's speed. The
cover task reaches a pass step of 12 cycles, the vote pass and a block end.

The same property runs in ``make test-unit-seq`` and every top-level test
through ``sam_seq_dec_checker``, bound once for each decode context, with
figures that fit the real partners: every step ends within 32,768 cycles, and a block ends within (4 x CAP + 3) steps, or within DEADLINE
plus 9 steps when DEADLINE is set and that is less. The block bound is checked
only while CAP and DEADLINE keep the values they had when the block was taken.

Retained slot
~~~~~~~~~~~~~

The retention proof runs the slot module, the retained-read module and the
descriptor store together, wired as in the sequencer, at the design's sizes
(six slots, 16 queue entries, three banks). The store's RAM is cut out, so every
descriptor word read back is free, REREAD bit and block number included. The
other units are free partners that keep only the rules below.

.. list-table::
   :header-rows: 1

   * - Partner
     - Rule in the proof
   * - Ingest
     - Opens a block only in the offered slot, drops a block in any cycle
       without an opening (with a slot offered too, as when its four trackers
       are busy), reports a reposition only with an opening and closes only a
       filling slot. Block numbers are free
   * - Syndrome pass
     - One pass at a time, started when idle and done in any later cycle. A
       re-pass may report a replaced row, and a combine pass any taken rows
   * - Decoder
     - Takes an offered block when idle, ends it once its bank is done and
       finishes when the store has written its descriptor. Failed and early
       are free
   * - Drain and hold unit
     - The descriptor is taken in any cycle it is offered, a handed slot is
       freed in any cycle, and the staging windows are free
   * - Registers
     - RETAIN.ENABLE, the arm and release pulses, the flush and a pending
       mode change are free in every cycle

To close the induction, the harness also asserts how the queue, the store and
the combine relate. Each held slot has one live queue entry, which lies in the
region of its state (waiting for its pass, passed, or taken by the decoder). A
pass request names the closed block at the pass pointer or a slot waiting for
its re-pass. The store loads and holds only the head entry, whose block has
ended or waits for its combine decision. From the decision to the end of its
pass a combine keeps its re-read at the head with the store empty, and a
re-pass runs in the pass engine.

The proof passes in about 50 s of CPU time. Its store invariant fails when a
combined re-read still counts as an ended head in the cycle after its map,
because the store then loads the re-read's first-decode descriptor again and
offers it to the drain during the combine pass. A drain that stalls through
the pass then takes it and retains the slot being decoded.

The properties are concurrent assertions in ``sam_seq_retain_checker`` in
``rtl/seq``, which is bound in ``make test-unit-seq`` and the top-level tests.
``a_keep_state``, ``a_keep_owned_alloc`` and ``a_owned_not_offered`` cover
ownership, ``a_release_valid``, ``a_release_one_cause``,
``a_owned_no_release``, ``a_combine_owned`` and ``a_kept_until_release`` the
release, ``a_one_retained`` the single retention, and ``a_hand_ended`` the
hand-off of an ended block only.

Decode contexts
~~~~~~~~~~~~~~~

The ownership proof runs the slot module with its bank pool and entry order
at the design's sizes, beside two free decode contexts. A context takes any
offered block while it is free, ends once its bank's pass is done, in the
same cycle as the other context or not, and finishes in a cycle of its own.
Ingest, the syndrome pass (one at a time), the drain and the staging windows
are the free partners of ``seq_slots``, and the slot module and these
partners come from one include, ``formal/sam_seq_slots_harness.svh``, that
``seq_slots``, ``seq_owner`` and ``seq_retain`` share. The cover task reaches
both contexts busy while a pass runs, and both contexts ending in one cycle.

The arbiter proof runs ``sam_seq_arb`` alone. Its contexts hold an offered
job until it is taken and ask for one table load at a time, keeping its
slot, and the row unit finishes only the load in flight. An offered row job
holds until it is taken, the row input carries a job whenever a context
offers one, and contention goes to ``ctx.prio`` whatever either context has
in flight. The cover task reaches a column request and a row job of context
1 taken while context 0 offers one too, a row job of context 0 taken in the
cycle after one of context 1 while context 1 still offers, and a load that
waited for another.

The proofs of this section run through ``make -f formal/formal.mk formal``,
which takes every ``.sby`` file in ``formal/``. Their CPU times, as
SymbiYosys reports them on a machine shared with other runs, are below.

.. list-table::
   :header-rows: 1

   * - Proof
     - CPU time
   * - ``seq_owner``
     - 77 to 79 s for the bounded task, and 7 s for the cover task run
       alone (86 s as SymbiYosys reports it beside the bounded task)
   * - ``seq_arb``
     - 1 s for each task
   * - ``seq_entry``
     - 15 s for the induction and 31 s for the cover task

The ``seq_entry`` figures and those below come from each proof's own
``build/formal/NAME.result`` target of ``make -f formal/formal.mk``, on a
machine at a load of 17 to 24 on 8 cores, before and after the entry proofs
and the shared harness. The ``seq_slots`` pair ran side by side, and the
others at different times of the same session, so a difference of about
10 % is within the spread of these runs. The whole ``make formal`` was not
run.

.. list-table::
   :header-rows: 1

   * - Proof
     - CPU time before
     - CPU time after
   * - ``seq_slots``
     - 123 s
     - 133 s
   * - ``seq_owner``
     - 264 s bounded, 24 s cover
     - 281 s bounded, 29 s cover
   * - ``seq_retain``
     - 87 s
     - 107 s, with the block-order properties
   * - ``seq_progress``
     - 242 s induction, 109 s cover
     - 241 s induction, 112 s cover
   * - ``seq_entry``
     - Not present
     - 15 s induction, 31 s cover

The properties are concurrent assertions in ``sam_seq_ctx_checker`` in
``rtl/seq``, which is bound into ``sam_seq`` in ``make test-unit-seq`` and
the top-level tests. ``a_ctx_banks``, ``a_pass_banks`` and ``a_pass_start``
cover the banks, and ``a_ctx_slots`` the slots. ``a_job_tags`` and
``a_result_tags`` check that every job leaves and every result returns with
its context's slot, ``a_no_extra`` that a result comes only with a job of
its kind in flight for its context, and ``a_none_lost`` that a context holds
no job once free. ``a_pass_end`` checks that h rises only with none of the
context's jobs in flight, and ``a_one_load``, ``a_load_done`` and
``a_load_ctx`` that one table load is in flight, for a context that holds
the named slot. Each is written as one expression, and the ownership proof
takes the same module with ``IMMEDIATE`` set, which turns them into
immediate assertions. The proofs do not cover the job accounting and the
pass end on the decode contexts themselves, which are checked in simulation
only.

The entry rule is proved in two parts. Block order is a property of the
slot module's offer alone, which reads slot states and queue pointers and
not the contexts, and it is proved in ``seq_retain``, whose induction already
places every held slot's queue entry in the region of its state. That
harness also asserts that each slot's queue place names its own entry. By
induction this covers every depth, where ``seq_owner`` is bounded at 20
cycles. A copy of the slot module that offers a first decode ahead of a
waiting re-decode fails the induction of ``seq_retain`` on ``a_offer_redo``.
Its base case of 3 cycles cannot reach a re-decode, so the fault shows only
as an induction trace there. A copy of ``seq_owner`` with the same checker
added failed on the same fault at step 12. The binding part,
``seq_entry``, runs the whole ``sam_seq`` with both decode contexts and the
engine arbiter. The slot module, the hold and retention units, the source
map, the deadline counters, the descriptor store and each context's erasure
context, byte flags and post-processing are cut out, so the offer and every
output of these units are free in every cycle, and every input of the
sequencer is a free input of the harness. The induction also
asserts that each context is busy exactly while its pass control holds a
block. The cover task reaches a take into context 1 beside a busy context 0,
a block waiting with DECODE.CONTEXTS at 1 while only context 1 is busy, and a
take into context 0 after it has finished a block while context 1 is busy.
A copy of ``sam_seq`` that gives an offered block to context 1 whenever
context 1 is busy fails ``seq_entry`` at step 3.

The entry rule's concurrent assertions are in ``sam_seq_entry_checker`` in
``rtl/seq``, bound into ``sam_seq`` in ``make test-unit-seq`` and the
top-level tests. ``a_offer_redo``,
``a_offer_started`` and ``a_offer_oldest`` cover block order, and
``a_take_one``, ``a_take_free``, ``a_take_first``, ``a_take_room``,
``a_take_ready`` and ``a_take_held`` the binding. ``seq_retain`` and
``seq_entry`` take the module with ``IMMEDIATE`` set, and its ``OFFER`` and
``BINDING`` parameters select the part that each proof checks. With the
checker bound, ``make test-unit-seq``, ``make test-top-ctxcount``
(DECODE.CONTEXTS written 2 to 1 and 1 to 2 while busy) and
``make test-top-ctxredo`` (two re-decodes) passed with no failed assertion.
The other top-level tests were not run with it.

.. list-table:: Proofs of the write path and the port owners
   :header-rows: 1

   * - Proof
     - Property
     - Depth and result
   * - ``fmt_rwq``
     - Rewrite queue: two tracked pushes, named by a block and row that no
       other push carries, are each popped at most once, only while pending
       and never after their slot's purge, the later one never ahead of the
       earlier. A pending entry stays live in its place between head and tail,
       a stale entry never returns, and a push is never taken while ``full``
       is reported. The head registers hold the entry at the read pointer
       while it is live, and a live head lies inside the queue, which lets
       the head's valid leave out the empty test.
     - Unbounded, induction at depth 3 on bitwuzla, in about 100 s of CPU.
       This covers the full queue, the refused push and the pointer wrap at
       the design's 64 entries, which the bounded proof at 10 cycles on
       yices never reached. The bound checker in ``make test-unit-fmt``
       checks the same full case in simulation (case queue overflow).
   * - ``port_owner``
     - Buffer port and descriptor muxes: the unselected path sees no grant,
       response, hand-off or slot release, a read response goes to the client
       that issued the read, and a slot release goes to the source that handed
       the slot. The owner is assumed to change only as the mode change rule
       allows (no read response due, no descriptor waiting, no slot held by
       the drain), which the top-level checkers assert.
     - Induction at depth 4, passes in about 30 seconds.

The same properties are concurrent assertions in the bound checkers of the
formatter and the top level, against a reference of the queue that numbers
every push, and run in the unit and top-level tests.

``make mutants`` runs ``scripts/mutants.py run``. It plants each row of
``dv/mutants/mutants.tsv`` whose unit is listed in ``dv/mutants/ready.txt``
and runs the unit test named in the row. The rows of one test share one
selected build of its testbench. In that build each row's change is taken only
while the plusarg ``+mutant=N`` names the row (``+mutant=93`` for M93), and
with no row named every line computes what the product computes. The changed
part of the row's line, an ``if`` condition, the right-hand side of an
assignment or a group in parentheses, is replaced by
``(sam_mutant_pkg::selected == 93) ? (new) : (old)``. A change that goes on to
the next lines takes them into the same replacement, and the lines it takes
are left empty, so the numbering stays. A row that fits none of these, or
shares its line with another row, is planted in its own copy of the tree and
built on its own, as every row is with ``--plain`` or ``--keep``.

First every named test must pass on its selected build with no row named, and
its time sets the wall-clock limit of its rows (four times as long, at least
300 and at most 1,200 seconds). When the selected build does not build or
does not pass, the test's rows are built on their own after a baseline on the
product. The runs take ``JOBS`` workers, every core by default, and each test
build has two compile jobs, with the C++ compiled at ``-Og``. A test's rows
start as soon as its own baseline has passed, and a free worker takes a row of
the slowest test first. When ccache is installed, the copies share their
compiled objects, so a row built on its own compiles again only the files that
its change touches.

A build starts beside others only while the machine has 1.8 GiB available for
it beyond a reserve of 2 GiB, and at most as many builds run at once as fit in
half the machine's memory (six on 24 GiB). The largest builds, two compile
jobs of ``csyn`` and ``seq``, peak at 1.75 GiB and 1.2 GiB, summed over their
processes. A row that timed out, that hung until the watchdog stopped it or
whose build was stopped by the machine (a killed compiler or a lack of memory,
not a compile error) runs once more at the end, alone and with the full limit
of 1,200 seconds, and its second verdict counts. The log gives both attempts.
The last lines give the wall-clock time and the CPU time of the run, then
each reason that fails it and each row that fails it with its verdicts. Each
row ends in one of these verdicts.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
   * - killed
     - The test failed a check
   * - survived
     - The test passed
   * - watchdog
     - The test hung and only its cycle watchdog stopped it, which is no kill
   * - timed-out
     - The wall-clock limit ended the test, which is no kill
   * - build-stopped
     - The machine stopped the build, which is no kill
   * - no-build
     - The mutant does not build, so the row must be pruned

The target fails when a row is neither killed nor waived, when the table
holds more than two waivers, when a waived row is killed or hangs, when a row
does not build or its line is gone, and when a test fails on the unchanged
tree. A waiver is written in the row's last column with its reason, and only
for a mutant proved equivalent. The table holds two waivers, M17 and M49,
and ``make formal`` proves both again. ``make mutant-equiv-ID`` runs the proof
of one row, picked by the file that the row mutates.

.. list-table::
   :header-rows: 1

   * - Row
     - Mutant
     - Proof
   * - M17
     - Default of the buffer's drain word select
     - The buffer and the mutant, each in a wrapper that drops requests
       outside the buffer's port rules (slot below 6, slice below 11, column
       below 175), with the slice banks as black boxes. Yosys's equivalence
       passes prove every register and output equal. The same check fails on
       M16, a real fault.
   * - M49
     - Flush term of the drop record's open flag in ``sam_seq_slots``
     - A miter of the product and the mutant with the same inputs from reset
       and no other constraint, proved by k-induction (SymbiYosys, smtbmc
       with bitwuzla, depth 2). The miter asserts every output and every
       register pair equal, except the open flag, which may differ only while
       the spill record is valid. A valid spill record keeps the queue level
       at 15 to 17, so neither the drain head nor a merge reads the flag
       then, and the spill push writes it again. A version of the line that
       drops the flush from the idle branch fails the same miter (a
       counterexample at step 3).
   * - M37
     - Reset value of the flag beat valid in ``sam_ing_flag`` (not waived)
     - A miter of the flag tables with the tables replaced by a check of
       their inputs, proved by k-induction (depth 2) under the ingest's rule
       that a table write follows an even beat since reset, which loads the
       whole pair word, and then an odd beat or the last beat, which sets its
       upper half. The lower half of the pair word is compared after an even
       beat and the whole word after a later odd or last beat. The same check
       fails on M38 and M39. Without the rule
       the pair word differs from the second cycle after reset, so the mutant
       is not equivalent at the module's ports.
   * - M56
     - Upper half of the pair word on an even beat in ``sam_ing_flag`` (not
       waived)
     - The M37 miter, under the same write rule.
   * - M61, M62
     - Reset values of the retained copy's exact map and block number in
       ``sam_seq_retain`` (not waived)
     - A miter of the product and the mutant, proved by k-induction (depth 2)
       with no constraint on the inputs. It asserts every output and register
       pair equal, except the exact map, which is compared from the first
       copy on, and the block number, which is compared from the first copy
       on and read only while the copy is armed. Changing the copy's slot
       fails the same miter.
   * - M72
     - AND of the kept head's live term in ``sam_fmt_rwq`` (not waived)
     - A miter of the product and the mutant, proved by k-induction (depth 2)
       with no constraint on the inputs. Besides the register pairs, it
       proves that the head is live exactly when its entry is, that live
       entries lie between the pointers, and that the head's slot select
       matches its entry, so the two forms of the term never differ.

``build/mutants/results.tsv`` keeps the verdicts of the last run.

The table is drawn once per unit with a seeded shuffle. When the tests of the
write path pass, ``scripts/mutants.py draw enc fmt`` adds three rows for each
(one control and two datapath lines of ``sam_enc``, two control and one
datapath line of ``sam_fmt``) without touching the existing rows, and
``--dry-run`` shows the draw first. A new feature adds rows over its own lines:
``scripts/mutants.py draw --changed-since REV --seed 22 ing csyn kes chf seq
csr`` drew M37 to M54 (each unit's usual share) from the RTL lines changed for
byte flags, the registered APB read and the queue timing since the release.
Seed 24 drew M55 to M72 over ing, csyn, seq, buf, csr and fmt from the lines
changed for combining two reads, the row flag store, the buffer arbitration
and the rewrite queue.
The default seed, 20, drew M129 to M137 over ing, seq and csyn from the lines
changed for the row cut by a flush, the closing slots that ingest names for
the staging window and the pipelined scanners of the sparse pass. Their unit
tests kill all nine, which leaves 131 rows in the table.
Numbers of rows that left the table are never used again. A row leaves the
table only if its mutant does not build or its line is gone
(``scripts/mutants.py prune``).

Every unit testbench uses the package ``dv/unit/sam_unit_pkg.sv`` for its
seed, checks, cases, progress lines, watchdog and final verdict, and
for the stimulus and reference helpers that more than one testbench needs:
random words, field arithmetic built from the polynomial apart from the design
tables, the row and column locators, and the C1 syndromes and parity of a row.
The row, coldec, kes and csyn testbenches also use ``sam_unit_ctx_pkg``,
whose ``clear_contexts`` idles every decode context. It is a package of its
own because the other testbenches do not compile the context interface. The
buffer testbench and the top-level probe read the buffer's macro words
through the same include file, ``dv/unit/buf/sam_buf_words.svh``.
The fmt testbench opens its cases with a helper of its own. A failed check
prints ``NAME: ERROR``, a hang prints ``watchdog``, and the last line is
``NAME: N passed, N failed``. The first figure counts the passed checks
and cases, the second the failed checks.

Continuous integration
----------------------

``.ci/run`` installs the Debian and Python packages that the build needs,
checks the tools and prints the number of cores and the load. It then runs
``make lint``, ``make elab``, ``make test`` and ``make coverage`` in turn, each
with every core. ``make formal``, ``make mutants`` and ``make test-sim-assert``
follow side by side, the mutants with every core and the other two with a
quarter of the cores each (at least one job). These three write their logs to
``build/ci/``, and the logs are printed in full when all three have ended. The
wall and CPU time (user and system, children included) of every stage is
printed as the stage ends and again at the end of the run, followed by the
CPU time of the whole run. For each of the three that failed, the lines of its
log that name a failure and its last 20 lines follow, so the end of the output
names the failing tests, proofs or mutant rows. The run fails when any target
fails or cannot run.

CI stops a run after two hours, and a CI machine can have two cores, so the
whole run must stay within three CPU-hours. Each simulator is therefore built
once per run:

* ``make test`` runs every unit test and short top-level test on one build
  per testbench with assertions, the bound checkers and coverage
  (``build/tb`` and ``build/unit/NAME``). Each run leaves its log, exit code,
  time and coverage data in ``build/cov/data``.
* ``make coverage`` first runs every test whose data is missing or older than
  its testbench build or its test file, then merges and checks the data. On
  its own it runs every test, and after ``make test`` on the same tree it only
  merges. ``make coverage-clean`` drops the data.
* ``make mutants`` builds each unit testbench once, without coverage and at
  ``-Og``, with every row of its test behind its own select value, and runs
  each row on that build. A row built on its own changes its line in a copy
  of the tree kept per worker, with every generated C++ file compiled alone,
  so that ccache compiles again only the files that the row changed. The
  test ends at its first failed check (``+stop_on_fail``), which is all that
  the verdict needs. A surviving row runs its test to the end. Each row and
  baseline prints its wall and CPU time.
* ``make formal`` runs the two mutant equivalence proofs beside the other
  proofs.

No test, unit case, proof, mutant row or cover point was dropped, and the
goals and kill rules are unchanged.

Measurements
~~~~~~~~~~~~

The last whole run is given in the known issues (Missed targets, Whole CI run
within 3 CPU-hours). The whole run before accumulation on the 8-core machine,
on a clean clone of the tree with two decode contexts and an empty HOME,
passed in 1,423 s of wall time and 8,407 s of CPU time: ``make lint`` 12 s,
``make elab`` 2 s, ``make test`` 676 s of wall time and 4,196 s of CPU time
(model cross-check, 14 unit tests and 165 top-level tests passed,
``ctxtrail`` failing as then listed), ``make coverage`` 10 s, ``make formal``
722 s and 704 s of CPU time (every proof passed), ``make mutants`` 475 s and
3,220 s of CPU time (every row killed, waived or listed), and
``make test-sim-assert`` 326 s and 262 s of CPU time (15 of 15 passed). The
whole run was not repeated on two cores.

The earlier layout built the top-level and unit testbenches twice (once for
``make test`` and once with coverage), copied the tree and built its unit
testbench from scratch for every mutant row, and ran every mutant's test to
its end. Its last CI run on a clean clone with an empty HOME took 45.9 minutes
on the 8-core machine and 4.8 CPU-hours, with 7,067 s of CPU time in the
mutants and 5,150 s in a ``make test`` run of the same tests. It could not end
within two hours on two cores.

The figures below were measured on the 8-core machine while other builds
loaded it to between 10 and 28, so the wall times are upper bounds and the
CPU times are the figures to compare.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Earlier layout
     - This layout
   * - CPU time of a top-level test, for example ``make test-top-irqstorm``
       and ``make test-top-queuefull``
     - 9 s and 47 s on the build without coverage, plus the same test again
       in ``make coverage``
     - 23 s and 133 s, once, on the coverage build. Over the first 64
       top-level tests a run takes 2.4 times its CPU time on the build without
       coverage
   * - Top-level testbench build
     - one build without coverage and one with coverage
     - one build with coverage, 290 s of CPU time
   * - Mutant rows (``scripts/mutants.py run`` on M28 to M30 of ``dtd``
       and M22 to M24 of ``seq``)
     - a copy of the tree, a full build and a full run, 100 s of CPU time
       a row on average (7,067 s for 71 rows)
     - ``dtd``: 5 to 7 s a row after a baseline of 47 s, 58 s of CPU time
       in all. ``seq``: 12 to 51 s a row after a baseline of 184 s, 386 s of
       CPU time in all

The baseline ``make lint`` of the earlier layout took 16 s of wall time and
15 s of CPU time. Its ``make test`` (``JOBS=4``) was stopped after 2,832 s, with 2,469 s of CPU time spent on the model cross-check, the
top-level build, 9 of the 14 unit tests and 63 of the 131 top-level tests.
Its ``make coverage``, ``make formal``, ``make mutants`` and
``make test-sim-assert`` were not run again.

The whole run of this layout was started once on two cores, on a clean clone
with an empty HOME::

   git clone -q REPOSITORY CLONE && cd CLONE && \
     env -i HOME=$(mktemp -d) PATH=$PATH TERM=dumb TMPDIR=/tmp CI=true \
     taskset -c 0,1 bash .ci/run

The load of the machine was between 7 and 28 during the run. The table gives
the stages that had ended when this section was written.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - CPU time
     - Result
   * - ``make lint``
     - 75 s
     - 19 s
     - passed
   * - ``make elab``
     - 9 s
     - 2 s
     - passed
   * - ``make test``
     - 3,997 s
     - 4,536 s
     - model cross-check, 14 of 14 unit tests and 131 of 131 top-level tests
       passed. The top-level build took 1,108 s of wall time on the two
       cores
   * - ``make coverage``
     - 9 s
     - 8 s
     - passed on the data of all 145 runs of ``make test``: 99.4% of the RTL
       lines (3,928 of 3,952), 98.8% of the branches (1,430 of 1,448) and
       117 of 117 cover points hit
   * - ``make test-sim-assert``
     - 464 s
     - 199 s
     - 15 passed, 0 failed (the source scan and 14 runs)
   * - ``make formal``
     - 1,305 s
     - 635 s
     - 12 of 12 proofs passed, at their stated depths

``make formal``, ``make mutants`` and ``make test-sim-assert`` started side
by side after 4,096 s. The run was stopped in ``make mutants`` at about
5,400 s, when the session that had started it ended, so it has no total. By
then it had spent 6,435 s of CPU time. The mutants stage was then run alone on
two cores, on a clean clone of a later tree with 89 rows (M74 to M91 added)::

   env -i HOME=$(mktemp -d) PATH=$PATH TERM=dumb TMPDIR=/tmp CI=true \
     taskset -c 0,1 /usr/bin/time make mutants JOBS=2

It took 2,529 s of wall time and 4,562 s of CPU time (4,047 s user, 515 s
system) at a load of 5 to 33. It ended failed on two rows of that table, which
have since been dealt with: M40, whose line is gone (pruned), and M76, a
survivor not yet listed then (since pruned, as its line is gone). All other rows were
killed or were listed or waived survivors. With this stage, the stages of the
two-core run add up to 9,961 s of CPU time, 2.8 CPU-hours, within the three
CPU-hours, though the tests added since make ``make test`` somewhat longer.
The wall time on two cores was not measured for the whole run, and the load
of the machine alone puts it beyond two hours.

An earlier whole run on the 8-core machine, on a clean clone with an empty
HOME (``env -i HOME=$(mktemp -d) PATH=$PATH TERM=dumb TMPDIR=/tmp CI=true
bash .ci/run``, load 4 to 22 from other builds), took 1,675 s of wall time
and 10,690 s of CPU time, 110 s inside the three CPU-hours. Its stages took
the following times.

.. list-table::
   :header-rows: 1

   * - Stage
     - Wall time
     - CPU time
     - Result
   * - ``make lint``
     - 17 s
     - 17 s
     - passed
   * - ``make elab``
     - 2 s
     - 2 s
     - passed
   * - ``make test``
     - 819 s
     - 5,026 s
     - model cross-check, 14 of 14 unit tests and 143 of 143 top-level tests
       passed, and ``concurrent8`` failed as a listed known issue
   * - ``make coverage``
     - 10 s
     - 10 s
     - passed: 99.4% of the RTL lines (4,107 of 4,131), 98.9% of the
       branches (1,483 of 1,500) and 152 of 152 cover points hit
   * - ``make formal``
     - 824 s
     - 651 s
     - 11 of 12 passed. The equivalence of mutant M49 failed its induction,
       because the slot miter did not yet compare the slot unit's re-pass
       flag, added with the third bank. With that register compared the
       proof passes (``make mutant-equiv-M49``, 40 s), and ``make formal``
       was then run again alone (below)
   * - ``make mutants``
     - 689 s
     - 4,675 s
     - 88 rows: 80 killed, M17 and M49 waived, and M37, M56, M61, M62, M72
       and M76 listed
   * - ``make test-sim-assert``
     - 401 s
     - 306 s
     - 15 passed, 0 failed

After the miter was fixed, ``make formal`` alone (``JOBS=6``) passed all 12
proofs, and the rest of the run was not repeated. The margin to three
CPU-hours is thin, and ``make test`` and ``make mutants`` take nine tenths of
it.

The top-level build compiles its generated C++ for size (``-Os``) and the unit
builds compile at ``-Og``, with the one-time setup code at ``-O0`` in both. A
top-level test spends nearly all of its CPU time in the evaluation of the
model, and about 200 runs share one build. A unit test spends about nine
tenths of its CPU time in its own build. At ``-O2`` the top-level build took
1,327 s of CPU time and ran ``hoststall`` no faster than at ``-O1``. The
figures below are user plus system time on the shared machine at a load of 15
to 25, with the compiler cache not read. The top-level pairs ran side by side,
and the two sets of unit tests one after the other. Every log was the same at
both levels, and so was the coverage file of each top-level pair.

.. list-table::
   :header-rows: 1

   * - Measurement
     - ``-O1``
     - ``-Os`` or ``-Og``
   * - Top-level build (``make tb-build JOBS=4``)
     - 591 s
     - 771 s
   * - ``hoststall`` (14 blocks)
     - 58.2 s
     - 48.5 s
   * - ``throughput`` (64 blocks)
     - 550.3 s
     - 522.7 s
   * - ``wmode``
     - 11.5 s
     - 11.0 s
   * - The 15 unit tests, each built and run (``make test-unit-NAME``)
     - 2,997 s
     - 2,215 s
   * - ``make test-unit-seq``
     - 632 s
     - 424 s
   * - ``make test-unit-csyn``
     - 661 s
     - 510 s
   * - ``make test-unit-coldec``, the only unit that took longer
     - 168 s
     - 183 s

Room for the two decode contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second decode context adds about 20 top-level tests, unit cases, proofs
and about 18 mutant rows, together about 2,500 s of CPU time. The cuts below
make room for them. No test, unit case, proof, mutant row or cover point was
dropped, and no goal, proof depth or kill rule was changed. The CPU times are
user plus system time on the shared 8-core machine at a load of 8 to 17. Each
pair of figures was measured under about the same load.

The mutant builds moved from ``-O0`` to ``-Og``. At ``-O0`` a unit test ran
seven to eleven times as long as at ``-Og``, and most of the stage was spent
in baselines, survivors and rows killed late. A row whose change removes a
signal of an inlined module changes the testbench's root header, and then
every generated file compiles again (M19 recompiled 69 of 72 files), so
``-O1``, which took twice the compile time of ``-O0`` for ``seq``, was not
used.

.. list-table::
   :header-rows: 1

   * - Measurement
     - ``-O0``
     - ``-Og``
   * - ``make mutant-unit-seq``, empty cache (build and run)
     - 76 s and 88 s
     - 95 s and 12 s
   * - ``make mutant-unit-csyn``, empty cache (build and run)
     - 79 s and 40 s
     - 89 s and 4 s
   * - Row M19 (``csyn``, killed late, every file compiled again)
     - 92 s
     - 84 s
   * - Row M21 (``csyn``, killed early)
     - 29 s
     - 22 s
   * - ``make mutants``
     - 4,675 s in the CI run above (88 rows, eight workers)
     - 2,080 s with ``JOBS=2`` and an empty cache, on an earlier tree whose
       ``seq`` unit testbench still builds (89 rows with M40, whose line is
       gone there)

Both ``make mutants`` runs gave the same verdicts: every row killed before is
killed, and the survivors are the same (M37, M56, M61, M62, M72 and M76
listed, M17 and M49 waived). The run on the earlier tree failed only on M40.
No mutant row names a top-level test.

The top-level tests below were shortened. Most of them run their stream at
twice the line rate (``+rate=200``), where the rate is not what the test is
there to show, and some stalls end sooner after the last row is sent. Each
shortened test passed with the same block, drop, retention and combine
figures, except where the table says otherwise, and with the same functional
cover points and RTL line and branch points as before (``make coverage`` lists the points that one run alone hits).
Each figure is one run of the command of ``make test-top-NAME`` on the
coverage build.

.. list-table::
   :header-rows: 1

   * - Test
     - Change
     - CPU time before
     - CPU time after
   * - queuefull
     - host stall 240,000 cycles instead of 600,000, twice the line rate.
       The stall still outlasts the stream, so the blocks are dropped in the
       same 16 records and 6 status records are lost, as before
     - 110 s
     - 47 s
   * - retainsame16 (both runs)
     - twice the line rate
     - 145 s
     - 98 s
   * - retainsamedrop (both runs)
     - twice the line rate, stalls 60,000 and 65,000 cycles instead of
       120,000 and 130,000. A block still takes the retained slot and two
       drop records are compared (7 blocks dropped instead of 6)
     - 110 s
     - 63 s
   * - combineplain
     - twice the line rate
     - 76 s
     - 55 s
   * - combinec4
     - twice the line rate
     - 63 s
     - 48 s
   * - combinec1
     - twice the line rate
     - 34 s
     - 25 s
   * - hoststall
     - host stall 100,000 cycles instead of 200,000, twice the line rate,
       so that the same seven blocks are dropped in one record
     - 44 s
     - 23 s
   * - trackdie
     - host stall 75,000 cycles instead of 150,000, twice the line rate
     - 45 s
     - 23 s
   * - retainunsent, retaindrop
     - host stall 120,000 cycles instead of 200,000, which still ends after
       the re-read
     - 41 s and 40 s
     - 27 s and 27 s
   * - retainhold, retainhold0
     - host stall 100,000 cycles instead of 150,000
     - 33 s and 31 s
     - 24 s and 23 s
   * - flagb3, wrap, skew, dtdwrite, retaintake
     - twice the line rate
     - 37 s, 37 s, 27 s, 25 s and 28 s
     - 20 s, 20 s, 15 s, 13 s and 21 s
   * - single, colerr, missing, row255, dead5, flagb1
     - twice the line rate
     - 19 s, 19 s, 19 s, 21 s, 21 s and 20 s
     - 11 s, 10 s, 12 s, 12 s, 12 s and 12 s

Together the tests above take about 400 s less, and ``make mutants`` about
2,600 s less. At twice the line rate ``flush`` dropped a block, ``flush`` and
``flagext`` missed two branches of ingest that they hit at the line rate,
``malformed`` failed a check and ``combinec3`` failed its slot prediction, so
these four keep the line rate. The proofs were not changed.

Selected mutant builds
~~~~~~~~~~~~~~~~~~~~~~

A row built on its own spent most of its CPU time compiling. Every module of
a unit testbench is inlined into one or two classes, so a row whose change
removes a signal changes the class header and compiles every generated file
again, about 300 s of CPU time for each such row of ``seq``. With one selected
build per test, a row costs only its test run. Both runs below are
``make mutants JOBS=8`` on 131 rows with an empty ccache, measured with
``/usr/bin/time`` on the shared 8-core machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Wall
     - CPU (user and system)
     - Verdicts
   * - Every row built on its own, load 40 to 55
     - 2,160 s
     - 9,262 s
     - 122 killed, 9 survived
   * - One selected build per test, load 6 to 20
     - 925 s
     - 3,226 s
     - the same verdict for every row
   * - The same with M50 and M129 in the selected builds (their two tests
       alone, ``scripts/mutants.py run M50 M129``)
     - 280 s
     - 480 s, against 910 s for the same two baselines and rows before
     - both killed, as before

In the second run M50 and M129, whose changes go on to the next line, were
still built on their own and took 297 s and 113 s of CPU time, because the
cache held only the selected builds. Their lines are now taken into the
selected builds as well, which leaves about 2,800 s of CPU time for the whole
stage. The 13 baselines take about 1,750 s of it, and the 131 rows together
about 1,050 s. The three survivors of ``seq`` (M49, M61 and M62) run their
test to the end in 51 s to 58 s of CPU time each, and the slowest kills of
``csyn`` take up to 65 s.

Not covered
-----------

.. list-table::
   :header-rows: 1

   * - Area
     - State
   * - Write path inside the read-stream tests
     - The read-stream tests check only that ``vfy_tready``, ``hin_tready`` and
       ``wr_tvalid`` stay low. The write path is tested by the ``w`` tests
       above.
   * - Write descriptors in the register shadow
     - The probe's shadow of IRQ_STATUS and the block-status queue knows the
       read records only, so the write tests switch it off and check IRQ bits
       RECORD, FULL_REWRITE and HOST_ERR, ``irq`` and the head record at the
       end of the test instead of cycle by cycle.
   * - Slot reuse after a full rewrite
     - A slot is not visible at the ports. ``wovf`` shows that no row of the
       flagged block is sent after its flag and that every later row carries
       its own block's bytes, not which slot the next block took.
   * - Moment of an early end
     - The testbench takes PREEMPT and DEADLINE from the descriptor and checks
       the block at the reported h. It does not predict the pass boundary at
       which the deadline must fire, or that every required preemption
       happened.
   * - Flush in the cycle of a first beat, four-block ingest limit
     - Unit test ``ing`` only. At the top level a row is paused around a
       flush.
   * - Counter saturation
     - Unit test ``csr`` only.
   * - Yield timing at the top level
     - The HOLD values of ``yieldrewrite`` and ``yieldcombine`` are set from
       the decode ends that the RTL reaches today. A change of decode timing
       can move the hold end away from the next block's last row, and the
       tests then fail on their expectation of a yield. The yielded cycles of
       a combine pass are counted from the cycle after its last buffer
       request, so any cycles in which its word reads wait for its flag
       reads before the stop are left out too, as in
       ``make test-unit-csyn``.
   * - MODE change with slots busy
     - A change requested while the old path is busy is tested in both
       directions (``wmode`` and ``wmodepend``, and towards write also
       ``holdflush``), and it takes effect once the path is idle. No test withdraws a
       pending change by writing the old mode back.
   * - Gate level
     - The netlist is checked at its ports only, against the model, against
       an RTL copy in every cycle and for unknown control outputs. The probe
       and every bound checker watch the RTL copy. No cell timing is
       simulated (tools document, Gate-level runs).
   * - Host data right after reset
     - ``hout`` and ``sts`` are ready in the first cycle, but no block has
       drained yet, so no beat is transferred.
   * - Assertions in the sign-off simulator
     - ``make test-sim-assert`` shows that every checker module with
       assertions is compiled and instantiated under ``tb``, and that the
       chosen tests pass. The sign-off simulator counts no coverage, so it
       does not show which assertions were ever triggered.
       An assertion with ``or``, ``within`` or ``[->N]`` added later is
       checked for an instance under ``tb``, but a test that exercises it has
       to be chosen by hand.
