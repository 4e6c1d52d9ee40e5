Interface specification
=======================

Samarinda-ECC runs on one clock, ``clk``, at 450 MHz, with one synchronous
active-low reset, ``rst_n``. This document gives everything that is seen at the
ports and registers: the port list, the beat formats, the block and ingest
rules, the status descriptor, the register map and the outcome wherever two
requests meet on one resource. The decoding algorithm is specified in the
algorithm specification. Figures named here are the specification's figures
and are defined once, in this document or in the algorithm specification.

Code and block layout
---------------------

A block is a table of 256 rows by 175 columns of bytes over GF(2^8) with the
field polynomial x^8+x^4+x^3+x^2+1 (0x11D) and alpha = 2.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Data rows
     - 0 to 223
   * - C2 parity rows
     - 224 to 254
   * - Extension row
     - 255, the XOR of rows 0 to 254 in every column
   * - Data columns
     - 0 to 172
   * - C1 parity columns
     - 173 and 174
   * - User bytes
     - 224 x 173 = 38,752; user byte k sits at row k / 173, column k mod 173
   * - Track of row r
     - r mod 32, so each track carries 8 rows of a block
   * - Row locator (C2)
     - alpha^(254 - r) for rows 0 to 254, and 0 for row 255
   * - Column locator (C1)
     - alpha^(174 - c)

Each row is a codeword of C1, the narrow-sense RS code with roots alpha and
alpha^2 shortened to 175 bytes. Its syndromes are S1 = sum of y[c] X_c and
S2 = sum of y[c] X_c^2 over the column locators X_c. Each column is a codeword
of C2, the RS(255,224) code with roots alpha^1 to alpha^31 over rows 0 to 254,
extended by the overall-parity row 255 to length 256 and distance 33. Its
syndromes are S_j = sum of y[r] X_r^j for j = 0 to 31, so S_0 is the XOR of all
256 bytes. A block is clean when every row and column syndrome is zero.

Ports
-----

All streams follow AXI4-Stream: a transfer happens on a rising edge with
TVALID and TREADY high, and a source holds TVALID and its payload until the
transfer. Byte k of TDATA is bits [8k+7:8k].

.. list-table:: Top-level ports of ``sam_top``
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - clk
     - in
     - 1
     - Clock, 450 MHz
   * - rst_n
     - in
     - 1
     - Synchronous reset, active low
   * - rd_tvalid, rd_tready, rd_tdata, rd_tkeep, rd_tlast, rd_tuser
     - in/out
     - 1, 1, 128, 16, 1, 46
     - Read detector, row codewords
   * - vfy_tvalid, vfy_tready, vfy_tdata, vfy_tkeep, vfy_tlast, vfy_tuser
     - in/out
     - 1, 1, 128, 16, 1, 46
     - Read-while-write verify head, same form as the read detector
   * - wr_tvalid, wr_tready, wr_tdata, wr_tkeep, wr_tlast, wr_tuser
     - out/in
     - 1, 1, 128, 16, 1, 30
     - Write channel, row codewords
   * - hin_tvalid, hin_tready, hin_tdata, hin_tkeep, hin_tlast
     - in/out
     - 1, 1, 128, 16, 1
     - Host user data in (write mode)
   * - hout_tvalid, hout_tready, hout_tdata, hout_tkeep, hout_tlast
     - out/in
     - 1, 1, 128, 16, 1
     - Host corrected user data out
   * - sts_tvalid, sts_tready, sts_tdata, sts_tlast
     - out/in
     - 1, 1, 64, 1
     - Status descriptors
   * - paddr, pprot, psel, penable, pwrite, pwdata, pstrb
     - in
     - 12, 3, 1, 1, 1, 32, 4
     - APB4 requester side
   * - pready, prdata, pslverr
     - out
     - 1, 32, 1
     - APB4 completer side
   * - irq
     - out
     - 1
     - Interrupt, level, active high

Row beats
~~~~~~~~~

A row travels as 11 beats. Beat b carries columns 16b to 16b+15, column 16b+k
in byte k. Beats 0 to 9 have TKEEP = 0xFFFF. Beat 10 carries columns 160 to 174
in bytes 0 to 14 and has TKEEP = 0x7FFF and TLAST high.

.. list-table:: TUSER of the read, verify and write ports
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [4:0]
     - track
     - Track the row was read from (written to); must equal row mod 32
   * - [12:5]
     - row
     - Row number 0 to 255
   * - [28:13]
     - block
     - Block number, compared modulo 2^16
   * - [29]
     - flag
     - Read and verify ports: sync loss. Write port: rewrite
   * - [45:30]
     - byte flags
     - Read and verify ports only: bit 30+k set marks byte lane k of the beat
       as unreliable. The write port's TUSER is 30 bits wide

TUSER bits [29:0] are taken from the first beat of a row. A later beat of the
same row with different bits [29:0] makes the row malformed. The byte flags
are sampled on every beat and may change from beat to beat. A flag of a lane
with TKEEP low is ignored (lane 15 of beat 10, for example). The flags are
outside the constancy rule, and a flag never makes a row malformed or not
exact, on either port.

Host beats
~~~~~~~~~~

A decoded block leaves ``hout`` as 2,422 beats of 16 user bytes, user byte
16i+k in byte k of beat i, TKEEP = 0xFFFF, and TLAST on beat 2,421. Host data
in has the same form.

Read path
---------

Ingest
~~~~~~

The read detector port is never back-pressured: ``rd_tready`` is high in every
cycle out of reset. Each row is written into its block's slot as it arrives,
and its S1 and S2 are computed on the way. A row is well-formed when it has
exactly 11 beats with the TKEEP values above, TLAST on beat 10 only, track
equal to row mod 32 and TUSER bits [29:0] constant over its beats. Otherwise it is
malformed: it is counted and treated as not arrived. A row that runs past 11
beats without TLAST is malformed, and its beats are discarded up to TLAST.

Ingest keeps up to two blocks open, because track skew interleaves rows of
adjacent blocks. Block numbers compare modulo 2^16. Let d be the block number
of an arriving row minus the number of the newest block opened since reset or
the last flush (whether or not it is still open), as a signed 16-bit value.
"No block is open" in the table means that no block has opened since reset or
the last flush, so a row of a closed block is late and never reopens it.

.. list-table:: Outcome of a row by its block number
   :header-rows: 1

   * - Case
     - Outcome
   * - Block is open
     - Row is taken into it
   * - No block is open
     - The block opens, and the row is taken
   * - 1 <= d <= 32767
     - Every open block whose number is at least 2 below the row's closes,
       oldest first. The row's block then opens
   * - -4 < d <= 0, block not open
     - Late row of a closed block. Discarded and counted, not reported to the
       dead-track detector
   * - d <= -4
     - Reposition. Both open blocks close, oldest first, and the row's block
       opens

A malformed row opens, closes and repositions blocks by the TUSER of its first
beat, as a well-formed row does. A block also closes when all 256 row numbers
have been seen (well-formed or malformed), and every open block closes on a
flush (CTRL.FLUSH), oldest first. When a third block would open while two are
open, the oldest closes first. A block that opens takes the lowest-numbered
free slot. With no free slot the block is dropped: it stays open to ingest, its
rows are reported to the dead-track detector but not stored, and a drop record
is made (see Slots and order).

A flush in the same cycle as a beat acts first, and the rest of a row in flight
is then discarded without being counted. A row cut by a flush counts as a late
or duplicate row by its first beat, never as malformed. A cut copy of a row of
an open block is its latest copy and is not well-formed, so the row is a
missing row. A late row is counted as late only, never also as malformed.
Ingest tracks at most four blocks at a time (two open and two whose close is
being reported). A block that opens while all four are busy is dropped like a
block with no free slot, which only a burst of short malformed rows can cause.

Rows within a block may arrive in any order. A row number seen again in the
same block is a duplicate: it is counted, and the latest copy decides the row's
content and whether it counts as arrived. The row's bytes are written to the
buffer as they arrive, so a malformed copy also changes the buffer, but such
a row is then a missing row and is zeroed by the syndrome pass.

At the close of a block, the rows that never arrived well-formed are its
missing rows. The erasure mask is frozen first (see Dead-track detector), then
each missing row is reported to the detector as a non-exact row of track
row mod 32, in row order.

Erased rows
~~~~~~~~~~~

The erased rows E of a block are the 8 rows of each track in its erasure mask
together with its missing rows, and eps is the number of rows in E. When more
than four tracks are in the mask, track erasures are disabled for the block,
only missing rows are in E, and the descriptor flags ERASE_OFF. When eps is
above 32 the block is not decoded: h = 0, the descriptor flags UNDECODED,
FAILED and REREAD, and the data leaves as received with missing rows zero.

A block decoded at eps = 32 has no column check left. Its columns are filled
from the other 224 rows, so a live row with two or more errors that the row
code miscorrects past the two-bit filter is copied into the erased rows, and
the block can then be reported CLEAN with wrong bytes. The descriptor's eps
field tells you that a block was decoded at this limit, and such a block
should be trusted only as far as its rows were. With eps below 32 the column
code keeps at least one check, and a clean block has every row and column
syndrome zero.

Byte flags
~~~~~~~~~~

The read detector flags the bytes that it could not demodulate with
confidence, and the decoder takes them as column erasures (see the decoding
algorithm). Ingest collects the flags of each row into a flag vector of 175
bits, bit c for column c, and keeps it with the row. The kept copy of a row is
the copy that decides its content: the latest copy of a duplicate row, or a
staged rewritten row that replaced the stored row before a re-decode (see
Rewritten rows). A missing or malformed row has no flags, because it is erased
already. Late rows, rows of dropped blocks and beats discarded in write mode
leave no flags. The flags of a block are fixed when it closes, and
corrections never change them.

F_c is the set of rows whose kept copy has the flag of column c set. FLAG_LIMIT
(default 30, 0 to 31) sets how many erasures a column may take: a column is
decoded with E and F_c together when byte flags are enabled for the block and
E and F_c together hold at most FLAG_LIMIT rows, and with E alone otherwise.
Byte flags are enabled for a block when FLAG_LIMIT is not 0 and track erasures
are not disabled (ERASE_OFF). FLAG_LIMIT is sampled when a decode starts, so a
re-decode takes the value in force at its own start. Rows, the vote step and
the stall step never use the flags.

Each block reports two counts in its descriptor, and CNT_FLAGGED and
CNT_FLAG_DROP add them up over the read descriptors of slot-holding blocks:

* the flagged-byte count, the number of flag bits in the kept copies of the
  block's arrived rows, rows of E included;
* the dropped-column count, the number of distinct columns that were decoded
  at least once with E alone while they had a row of F_c outside E. It is 0
  when byte flags are not enabled for the block, and for a block that is not
  decoded.

A re-decoded block reports the counts of its second decode, and a held block
whose re-pass replaced no row reports those of its first decode. The
flagged-byte count does not depend on FLAG_LIMIT.

Slots and order
~~~~~~~~~~~~~~~

Six slots hold blocks from their opening until their descriptor has been sent.
Blocks enter decode and drain in the order in which they opened, and up to two
blocks decode at once (see Decode contexts). A slot's life is: filling,
closed, syndrome pass (or hand-over of its accumulated syndromes, see
Syndrome accumulation), waiting, decoding, corrections draining, drain, free.

The syndrome store has three banks. A syndrome pass (first pass, re-pass or
combine pass) fills a free bank, the block keeps that bank through its decode,
and the bank is freed when the block's decode end has been recorded. The
syndrome pass of block N+2 can therefore run while blocks N and N+1 decode. A
pass that finds all three banks held waits for one (see Syndrome pass order).

.. list-table:: Resource conflicts and their outcome
   :header-rows: 1

   * - Situation
     - Outcome
   * - A block opens and no slot is free
     - The block is dropped. Consecutive dropped blocks, with no slot-holding
       block opened between them, share one drop descriptor that gives the
       first block number and the count. The record is complete when a block
       next opens with a slot, or on a flush, and is then sent in order.
       IRQ DROPPED
   * - A block takes the last free slot while the oldest slot-holding block
       is decoding, in either context
     - That block is ended at its next pass boundary, flagged PREEMPT and
       REREAD. IRQ PREEMPT. A younger decoding block is never ended by this
       rule. When the oldest block is decoded and waiting for the host,
       nothing is ended
   * - DEADLINE cycles have passed since the end of the block's syndrome
       pass (of its hand-over or sparse pass for an accumulated block, of its
       re-pass for a re-decode, of the combine pass for a combined block)
     - The block is ended at its next pass boundary, flagged DEADLINE and
       REREAD. IRQ DEADLINE. The time the block waits for a context counts.
       A block whose deadline has passed before its decode starts is still
       decoded, and is ended after its first column pass (h = 1)
   * - Host stalls hout or sts
     - Drains stop, slots fill, and the rules above apply. Ingest never stalls
   * - Ingest writes a word while another unit uses the same buffer macro
     - Ingest wins. Other requests of that cycle wait
   * - Two corrections meet on one buffer word
     - Applied in arrival order. Each read-modify-write sees the previous one
   * - Two row corrections meet on one column's syndromes
     - Applied in arrival order, neither is lost
   * - A row of a block that has closed arrives
     - Discarded and counted (late row), whether or not the block still holds a
       slot

The sequencer keeps blocks in open order in a queue of 16 entries, one for each
slot-holding block and one for each drop record, from the opening until the
descriptor is handed to the drain. The drain takes up to 16 descriptors, of
blocks and drop records, in block order ahead of the host, so with the host
stalled 32 records wait before a spill record starts. The queue can fill only
while the host stalls with all six slots held and flushes split the drops into
separate records. While it is full, a block that opens is dropped even when a
slot is free, and a drop that cannot join the open drop record starts a spill
record outside the queue. Every later drop joins the spill record, across
flushes, and no block is given a slot until the record has entered the queue at
the first free entry. It is then sent in order like any other drop record, with
the number of its first block and its count, so every block is still accounted
for in order. The count of a drop record saturates at 65,535, and CNT_DROPPED
still counts every dropped block.

Preemption takes a decoding block only when no block that opened before it
still holds a slot. A block that decodes behind a held block (see
Rewritten rows) is therefore never preempted, and a re-decode of the oldest
block can be.

An early end is taken only at a pass boundary, before post-processing could
start. Once post-processing has started, the early end waits until it is over,
which takes at most the vote pass, the judge, one forced or stall pass and one
column pass. The ended block's content equals the reference state after its h
half-iterations. A block ended with all syndromes zero is still reported clean.

Decode contexts
~~~~~~~~~~~~~~~

The decoder has two decode contexts, 0 and 1, that share the solvers, Chien
and Forney, the row unit and the update paths. Each context holds the whole
state of one block's decode: its working row table, anchors, worklists, vote
counters, erased rows, h, post-processing state, the FLAG_LIMIT sampled at
its decode start and its early-end requests. CAP and VOTE are read by both
contexts as they are written. A block
decodes in one context from start to end, and its results depend only on its
own content, so its content, h and flags are those of the reference whatever
the other context does. Only an early end depends on timing.

A context is busy from the cycle in which it takes a block until the block's
decode end has been written into the slot's descriptor record. Blocks enter
decode in block order. A re-decode whose re-pass or combine pass has ended is
offered first, then the oldest block whose first syndrome pass has started.
The offered block enters only while fewer contexts than DECODE.CONTEXTS are
busy, and context 0 takes it when both are free. At most one block enters in a
cycle.

.. list-table:: Context life
   :header-rows: 1

   * - Step
     - Condition
   * - Binding
     - The block is offered and a context may take it. For a first decode
       this can be as early as the start of its syndrome pass
   * - Row table load
     - The context's working row table is loaded from the slot's row status
       table, 256 rows in order. One load runs at a time. The load of a first
       decode runs during the syndrome pass or the hand-over, and can outlast
       a hand-over. A re-decode is offered only after
       its re-pass or combine pass has ended, so its load reads the
       recomputed row syndromes
   * - Decode
     - Starts when the load and the block's syndrome pass have both ended
   * - Decode end
     - The context writes the block's record. Two contexts that end in one
       cycle write their records one after the other
   * - Free
     - The cycle after the record write. The bank is freed with it

Each context keeps its own pass boundary. Its next pass starts when its own
jobs and syndrome updates have all retired, whatever the other context has in
flight. Buffer corrections may trail the boundary and the decode end, as
before, and each carries its slot.

When jobs of both contexts are ready for one engine in the same cycle, the
job of a block in the first two half-iterations (h below 2) of its first
decode goes first. Otherwise, and when both blocks are in that state, the job
of the older block in block order goes first. A re-decode never takes the
first rule. The choice is made where the sequencer issues column jobs and row
jobs, and where the two solver cores hand results to Chien and Forney. Every
other stage serves jobs in the order it takes them.

A write of DECODE.CONTEXTS takes effect for blocks that enter decode after
it. A block already in a context finishes there. After a write from 2 to 1
with context 1 busy, no block enters until context 1 is free, and from then on
only context 0 is used. STATUS.CTX_BUSY shows which contexts are busy, and
CNT_OVERLAP counts the blocks that entered decode while the other context was
busy.

A mode change takes effect only once every slot is free, so both contexts are
free by then. CTRL.FLUSH does not end a decode. Reset clears both contexts, and
STATUS.IDLE needs both free, because it needs every slot free.

Rewritten rows
~~~~~~~~~~~~~~

A row that failed verification on write is rewritten behind its block, so on
read its good copy arrives after the block has closed, often while the block
is still in its syndrome pass or first decode. Such rows are staged outside
the slot and used only after the decode has ended failed, so the outcome never
depends on decode speed.

The staging window of a block opens when the block closes. It closes at the
first of these events:

* ingest opens a block whose number is at least LATE_WINDOW (4) above the
  block's number, which is also the point from which a row of the block is no
  longer late (see the table above);
* a flush, or a pending mode change (CTRL.MODE differs from
  STATUS.MODE_ACTIVE);
* the block's decode ends clean, or ends early (PREEMPT, DEADLINE);
* HOLD cycles after the block's decode ended failed;
* fewer than two slots are free while the block is held.

While the window is open, a late row of the block (well-formed, both
syndromes zero, sync-loss flag low) is staged: its bytes and its flag vector
are kept in a staging store of STAGE_ROWS (64) rows shared by all blocks,
tagged with the slot and row. A late row that is not exact, a second copy of a staged row, and a row
that finds the store full are discarded. Every late row is counted in
CNT_LATE, and each staged row also in CNT_STAGED. HOLD = 0 disables staging
and holding, and late rows are then only discarded.

A late row takes a staging entry at its first beat, when the window of its
block is open. Should two open windows carry the same block number, the
lower-numbered slot is taken. The row is judged once its syndromes are known,
at the fourth rising edge after its last beat, and is then staged or discarded.
It is staged only if the window of its slot stayed open from its first beat up
to its last beat, with no flush and no release of the slot in that time. A
window that closes in the four rising edges after the last beat may or may not
stage the row. The store is full when every entry holds a staged row or a late
row still in flight. This is judged at the first beat, and an entry freed by a
release or a discarded row can be taken from the second cycle after. The entry
of a discarded late row can therefore be taken by a late row whose first beat
comes at the fifth rising edge after the discarded row's last beat or later. A
row that finds the store full stays discarded even if an entry is freed before
its last beat. A second copy of a staged row is judged against the rows staged
when the second copy ends.

A block whose decode ends failed (not early) is held in its slot until its
staging window closes. The drain does not take it, and blocks behind it wait
in their slots, because descriptors leave in block order. Blocks behind it are
still given their syndrome pass and decoded. When the window closes, the
staged rows of the block replace their stored rows wherever the stored row
was not exact at arrival (rows exact at arrival, in the descriptor's row-exact
map, keep their stored copy). If no row was replaced, the block drains as it
ended. Otherwise the block is decoded again:

1. A syndrome pass copies each replaced row into the slot, reads the whole
   slot, and recomputes the column syndromes and the row syndromes from the
   content, which is the content after the first decode with the replaced rows
   in place. Missing rows that were not replaced are still written as zeros.
   A replaced row's flags are those of its staged copy.
2. The replaced rows leave the missing set and count as exact at arrival. The
   erasure mask stays as it was frozen at close, so E is the rows of the
   masked tracks and the missing rows that are left.
3. A fresh decode runs, with every anchor clear and h counting from 0,
   exactly as a first decode of that content with that E.

The syndrome pass of a re-decode, and the combine pass of a re-read, start
only when the buffer has no pending correction for the block's slot, because
they read the slot. The staging window of the block must stay closed until
the pass has ended.
The copy takes the staged rows of the slot in staging-entry order. When no
row is replaced, the pass ends at once and leaves the syndrome bank, its
nonzero-column map and the row status table as they were. Otherwise the pass
ends after every column syndrome is in the bank and the recomputed S1 and S2
of all 256 rows are in the row status table, where the row unit loads them at
decode start. The row status table takes ingest's own writes first, then reads
for the row unit, then these write-backs.

The descriptor of a re-decoded block sets REDECODED, gives the number of
replaced rows, and reports the fresh decode (h, flags and maps). A block is
decoded again at most once. The staging rows of a block are released when its
window closes without a re-decode, or when its re-decode's syndrome pass has
copied them.

The following rules complete the ones above.

* No window opens for a block that was filling when a flush was written (its
  close follows the flush), for a block that closes while a mode change is
  pending, or with HOLD = 0.
* A window that closes before the decode ends does not hold the block. When
  that decode ends failed and not early, its re-pass is requested at once,
  because rows may have been staged before the close.
* A re-pass takes a free syndrome bank and the pass unit ahead of the next
  first pass, and gives the pass unit up to a first pass as described in
  Syndrome pass order. A re-decode takes the decoder ahead of the next
  in-order block and never interrupts a decode that has started.
* A held block whose re-pass replaced no row sends the descriptor of its
  first decode, with REDECODED clear and a replaced count of 0.
* CNT_REDECODED and IRQ REDECODED count a block when its second decode
  starts.

Late rows of a dropped block are never staged, because it holds no slot. A
block left undecoded (eps above 32) has ended failed and is held like any
other failed block.

CNT_CLEAN, CNT_FAILED and CNT_EARLY count each block once, by the outcome in
its descriptor, so a re-decoded block counts by its second decode. A block
ended early counts in CNT_EARLY and also in CNT_CLEAN or CNT_FAILED.
CNT_ROW_CORR and CNT_COL_CORR count the bytes corrected by both decodes.

Combining two reads
~~~~~~~~~~~~~~~~~~~

When a block fails, the drive reads it again. The block can keep the first
read of a failed block in its slot and, when the second read fails too, build
one block from the better copy of each row and decode that. A block that
neither read decodes alone can then decode, for example when each read has
five dead tracks (track erasures disabled) and only two of them are dead in
both.

Retention. A read descriptor of a slot-holding block that sets FAILED or
REREAD is retained when RETAIN.ENABLE is 1, no block is retained and no mode
change is pending. This is judged when the descriptor is handed to the drain, after any
release in the same cycle. The descriptor then sets RETAINED, CNT_RETAINED
counts it, and once the descriptor has been sent the slot is not freed. The
slot keeps the block's bytes, its row flag words and the record of each row
taken at the end of its last decode: whether it arrived well-formed, whether
it was exact at arrival, and whether its row syndromes were zero. At most one
block is retained. RETAIN_STATUS shows whether one is, whether it is armed,
whether it is being combined, and its block number. Writing RETAIN.ENABLE = 0
stops further retention and leaves a retained block as it is.

Until its descriptor has been sent, a retained block's slot drains like any
other slot and is not free. From then on, the retained slot counts as free for
STATUS (free slots and IDLE), for preemption and for the hold's rule of two
free slots, so retention never
changes how other blocks are decoded, held, preempted or dropped. A block that
opens takes the lowest-numbered free slot, and the retained slot only when no
other slot is free, which releases it. A block that takes the retained slot is
a block that takes the last free slot for the preemption rule.

Arming. Firmware that decides to read the retained block again writes
CTRL.RETAIN_ARM before it repositions the tape. A write with no block retained
does nothing, and a write while armed arms it again.

CTRL.RETAIN_ARM, CTRL.RETAIN_RELEASE and CTRL.FLUSH act at the end of the cycle
after their access phase. ARM and RELEASE act on the block retained in that
cycle, so a write whose access phase falls in the cycle in which a descriptor
is retained arms or releases that block. A write that sets both releases the
copy and arms nothing. An arming that acts in the cycle in which a block of the
retained number opens comes before that opening, so the block is a re-read of
the armed copy and counts as opened since the arming. A flush that acts in the
cycle of the hand-off comes before it, so it does not count as since the
hand-off in the release rules below. Only an armed copy is ever combined, so a
block that merely has the same number (after a locate elsewhere, or after the
number wraps modulo 2^16) is never combined with an unarmed copy. A block that
opens with a slot while the copy is armed and that has the retained block's
number is a re-read of it.

.. list-table:: Release of the retained slot
   :header-rows: 1

   * - Cause
     - Taken
   * - Its combine
     - At the end of the combine pass
   * - A re-read ends clean
     - When a decode of the re-read ends clean (CLEAN in its descriptor, also
       when the decode ended early with every syndrome zero)
   * - CTRL.RETAIN_RELEASE written as 1
     - At the end of the cycle after the access phase
   * - A mode change is pending
     - In every cycle in which CTRL.MODE differs from STATUS.MODE_ACTIVE
   * - A block opens and no other slot is free
     - When the block takes the retained slot
   * - Unarmed, a block opens after a flush or a reposition
     - When the first block opens (with or without a slot) after a flush
       written since the hand-off of the retained block's descriptor, or when
       a block opens by a reposition (d <= -4 in the ingest table)
   * - Armed, a block 1 to 32,767 above it opens before its re-read
     - When a block whose number minus the retained number, modulo 2^16, is
       1 to 32,767 opens (with or without a slot) and no block of the
       retained number has opened (with or without a slot) since the last
       arming
   * - Reset
     - At reset

A flush alone never frees the retained slot, because the drive flushes before
it repositions. CNT_RETAIN_FREED counts every release but a combine and a
reset. From the combine decision to the end of the combine pass the retained
slot belongs to the combine: it is not free for any rule above, no block can
take it, and the other causes are ignored, because the combine frees the slot
at the end of its pass.

The re-read. A re-read is decoded alone first, with its own hold and staged
rewritten rows. The combine is decided once for each re-read, in stream order,
when all of these hold:

* the re-read is at the head of block order (every descriptor before it has
  been handed to the drain, although an earlier block can still be draining
  and so hold its slot);
* its decode has ended failed and not early (not PREEMPT or DEADLINE), and
  it was not decoded a second time;
* its staging window has closed, so any hold is over.

The re-read is combined when the retained copy is still armed and at least one
slot other than the retained slot is free, judged after any release in the
same cycle, so a release in the cycle of the decision refuses the combine. A block that opens with a slot in
the cycle of the decision takes its slot first, so the combine needs another
free slot after it. Otherwise it goes on as it ended,
with a re-decode when staged rows replaced any of its rows, and the retained
copy stays, still armed. A re-read that ends clean releases the copy, and one that ends
early leaves it retained and armed.

A combine replaces the re-read's own re-pass. The sequencer first forms the
source of each row from the rank rule (see Combining two reads in the
decoding algorithm), in at most 256 cycles. Read 2 is ranked from its own
record of the end of its decode, like read 1, so a later block that the
decoder has taken since then does not change the result. The combine pass is then a re-pass
of the re-read's slot. Each staged row that replaces a stored row (by the
rule of Rewritten rows) is copied in, each row taken from the retained copy is
read from the retained slot and written, bytes and flag words, into the
re-read's slot, each missing row of the combined block is written as zeros,
and the row and column syndromes and column flag maps are recomputed from the
result. The pass takes at most 64 cycles more than a re-pass of the same
slot, not counting the cycles in which it has yielded the pass unit to a first
pass (see Syndrome pass order). It ends with the retained slot freed, and the combined block then gets a
fresh decode as in Rewritten rows, in its place in block order. A block is
still decoded a second time at most once.

The combined block's erasure mask is the set of tracks that are in the mask
of read 1 and also in the mask of read 2. When it holds more than four tracks, track erasures are disabled and
the descriptor flags ERASE_OFF. Its missing rows are the rows whose chosen
copy has rank 0 or 1, each row's exact-at-arrival bit and byte flags are those
of the chosen copy (a staged row counts as exact), and E follows from these as
for any block. The descriptor of a combined block sets COMBINED and
REDECODED, gives the number of rows taken from the retained copy and the
number of staged rows that replaced stored rows, and reports the fresh decode.
CNT_COMBINED counts it, and CNT_COMBINED_CLEAN also when it ends clean. When a
combined block ends with FAILED or REREAD it is retained like any other block,
unarmed, so a third read can be combined with it.

Syndrome pass order
~~~~~~~~~~~~~~~~~~~

One pass unit runs first passes, re-passes and combine passes, and a pass
starts only with a free bank. First passes start in block order, each once its
block has closed. The hand-over of an accumulated block, with its sparse pass,
is its first pass here, and a first pass in block order waits while the
block's last accepted rows are still being added. A re-pass or combine pass that waits starts before the next
first pass, because its block is older, and only one of them runs at a time.

A running re-pass or combine pass yields the pass unit to a first pass that
becomes ready, and then resumes. The first pass is ready when its block is
next in block order and has closed, and a bank other than the one the re-pass
fills is free. The yield takes place as follows:

* During the copy of staged rows, the copy stops at once. A buffer write of
  the copy that is already waiting is completed first.
* During the reads, the re-pass reads the words and the flag words of each
  slice in step. It finishes the slice it is reading and stops at the first
  row of the next one, or of the one after when the buffer is already holding
  back its request for that row. The first pass starts once every column of
  the finished slice is in the bank and, in a combine, every taken word and
  flag word read so far has been written into the re-read's slot. A (slice,
  row) word is therefore never split between its read and its write by a
  yield.
* A first pass that becomes ready while the re-pass reads its last slice
  (slice 10) starts when the re-pass ends.

The first pass runs in full into its own bank and ends as any first pass
does. It never reads or writes the re-pass's slot or the retained slot of a
combine, and the re-pass writes nothing while it runs. The re-pass then
resumes at the first row of the slice at which it stopped. Its staged rows
and taken rows, its row syndrome sums, the columns and flag maps of its
finished slices and its flagged-byte count are kept over the yield, so it ends
with exactly the results of a pass without a yield. A re-pass yields once for
each first pass that becomes ready while it runs.

A first pass is thus delayed by at most the rest of one slice of the re-pass
and the pipeline of that slice. With every port ready this is at most 296
cycles from the cycle in which the first pass is taken.

The bound of a combine pass (the re-pass time of the slot plus 64 cycles)
excludes the cycles from the first cycle in which it holds its requests for a
yield to the cycle after the first pass ends. Its source map is formed before
the combine pass is requested and is kept by the pass unit over the yield, so a yield changes
neither the rows taken nor the combined missing rows, and the retained slot
stays with the combine until the combine pass ends.

Syndrome accumulation
~~~~~~~~~~~~~~~~~~~~~

The column syndromes of a block are normally accumulated as its rows arrive,
so that its decode can start a few hundred cycles after its close instead of
after a syndrome pass that reads the whole slot. Accumulation changes no
result. A block's column syndromes, column flag maps, row syndromes, buffer
content, decode and descriptor are the same whether they were accumulated or
computed by a pass, except the descriptor bit ACCUMULATED, which tells you
which path the block took. Only the time at which the decode starts differs.

There are two accumulators, each holding S_0 to S_31 of the 175 columns of one
block, and each with a stage of ACC_STAGE_ROWS (8) rows in front of it. A
row's beats are held in the stage until ingest has accepted the row into its
open block (well-formed, the first copy of its row number, and the block still
open at its last beat), and only then added. A row that is malformed, late,
of a dropped block or cut by a flush is never added, so an accumulator holds
exactly the rows that a pass would read.

When a block opens into a slot with ACCUM.ENABLE set, it takes a free
accumulator, which starts from zero. When none is free, it takes an
accumulator whose block has closed and that no other block waits for (the one
whose block opened first when both qualify, because its hand-over comes
first), and its accepted rows wait in its stage until that accumulator's
hand-over ends. A stage that waits never holds back
the rows of the other open block. A dropped block takes no accumulator.

.. list-table:: Fallback to a syndrome pass
   :header-rows: 1

   * - Cause
     - Decided
     - Counter
   * - ACCUM.ENABLE was 0 when the block opened
     - At the open
     - CNT_ACC_FB_DISABLED
   * - No accumulator free, and none closed without a waiting block
     - At the open
     - CNT_ACC_FB_NONE
   * - A row number arrives a second time in the block, well-formed or not
     - At the end of the second copy, or at the flush that cuts it
     - CNT_ACC_FB_DUP
   * - A beat finds the block's stage full
     - At that beat
     - CNT_ACC_FB_OVF

A block that falls back gets its first syndrome pass from the buffer exactly
as before, and its descriptor has ACCUMULATED clear. A fallback costs time
only: ingest never stalls and no row is lost. A block that falls back after
taking an accumulator releases it once its rows have left the stage. A block
that waits for a hand-over that itself waits for a free bank fills its stage
and falls back by overflow. The first and third causes follow from the stream
alone. The second and fourth depend on how fast earlier blocks leave the
accumulators, so a test reads them from the counters and the descriptors.

When an accumulated block has closed and its last accepted row has been
added, its syndromes are handed over to a free syndrome bank, one column per
cycle (about 176 cycles), and the accumulator is then free. If the block has
rows that did not arrive well-formed, or rows with byte flags, a sparse pass
follows on the syndrome pass unit. It writes the 11 words of each such missing
row as zeros, reads each row flag word that holds a flag once, and builds the
column flag maps of both slices of each word. It never reads the buffer. Every
flag word with a flag is read whatever FLAG_LIMIT and the erasure mask say,
because FLAG_LIMIT is sampled later, at decode start, and the flagged-byte
count is reported in every case. A block with no missing row and no flag has
no sparse pass. Every column flag map of the bank that the sparse pass does
not write reads as zero, whatever the bank held before.

The hand-over, with its sparse pass, takes the place of the block's first
syndrome pass in every rule that names that pass. It runs in block order with
the other first passes and needs a free bank. A context can be bound to the
block at its start, and the row table load runs during it. DEADLINE counts
from its end. A re-pass or combine pass yields to it as to a first pass (see
Syndrome pass order). A closed block that finds no free bank keeps its
accumulator until a bank is free. The decode's first column job waits until
the hand-over and the sparse pass have ended and the row table has been
loaded. No correction, drain read or re-pass of the slot reaches a missing
row before its zeros have been written.

With DECODE.CONTEXTS = 2 and every port ready, the context of an accumulated
block with no missing row and no flag requests its first column job within
400 cycles of the later of its close and the first cycle in which a context is
free and no other row table load runs. Each missing row adds 11 cycles, each
flag word read 1 and each slice with flags 16. The solvers then take the job
by the engine priority of Decode contexts, so when an older block in the first
two half-iterations of its first decode holds them, as after a FLUSH that
closes two blocks at once, the job waits for that block's column pass. A clean accumulated block is read from
the buffer once, by the drain.

ACCUM.ENABLE is sampled when a block opens, so a write affects blocks that open
after it. A write whose access phase ends at the edge at which a block's first
beat is taken applies to that block. With 0, every block takes a syndrome pass
as before. A re-pass and a combine pass always read the slot, because they
recompute from corrected or combined content, and a re-decoded block keeps the
ACCUMULATED bit of its first decode. FLUSH and a reposition close both open
blocks, and each then hands over as any closed block. Reset empties the
accumulators and their stages. A mode change takes effect only once every slot
is free, so no accumulator is in use at a change.

Drain and descriptors
~~~~~~~~~~~~~~~~~~~~~

A decoded block drains once the buffer has no pending correction for its slot.
The decoder does not wait for these writes, because it never reads the buffer,
so it can take the next block while corrections of the last one are still
queued. Every correction carries the slot of the block whose job produced it.
The block's 2,422 data beats leave on ``hout``, followed by its 16-beat
descriptor on ``sts``. A dropped-block descriptor has no data. Descriptors
leave in block order. The slot is free once its descriptor has been sent.

.. list-table:: Status descriptor, 16 beats of 64 bits, TLAST on beat 15
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [15:0]
     - Block number (first block of a drop record)
   * - 0
     - [16]
     - CLEAN, all syndromes zero at the end
   * - 0
     - [17]
     - FAILED, not clean (not set on a drop record)
   * - 0
     - [18]
     - CAP, the decode ended at the half-iteration cap
   * - 0
     - [19]
     - PREEMPT, ended early to free a slot
   * - 0
     - [20]
     - DEADLINE, ended early at the slot deadline
   * - 0
     - [21]
     - REREAD, the host should read the block again. Set only with PREEMPT,
       DEADLINE or UNDECODED, and on drop records
   * - 0
     - [22]
     - DROPPED, a drop record
   * - 0
     - [23]
     - ERASE_OFF, more than four dead tracks, track erasures disabled
   * - 0
     - [24]
     - UNDECODED, more than 32 erased rows
   * - 0
     - [25]
     - REDECODED, decoded again with rewritten rows or after a combine (see
       Rewritten rows and Combining two reads)
   * - 0
     - [26]
     - WRITE, 0 in every read-mode descriptor
   * - 0
     - [27]
     - RETAINED, the block is kept in its slot for a combine (see Combining
       two reads)
   * - 0
     - [28]
     - COMBINED, decoded again from two reads combined
   * - 0
     - [29]
     - ACCUMULATED, the first syndromes of the block were accumulated at
       ingest (see Syndrome accumulation)
   * - 0
     - [41:32]
     - h, half-iterations run
   * - 0
     - [47:42]
     - Post-processing rounds that changed the block, saturating at 63
   * - 0
     - [63:48]
     - Drop record: number of blocks dropped. Otherwise the flagged-byte
       count (see Byte flags)
   * - 1
     - [31:0]
     - Erasure mask, one bit per track
   * - 1
     - [40:32]
     - eps, number of erased rows
   * - 1
     - [56:48]
     - Number of missing rows
   * - 1
     - [63:57]
     - Number of rows replaced by rewritten rows
   * - 2 to 5
     - all
     - Row failing, row 64(b-2)+i in bit i of beat b
   * - 6 to 8
     - [63:0], [63:0], [46:0]
     - Column failing, column 64(b-6)+i in bit i of beat b
   * - 8
     - [55:48]
     - Dropped-column count (see Byte flags)
   * - 9 to 11
     - [63:0], [63:0], [46:0]
     - Column anchored, column 64(b-9)+i in bit i of beat b
   * - 11
     - [56:48]
     - Number of rows taken from the retained copy by a combine
   * - 12 to 15
     - all
     - Row exact at arrival, row 64(b-12)+i in bit i of beat b

Unused bits are zero. A drop record has zeros in beats 1 to 15 and sets
DROPPED and REREAD only, with the number of blocks in beat 0 [63:48].

Write path
----------

In write mode the host sends user data on ``hin``, the encoder turns each
block of 2,422 host beats into 256 encoded rows, the formatter sends every row
on ``wr`` and keeps a copy in a slot, and the verify head returns each row on
``vfy`` after it has been written. Rows that do not verify are rewritten from
the slot. Every written block ends with a descriptor on ``sts`` and a record
in the block-status queue.

Encoder
~~~~~~~

A block takes 2,422 host beats. User byte 16i+k is byte k of beat i, and user
byte k goes to row k / 173, column k mod 173, as on ``hout``. The encoder
appends the two C1 parity bytes of each data row as columns 173 and 174, and
after row 223 it sends the C2 parity rows 224 to 254 and the extension row
255. The block is the codeword of the code described above, equal to the
reference model's encoder. The next block starts from a zero state with no gap
beyond the parity rows.

The block's last host beat is the beat with TLAST or beat 2,421, whichever
comes first. The following cases are framing errors. The block is still
encoded and written, the descriptor flags the error, CNT_HOST_ERR counts the
block once and IRQ HOST_ERR is raised.

.. list-table:: Host framing
   :header-rows: 1

   * - Case
     - Outcome
   * - TLAST before beat 2,421
     - The block ends at that beat. Its remaining user bytes are zero.
       HOST_SHORT
   * - Beat 2,421 without TLAST
     - The block ends at beat 2,421, and the next beat starts the next block.
       HOST_LONG
   * - TKEEP not 0xFFFF on a beat
     - The beat still carries 16 positions. Bytes with TKEEP low are zero.
       HOST_KEEP

The encoder takes one cycle per row beat and one bubble cycle per row, so a
block leaves in 256 x 12 = 3,072 cycles when ``wr`` never stalls, and the host
can then send one beat in most cycles. ``hin_tready`` is low while the encoder
waits for the write channel or for a free slot. The encoder buffers at most
three host beats, so with ``wr`` never stalled and a host beat offered in every
cycle, ``hin_tready`` is low in exactly 650 of the 3,072 cycles of a block,
most of them while the parity rows leave.

CNT_HOST_ERR counts a block with a framing error, and IRQ HOST_ERR is raised,
when the block's last row beat leaves the encoder. A beat can set more than one
flag, for example TLAST early with TKEEP not 0xFFFF.

While a mode change is pending (CTRL.MODE differs from STATUS.MODE_ACTIVE),
``hin_tready`` stays low at the start of a block, so the first beat of a new
block is not taken. A block already started is taken and encoded to its end,
because the change waits for the encoder to be idle.

Write channel
~~~~~~~~~~~~~

Every row leaves on ``wr`` as 11 row beats in row order, with TUSER track = row
mod 32, the row and the block number, and the rewrite flag. The first written
block after reset takes the number in WR_BLOCK, and each later block the next
number modulo 2^16. A block starts in the cycle at whose end its first row beat
is taken into its slot. With the encoder idle, a free slot, no rewrite waiting
and ``wr`` ready, that cycle begins at the third rising edge after the block's
first host beat is taken, and otherwise it comes later. A write to WR_BLOCK
sets the number of the next block that starts, also while a block is being
written. Software must not write the number of a written block that still holds
a slot, because a verify row names its block by number alone. A block takes the
lowest free slot at its first row, and each row is written into the slot as it
is sent. While no slot is free the encoder waits at the block's first row.
``wr_tready`` low stalls the encoder and then the host, and no beat is lost or
sent twice.

Verify
~~~~~~

``vfy_tready`` is high in every cycle of write mode. A verify row is checked
like a read row (11 beats, TKEEP, TLAST, track equal to row mod 32, TUSER bits
[29:0] constant) and its S1 and S2 are computed. The byte flags are ignored,
because a verify row is judged by exactness alone. The block number of its first beat
must name a written block that still holds a slot, or the row is discarded
and counted in CNT_VFY_DISCARD. Otherwise the outcome is:

.. list-table:: Outcome of a verify row of a held block
   :header-rows: 1

   * - Case
     - Outcome
   * - Row already verified exact
     - Ignored
   * - Well-formed, syndromes zero, sync-loss flag low
     - The row is verified exact
   * - Otherwise (not exact, sync loss, or malformed)
     - Counted in CNT_VFY_BAD and the block's VFY_BAD count. The row is
       queued for rewrite unless it is already queued

The verify window of a written block closes when the first verify row is
seen of a block written at least two blocks after it, and again each time
VFY_TIMEOUT cycles pass after the last row of the block was sent (new or
rewritten). Blocks are counted in the order in which the encoder started them,
whatever their numbers, so a write to WR_BLOCK that skips numbers does not
close a window early. At each close, every row of the block that is neither
verified exact nor queued in that cycle is queued and counted as verified bad.
A verify row judged in the close cycle is taken first, so its own row keeps
the outcome of the table above. A lost verify row is therefore rewritten
rather than waited for, and DEADLINE = 0 cannot hang the write path.

The rows chosen by a close count as queued from the close cycle on, so a
verify row of one of them that arrives later finds it queued. An exact copy
marks the row verified exact but leaves its entry in place, and the row is
still rewritten. The entries themselves are pushed afterwards, one per cycle
in row order, in the cycles in which no verify row is judged. A verify row
judged bad during these cycles therefore enters the queue ahead of the
remaining rows of the close. When rows of several blocks' closes are
waiting, the block started first goes next. Each row of a close is counted in
CNT_VFY_BAD and in the block's VFY_BAD at its turn, and every row is counted,
also when the block has ended before its turn. Because the counts follow one
row per cycle, they can trail the close by a few hundred cycles, and the
block's descriptor waits until the last row of its closes has been counted.

A row of a close that finds the queue full flags its block OVERFLOW, as any
other row does. The block's entries already in the queue are then removed,
and the rows of the close not yet pushed are counted but not queued.

A row counts as sent when its last beat is taken on ``wr``. The timeout of a
block starts when its row 255 is first sent and restarts at each later send of
one of its rows, so it never queues a row that the encoder has not yet
delivered. A close by stream needs a verify row of a held block, so a row
with a stray block number closes nothing. A malformed row is judged with the
row and block number of its first beat, at its TLAST or at its 12th beat.

Rewrite queue
~~~~~~~~~~~~~

The rewrite queue holds RWQ_DEPTH (64) entries of slot, block and row, in
first-in first-out order. At most one entry enters per cycle, either a verify
row judged bad or a row of a window close (see Verify). At each row boundary
the formatter sends the head of the queue ahead of the next new row. A rewrite
reads the row back from the slot and sends it on the row's own track with the
rewrite flag set. It is counted in CNT_REWRITES and in the block's REWRITES
count, and it is verified again like any other row. A row that must be queued
after it has already been rewritten RETRY times is not queued, and its block
is flagged for full rewrite with the reason RETRY.

A row is rewritten only when its queue entry reaches the head, so the number
of times it has been queued equals the number of times it has been rewritten
whenever it is not in the queue. An entry removed by a purge keeps its place
until the head passes it. A row pushed in the cycle its slot is purged takes
a place and is removed at once. The head skips one such entry per cycle, and
all of them at once when no live entry is left. Until then it still counts
toward RWQ_DEPTH, so a row can find the queue full while fewer than 64 entries
are live.

Block end
~~~~~~~~~

A written block is done when all 256 rows have verified exact. It is flagged
for full rewrite when a row cannot enter the full queue (OVERFLOW, counted in
CNT_RWQ_OVF), when a row reaches its retry limit (RETRY), or when it is not
done DEADLINE cycles after its row 255 was first sent (DEADLINE, never with
DEADLINE = 0). A flagged block's queue entries are removed before its slot is
freed, and it takes no further rewrites. The host should then write the block
again. Blocks end in any order, but their descriptors leave in block order, and
each slot is freed when its descriptor is handed to the drain. Verify rows of
a block whose slot was freed are discarded and counted.

A block ends when it is done or flagged, and its descriptor gives its state at
that moment, with the rows of its last window close counted in VFY_BAD even
when their turn came after the end. The queue entries of a done block are removed as for a flagged
block. A flagged block is never reported DONE, even if its remaining rows
verify exact later. Verify rows of an ended block that still holds its slot
are still checked, and a bad one is counted in CNT_VFY_BAD, but they change
neither the block's counts nor its verified map. The encoder still delivers
every row of a block flagged while it is being written, and the descriptor
waits until row 255 has been sent and no rewrite of the block is being read
from the slot.

.. list-table:: Write descriptor, 16 beats of 64 bits, TLAST on beat 15
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - [15:0]
     - Block number
   * - 0
     - [16]
     - DONE, every row verified exact
   * - 0
     - [17]
     - FULL_REWRITE, the host should write the block again
   * - 0
     - [18], [19], [20]
     - Reason of a full rewrite: OVERFLOW, RETRY, DEADLINE (the first that
       happened; two in one cycle set both)
   * - 0
     - [21], [22], [23]
     - Host framing: HOST_SHORT, HOST_LONG, HOST_KEEP
   * - 0
     - [26]
     - WRITE, 1
   * - 0
     - [41:32]
     - REWRITES, rows sent with the rewrite flag, saturating at 1,023
   * - 0
     - [57:48]
     - VFY_BAD, verify rows of the block found bad and rows queued at a
       window close, saturating at 1,023
   * - 2 to 5
     - all
     - Row verified exact, row 64(b-2)+i in bit i of beat b

Other bits are zero. The first two beats form the block-status record, as in
read mode.

Rate
~~~~

With ``wr`` never stalled, the encoder sends a block in 3,072 cycles. At the
tape rate the write channel takes 44,800 bytes per 17,440 cycles (32 tracks
at 36 MB/s), which a 1,000 MB/s host stream fills, so every rewrite costs one
row of host throughput. With k rewrites per block the host rate is
1,000 x 256 / (256 + k) MB/s.

Modes
-----

CTRL.MODE selects read (0) or write (1). STATUS.MODE_ACTIVE is the mode in
force. A written mode takes effect once every slot is free and both paths are
idle: no block open in ingest and no row in flight, no partial block in the
encoder, an empty rewrite queue and no written block held. Until then the old
mode goes on, every hold of a read block ends (see Rewritten rows), and a
retained block is freed once no combine holds it (see Combining two reads). The
last write descriptor can still be leaving on ``sts`` when read mode takes
effect, because a written block's slot is freed when its descriptor is handed
to the drain. To leave read mode with a block still open, write CTRL.FLUSH.
Writing the mode in force back to CTRL.MODE while a change is pending
withdraws the change.

Ingest handles each read beat in the mode in force in the cycle after the
beat arrives, and it is idle only when no beat is on the port, no row has
started without its TLAST (a discarded row counts too) and no block is open
or still being closed. A mode change therefore falls between rows, and a row
is never split across the modes. CNT_RD_DISCARD counts every beat discarded in
write mode, malformed rows included. Discarded beats are not counted as late,
duplicate or malformed rows and do not reach the dead-track detector.

The buffer's ingest and drain ports and the drain's descriptor input belong to
the path of the mode in force. The other path sees no grant, read response,
descriptor hand-off or slot release, and its requests are not passed on.
Because the mode changes only when both paths are idle, no read response or
held slot crosses a mode change.

.. list-table:: Ports in each mode
   :header-rows: 1

   * - Port
     - Read mode
     - Write mode
   * - ``rd``
     - Rows are ingested
     - TREADY high, beats discarded and counted in CNT_RD_DISCARD
   * - ``hin``, ``vfy``
     - TREADY low
     - Host data and verify rows are taken
   * - ``wr``
     - Idle
     - Encoded rows and rewrites
   * - ``hout``
     - Decoded blocks
     - Idle
   * - ``sts``
     - Read descriptors
     - Write descriptors

Dead-track detector
-------------------

Each track has a tumbling window of DTD_WINDOW rows of that track, a count of
exact rows in the window and a state, live or dead. A well-formed row is
reported as exact when its syndromes are zero and its sync-loss flag is low.
Missing and malformed rows are reported at block close as non-exact. Rows of
dropped blocks count. Late rows do not. When a track's window fills, a live
track with an exact count of DTD_DEAD or fewer becomes dead, a dead track with
DTD_LIVE or more becomes live, and the window restarts. Reports reach the
detector in stream order. The detector counts a well-formed row at the sixth
rising edge after its last beat, and later while block closes are reported
ahead of it (eight cycles each), but never later than the 26th rising edge
after its last beat. The missing rows of a block are reported when it closes,
which is at the first beat of the row that closes it, at the last beat of its
256th row (after that row's own report), or at a flush. The erasure mask of a
block is the set of dead tracks at that moment, before its own missing rows
count. Writing DTD_WINDOW or DTD_THRESH restarts every window without changing
the states, at the first rising edge after the access phase. A row counted at
that edge is the first row of its new window.

With the defaults (a window of 32, dead at zero exact rows, live at four), a
live track at one flipped bit per row (a binary symmetric channel bit rate of
1/1,400) is exact with probability e^-1 per row and is declared dead with
probability about 4 x 10^-7 per window. A track replaced by random bytes is
declared dead by the end of the first full window of random rows, so within 64
of its rows, unless one of those random rows happens to be exact (about
5 x 10^-4 per window).

Registers
---------

APB4, 32-bit data, 12-bit byte address, no wait states (PREADY is high in
every cycle out of reset and low in reset). PSLVERR is high for an access to
an address at or above 0x0F4 or not word-aligned. PPROT is ignored. PSTRB
selects the written bytes of read-write registers. Writes to read-only
registers are ignored.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x53414D01
     - Block identifier
   * - 0x004
     - CTRL
     - RW
     - 0
     - [0] MODE (0 read, 1 write), [8] FLUSH (write 1 to close every open
       block, reads 0), [9] STATS_CLR (write 1 to clear every counter, reads 0),
       [10] RETAIN_ARM (write 1 to arm the retained block, reads 0),
       [11] RETAIN_RELEASE (write 1 to free the retained block's slot,
       reads 0)
   * - 0x008
     - CAP
     - RW
     - 350
     - [9:0] half-iteration cap. A write of 0 stores 1
   * - 0x00C
     - DEADLINE
     - RW
     - 29,000
     - [23:0] block deadline in cycles. A read block counts from the end of
       its syndrome pass and a written block from the first send of its row
       255. 0 disables it
   * - 0x010
     - VOTE
     - RW
     - 33
     - [8:0] vote threshold of post-processing. A write of 0 stores 1
   * - 0x014
     - DTD_WINDOW
     - RW
     - 32
     - [12:0] window in rows per track, 1 to 4,096. A write of 0 stores 1 and
       a larger value stores 4,096
   * - 0x018
     - DTD_THRESH
     - RW
     - 0x0004_0000
     - [12:0] DTD_DEAD, [28:16] DTD_LIVE
   * - 0x01C
     - IRQ_EN
     - RW
     - 0
     - Enable per IRQ_STATUS bit
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0
     - [0] RECORD, a record entered the block-status queue. [1] QUEUE_OVF.
       [2] DROPPED. [3] PREEMPT. [4] DEADLINE. [5] ERASE_OFF, raised when a
       block closes with more than four dead tracks in its mask. [6] FAILED.
       [7] FULL_REWRITE, a written block was flagged for full rewrite.
       [8] HOST_ERR, a written block had a host framing error.
       [9] REDECODED, a block was decoded again with rewritten rows or after a
       combine
   * - 0x024
     - STATUS
     - RO
     - 0x0000_000E
     - [2:0] free slots, [3] IDLE (every slot free and no descriptor waiting for the drain), [4] MODE_ACTIVE,
       [12:8] queue level 0 to 16, [17:16] CTX_BUSY (bit 16 decode context 0
       busy, bit 17 decode context 1 busy). Free slots and IDLE are those of
       the mode in force, and count a retained slot as free
   * - 0x028
     - BSQ_DATA0
     - RO
     - 0
     - Head record, descriptor beat 0 bits [31:0]
   * - 0x02C
     - BSQ_DATA1
     - RO
     - 0
     - Head record, descriptor beat 0 bits [63:32]
   * - 0x030
     - BSQ_DATA2
     - RO
     - 0
     - Head record, descriptor beat 1 bits [31:0]
   * - 0x034
     - BSQ_DATA3
     - RO
     - 0
     - Head record, descriptor beat 1 bits [63:32]
   * - 0x038
     - BSQ_POP
     - WO
     - 
     - Any write removes the head record. No effect when empty. Reads 0
   * - 0x03C
     - DEAD_TRACKS
     - RO
     - 0
     - Current dead-track state, one bit per track
   * - 0x040
     - CNT_BLOCKS
     - RO
     - 0
     - Read descriptors of slot-holding blocks
   * - 0x044
     - CNT_CLEAN
     - RO
     - 0
     - Blocks ended clean
   * - 0x048
     - CNT_FAILED
     - RO
     - 0
     - Blocks ended failed
   * - 0x04C
     - CNT_EARLY
     - RO
     - 0
     - Blocks ended by PREEMPT or DEADLINE
   * - 0x050
     - CNT_DROPPED
     - RO
     - 0
     - Blocks dropped
   * - 0x054
     - CNT_ROW_CORR
     - RO
     - 0
     - Bytes corrected by row solves, post-processing included
   * - 0x058
     - CNT_COL_CORR
     - RO
     - 0
     - Bytes corrected by column decodes
   * - 0x05C
     - CNT_LATE
     - RO
     - 0
     - Late rows
   * - 0x060
     - CNT_DUP
     - RO
     - 0
     - Duplicate rows
   * - 0x064
     - CNT_MALFORMED
     - RO
     - 0
     - Malformed rows
   * - 0x068
     - CNT_BUF_READS
     - RO
     - 0
     - Buffer word reads by the syndrome pass and the drain. A first pass
       reads 2,816 words less 11 for each missing row, whose words it writes
       as zeros. A re-pass reads 2,816 less 11 for each missing row that no
       staged row replaced, and none when it replaces no row. A combine pass
       reads 2,816 less 11 for each missing row of the combined block, the
       words of rows taken from the retained slot included. The hand-over
       and sparse pass of an accumulated block read none. The drain reads
       11 words for each of the 224 data rows of a block it drains, and in write mode
       11 words for each row read back for a rewrite, because the formatter
       reads through the drain port
   * - 0x06C
     - CNT_SOLVER
     - RO
     - 0
     - Enabled cycles of both solvers, summed
   * - 0x070
     - CNT_CHIEN
     - RO
     - 0
     - Enabled cycles of the Chien-Forney unit
   * - 0x074
     - CNT_QUEUE_OVF
     - RO
     - 0
     - Records lost to a full block-status queue
   * - 0x078
     - WR_BLOCK
     - RW
     - 0
     - [15:0] number of the next block the encoder starts. Reads give the
       number in force, which is the number of the next block while the
       encoder is idle
   * - 0x07C
     - RETRY
     - RW
     - 3
     - [3:0] rewrites of one row before its block is flagged for full
       rewrite. A write of 0 stores 1
   * - 0x080
     - VFY_TIMEOUT
     - RW
     - 8,720
     - [23:0] verify window timeout in cycles. A write below 4,096 stores
       4,096
   * - 0x084
     - HOLD
     - RW
     - 34,880
     - [23:0] cycles a failed read block is held after its decode ends.
       0 disables staging and holding
   * - 0x088
     - CNT_WR_BLOCKS
     - RO
     - 0
     - Write descriptors
   * - 0x08C
     - CNT_REWRITES
     - RO
     - 0
     - Rows sent with the rewrite flag
   * - 0x090
     - CNT_VFY_BAD
     - RO
     - 0
     - Verify rows found bad, and rows queued at a window close
   * - 0x094
     - CNT_RWQ_OVF
     - RO
     - 0
     - Rows that found the rewrite queue full
   * - 0x098
     - CNT_FULL_REWRITE
     - RO
     - 0
     - Written blocks flagged for full rewrite
   * - 0x09C
     - CNT_VFY_DISCARD
     - RO
     - 0
     - Verify rows discarded (block not held)
   * - 0x0A0
     - CNT_RD_DISCARD
     - RO
     - 0
     - Read-port beats discarded in write mode
   * - 0x0A4
     - CNT_HOST_ERR
     - RO
     - 0
     - Written blocks with a host framing error
   * - 0x0A8
     - CNT_STAGED
     - RO
     - 0
     - Late rows staged for a re-decode
   * - 0x0AC
     - CNT_REDECODED
     - RO
     - 0
     - Blocks decoded again with rewritten rows or after a combine
   * - 0x0B0
     - FLAG_LIMIT
     - RW
     - 30
     - [7:0] written, [4:0] read: the most erasures that a column takes with
       byte flags. A write above 31 stores 31. 0 disables byte flags
   * - 0x0B4
     - CNT_FLAGGED
     - RO
     - 0
     - Flagged-byte counts of read descriptors, summed
   * - 0x0B8
     - CNT_FLAG_DROP
     - RO
     - 0
     - Dropped-column counts of read descriptors, summed
   * - 0x0BC
     - RETAIN
     - RW
     - 1
     - [0] ENABLE, retain a block whose descriptor sets FAILED or REREAD
   * - 0x0C0
     - RETAIN_STATUS
     - RO
     - 0
     - [0] VALID, a block is retained. [1] ARMED. [2] COMBINING, the
       retained block is being combined. [31:16] block number of the
       retained block (0 when none is)
   * - 0x0C4
     - CNT_RETAINED
     - RO
     - 0
     - Read descriptors with RETAINED
   * - 0x0C8
     - CNT_COMBINED
     - RO
     - 0
     - Read descriptors with COMBINED
   * - 0x0CC
     - CNT_COMBINED_CLEAN
     - RO
     - 0
     - Read descriptors with COMBINED and CLEAN
   * - 0x0D0
     - CNT_RETAIN_FREED
     - RO
     - 0
     - Retained blocks freed without a combine, reset aside
   * - 0x0D4
     - DECODE
     - RW
     - 2
     - [1:0] CONTEXTS, the number of decode contexts in use, 1 or 2. A write
       of 0 stores 1 and a write of 3 stores 2
   * - 0x0D8
     - CNT_OVERLAP
     - RO
     - 0
     - Blocks whose decode started while the other decode context was busy
   * - 0x0DC
     - ACCUM
     - RW
     - 1
     - [0] ENABLE, accumulate the column syndromes of blocks that open from
       now on (see Syndrome accumulation)
   * - 0x0E0
     - CNT_ACCUM
     - RO
     - 0
     - Read descriptors with ACCUMULATED
   * - 0x0E4
     - CNT_ACC_FB_DISABLED
     - RO
     - 0
     - Blocks that fell back because ACCUM.ENABLE was 0 at their open
   * - 0x0E8
     - CNT_ACC_FB_NONE
     - RO
     - 0
     - Blocks that fell back because no accumulator could be taken at their
       open
   * - 0x0EC
     - CNT_ACC_FB_DUP
     - RO
     - 0
     - Blocks that fell back on a row that arrived twice
   * - 0x0F0
     - CNT_ACC_FB_OVF
     - RO
     - 0
     - Blocks that fell back because their stage was full

Counters are 32 bits and saturate. The block-status queue holds 16 records.
A record is pushed when a descriptor is handed to the drain, so records are in
block order. When the queue is full the new record is discarded, QUEUE_OVF is
set and CNT_QUEUE_OVF counts it. Every counter counts an event at the end of
the cycle after the event reaches the register block, which an event of
another unit does up to one cycle after it happens. An event that reaches the
register block in the access phase of a STATS_CLR or in the cycle before it is
not counted. ``irq`` is high while any bit of
IRQ_STATUS AND IRQ_EN is set. A write to IRQ_STATUS clears the bits written
as 1 in the bytes that PSTRB selects. A register write and a hardware event
that set and clear one IRQ_STATUS bit in the same cycle leave it set. A BSQ_POP and a
push in the same cycle are both carried out. MODE takes effect as described
in Modes. A write to WR_BLOCK whose access phase ends at or after the rising
edge that begins the cycle in which a block starts (see Write channel) applies
to the next block, and its bytes with PSTRB low keep the number in force.

Access timing
~~~~~~~~~~~~~

A write takes effect at the end of its access phase. A read returns the value
that the register holds in the cycle of its setup phase (PSEL high, PENABLE
low). The block captures that value at the end of the setup phase and drives
PRDATA and PSLVERR from registers in the access phase, so no path runs from
PADDR to PRDATA within a cycle. Reads have no side effects: the block-status
queue is popped only by a write to BSQ_POP, and no counter is cleared by a
read.

A write of DECODE.CONTEXTS is stored at the end of its access phase, like
every read-write register, and is used by every block that enters decode from
the next cycle on. A block that already holds a context finishes its decode
there. With CONTEXTS = 1 a block enters only while no context is busy, so
after a write of 1 while context 1 is busy no block enters until it is free.

You can start a transfer in the cycle after the access phase of the previous
one. A read right after a write of the same register returns the written
value. This also holds for WR_BLOCK, although the write path takes the new
number one cycle after the access phase.

The registers below can change between the setup and the access phase of a
read. The read returns the value from before the change, and the next read
returns the new value.

.. list-table:: Changes between the two phases of a read
   :header-rows: 1

   * - Register
     - Change
   * - Counters
     - An event is counted at the end of the cycle after it reaches the
       register block (see Registers), so an event in the two cycles before
       the setup phase can be missing from the value read. A release by
       CTRL.RETAIN_RELEASE is counted at the end of the third cycle after the
       write's access phase. CNT_OVERLAP counts the sequencer's overlap pulse
       in the same way
   * - IRQ_STATUS
     - A bit set by an event in the setup phase
   * - STATUS
     - The queue level after a record is pushed, the free slots, IDLE,
       MODE_ACTIVE and CTX_BUSY. CTX_BUSY is read from the sequencer's
       context register, which sets a context's bit at the end of the cycle
       in which the context takes a block and clears it at the end of the
       cycle in which the block's decode end is written into its descriptor
       record. A read whose setup phase is in the next cycle or later shows
       the change
   * - BSQ_DATA0 to BSQ_DATA3
     - The head record, when a record enters an empty queue
   * - DEAD_TRACKS
     - The dead-track state
   * - RETAIN_STATUS
     - A retention, an arming, a combine decision and a release. An arming
       or release by a CTRL write shows in a read whose setup phase is at
       least two cycles after the write's access phase
   * - WR_BLOCK
     - The number in force, which advances when a written block starts

A setup phase that is not followed by an access phase, because PSEL falls or a
new setup phase starts, has no effect. No register is written, popped or
cleared. For an address that returns PSLVERR, PSLVERR is high in the cycle
after such a setup phase although PSEL is low, where the APB protocol ignores
it. A transfer whose setup phase falls in the last cycle of reset is answered
in the first cycle after reset.

Reset
-----

There is one clock domain. Reset clears all control state: open blocks,
slots, queues, worklists, counters, registers, the accumulators with their
stages and the dead-track state. It does not clear SRAM contents. Blocks in flight, written blocks, queued
rewrites, staged rows and a retained block are lost without a descriptor.
No port accepts a transfer while ``rst_n`` is low: rd_tready, vfy_tready,
hin_tready and pready are low, and hout_tvalid, sts_tvalid and wr_tvalid are
low. Every port accepts a transfer in the first cycle after reset ends, except
``hin`` and ``vfy``, which are held off because reset selects read mode.

Because the reset is synchronous, these values hold from the first rising
edge of ``clk`` with ``rst_n`` low, even when every register starts unknown.
From that edge on, every TVALID, TREADY and TLAST, pready, pslverr and irq is
0 or 1 in every cycle, in reset and after it.
