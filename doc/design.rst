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
       S2 as the bytes arrive, keeps two blocks open and closes them.
   * - sam_dtd
     - Counts exact rows per track over a tumbling window and keeps a
       dead or live state per track with hysteresis.
   * - sam_buf
     - Six block slots, each 11 banks of 256 x 128 single-port macros (one
       per 16-column slice). Per-macro arbitration with ingest first, a
       one-entry skid register on each correction input so that its ready is
       a register, and a correction queue per bank that turns byte
       corrections into read-modify-writes.
   * - sam_csyn
     - Column syndrome pass over a closed slot in 2,816 cycles, two syndrome
       banks, column jobs to the solvers, and incremental updates from row
       corrections.
   * - sam_kes
     - Two errors-and-erasures solvers, reformulated inversionless
       Berlekamp-Massey over S_0 to S_31.
   * - sam_chf
     - Chien search over 16 rows per cycle, Forney values, the extension-row
       value and the column verdict.
   * - sam_row
     - The working row syndrome table, single-error and erasure-mode row
       solves, the anchor check and the binary-image filter.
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
nonzero-column map in one of the two syndrome banks. The row unit loads the
block's row syndromes from the row status table written by ingest. The
sequencer then runs passes until the decode ends. In a column pass it asks the
syndrome store for each listed column with nonzero syndromes, the store hands
the syndromes to a free solver, the solver's locator and evaluator go to the
Chien-Forney unit, and a successful column sends its corrections to the buffer
and to the row unit, which updates the row syndromes. In a row pass the
sequencer sends each listed row to the row unit, which solves it and sends an
accepted correction to the buffer and to the syndrome store. Once the decode
has ended and every queued correction is written, the drain reads rows 0 to
223 once and sends the user bytes and the descriptor.

Rewritten rows arrive after their block has closed (see the interface
specification, Rewritten rows). While a block's staging window is open,
ingest keeps its exact late rows in a staging store beside the slots, tagged
with slot and row, and a block whose decode ends failed is held in its slot.
When the window of a held block closes, the sequencer asks the
syndrome store for a re-pass. The re-pass copies each staged row whose stored
copy was not exact at arrival into the slot, runs the normal syndrome pass over
the slot and recomputes the S1 and S2 of every row from the content into the
row status table, so the re-decode starts from the content after the first
decode. The decoder then takes the block ahead of the next block in order, for
a fresh decode with every anchor clear. If no row was replaced, the block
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
through the buffer's ingest port, which nothing else uses in write mode. A
block takes the lowest free slot at its first row, and the encoder waits there
while no slot is free. Verify rows are framed and checked like read rows. An
exact row is marked in the slot's verified map, and a bad row enters the
rewrite queue. At each row boundary the head of the queue goes out ahead of
the next new row, read back from the slot through the drain port and flagged
as a rewrite. A verify window closes on a verify row of a block started two or
more blocks later and on VFY_TIMEOUT. Each slot keeps a four-bit start count
for the first of these, because block numbers can jump at a write to WR_BLOCK.
A close marks every row that is neither verified nor queued as queued in one
cycle and copies those rows into the slot's pending map. A walk of 16 rows a
step then counts and pushes them, one per cycle in which no verify row is
judged, so a lost verify row is rewritten rather than waited for. A block is
done when all 256 rows are verified. It is flagged for full rewrite on a full
queue, at a row's retry limit or at DEADLINE, and its queue entries are then
purged. Descriptors go to the drain in block order with no data, and each
slot is freed at its hand-off.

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
     - 2 x 175 x 256 bits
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
   * - Working row table
     - 256 x 16 bits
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
   * - Re-pass row syndromes
     - 256 x 16 bits
     - flops

Every array over 4,096 bits sits behind the RAM wrapper, sam_ram_sp, which
maps it to an ASAP7 fakeram macro. The simulation models of the macros in
rtl/ram/models are the project's own: one parameterized model
(sam_ram_macro_model) behind a thin wrapper per macro, which keeps the macro's
name and pins for the layout. Their read data is defined only in the cycle
after a read.
