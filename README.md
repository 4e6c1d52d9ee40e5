# Samarinda-ECC

Samarinda-ECC is the error-correction subsystem of a 32-track tape drive ASIC.
It decodes a Reed-Solomon product code of 256 rows of RS(175,173) by 175
columns of extended RS(256,224) at 1,000 MB/s of user data on one 450 MHz
clock (ASAP7), with an anchored iterative decoder that runs until nothing
changes, the binary-image filter, post-processing for miscorrections and stall
patterns, and a dead-track detector. The RTL is hand-written SystemVerilog,
apart from the Galois-field tables that a committed script generates.

```
 hin ──► sam_enc ──rows──► sam_fmt ◄── vfy
                            │  ▲ │
                 row copies │  │ └──► wr, write descriptors to sam_out
                            ▼  │ rewrite reads
 rd ──► sam_ing ──rows──► sam_buf (6 slots x 11 banks) ◄──────corrections──────┐
          │   │   staged rows │    ▲                                          │
          │   └─row status─┐  │    └─reads── sam_out ──► hout, sts            │
          ▼                │  ▼                                               │
       sam_dtd             │ sam_csyn ──column jobs──► sam_kes (2 solvers)    │
          │                │   ▲   ▲                       │                  │
          └──mask──► sam_seq ──┘   │ row updates           ▼                  │
                      │  ▲         │                   sam_chf ──────────────┤
                      ▼  │         │                       │                  │
                     sam_row ──────┴───────────────────────┘──────────────────┘
 APB ──► sam_csr (configuration, modes, block-status queue, counters, irq)
```

## Features on main

- Read path end to end: ingest at one beat per cycle with no back-pressure,
  two open blocks for track skew, late, duplicate and malformed rows, six
  block slots in SRAM macros, the column syndrome pass, two
  errors-and-erasures solvers (reformulated inversionless Berlekamp-Massey),
  Chien search at 16 rows per cycle with Forney values and the extension row,
  the row unit with the anchor check and two-bit filter, the sequencer with
  worklists, anchoring, post-processing (vote and stall steps), the cap,
  preemption and the slot deadline, and the drain with a 16-beat status
  descriptor per block.
- Dead-track detection with hysteresis, and erasure decoding of dead tracks
  and missing rows.
- Per-byte reliability erasures: the read detector flags unreliable bytes in
  TUSER, ingest keeps each row's flags in a row flag table per slot, the
  syndrome pass builds a flag map per column, and each solver decodes a
  column with its flagged rows as extra erasures while E and the flags
  together stay within FLAG_LIMIT (default 30, at most 31). The descriptor
  and two counters report the flagged bytes and the columns whose flags were
  dropped.
- Write path: the encoder (C1 parity on the fly, C2 parity from 175 column
  states in banked macros, host framing checks), the track distributor on
  the write channel, the read-while-write verify checker, the 64-row rewrite
  queue with retry limits, verify windows and timeouts, full-rewrite flags
  and a write descriptor per block. Read and write modes change only when
  both paths are idle.
- Rewritten rows on read: exact late rows of a closed block are staged
  outside its slot, and a block that ends failed is held and decoded again
  from its corrected content with the rewritten rows in place.
- Combining two reads of one block: a read that ends with FAILED or REREAD
  keeps its block in its slot after its descriptor (at most one,
  RETAIN.ENABLE).
  Firmware arms the copy with CTRL.RETAIN_ARM before it repositions, and when
  the re-read also ends failed, the syndrome unit builds one block from the
  better copy of each row by rank (rows, byte flags and staged rewritten rows)
  and the block is decoded again in its place in block order. Once its
  descriptor has been sent, the retained slot counts as free for every other
  rule, and it is released by the causes listed in the interface
  specification (Combining two reads). The descriptor
  flags RETAINED and COMBINED and gives the rows taken, and four counters and
  RETAIN_STATUS report retention to firmware.
- Two blocks decoded concurrently, in two decode contexts that share the
  solvers, Chien-Forney, the row unit and the update paths. Every job, result
  and correction carries its context, and every buffer correction its slot,
  and the buffer counts pending corrections per slot, so a decode ends
  without waiting for the buffer. The syndrome store has three banks, so the
  pass of the next block runs while two blocks decode, and a re-pass or
  combine pass yields the pass unit to a first pass at its next slice
  boundary. Blocks enter decode in block order, and a block in the first two
  half-iterations of its first decode wins the shared engines. DEADLINE
  counts from the end of each block's syndrome pass (default 29,000 cycles).
  DECODE.CONTEXTS selects one or two contexts (default 2), and STATUS.CTX_BUSY
  and CNT_OVERLAP show their use.
- C2 syndromes accumulated at ingest. Two accumulators sum S_0 to S_31 of
  every column as accepted rows arrive, each behind a stage of eight rows
  that holds a row until ingest accepts it. At the close the sums are handed
  to a syndrome bank in about 176 cycles, and a sparse pass zero-fills the
  missing rows and builds the flag maps from the row flag words that hold a
  flag, so a block's decode starts a few hundred cycles after its close and a
  clean block is read from the buffer once, by the drain. A block falls back
  to the full syndrome pass when ACCUM.ENABLE was 0 at its open, no
  accumulator can be taken, a row arrives twice or its stage fills. The
  descriptor flags ACCUMULATED, and five counters report accumulated blocks
  and fallbacks by cause.
- APB4 registers with a 16-entry block-status queue, counters and an
  interrupt. The register header is `include/sam_regs.h`.

## Release 1.0

This is release 1.0. Every feature of the requirements is built and tested at
the top level against the C reference model, in read mode, in write mode and
across mode changes, and no test shows data corruption or a hang. Two targets
were missed at the release: synthesis of the whole design left negative setup
slack before buffering, which the last run closes (below), and the drain
delivers 2,422 beats in 2,464 cycles rather than one beat in every cycle,
which is listed with its figures in the known issues. Wrong bytes reported clean at eps = 32 are a limit of the code,
stated in the algorithm specification, not of the design.

Since the release, main adds the first four items of the requirements' later
work, per-byte reliability erasures, combining two reads of one block, two
blocks decoded concurrently and C2 syndromes accumulated at ingest, with their
tests, and registers the APB read data. Some stream figures of the table below
were measured before accumulation, as it says.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file. `rtl/sam_rtl.f` lists the synthesizable design, `rtl/sam_ram_models.f` the macro simulation models, `rtl/sam_checkers.f` the bound unit checkers |
| `dv/` | C reference model (`dv/model`), top-level testbench (`dv/tb`, `dv/tests`), checkers, unit testbenches (`dv/unit`), mutants |
| `doc/` | Specification (`interface.rst`, `algorithm.rst`), design, design review, verification plan, known issues |
| `include/` | Register header for software |
| `syn/` | Constraints and layout configuration |
| `tools/` | Everything specific to the synthesis, layout, simulation and equivalence tools, see `tools/README.rst` |

## Running the tests

You need Verilator 5, slang, Python 3 with `galois` and `reedsolo`, and the
tools listed in `tools/README.rst`. `.ci/run` installs the packages and runs
the same targets.

```
make test        # model cross-check, unit tests and short top-level tests
make lint        # Verilator -Wall and slang on the design
make elab        # synthesis lint: no latch, loop, undriven or multiply driven net
make test-top-long   # 64-block streams and target measurements
make coverage    # line, branch and functional coverage of the top-level tests
make formal      # proofs of the sequencer, buffer, syndrome store, queues and ports
make mutants     # deliberate one-line test bugs, each run against its test
make test-sim-assert   # top-level tests in the sign-off simulator with every checker, from X and from a random start
make synth       # whole-design synthesis and timing, outside CI
make pnr         # layout and equivalence of the twelve units, gl-test and gl-xreset, outside CI
make gl-test     # clean-channel test on the synthesized netlist, outside CI
make gl-xreset   # synthesized netlist from unknown registers through reset
make gl-test-write   # write mode with rewrites on the synthesized netlist
make gl-test-mode    # read, write and read again on the synthesized netlist
make gl-test-combine # a failed block retained, armed, read again and combined on the synthesized netlist
make gl-test-contexts # two blocks decoding at once, one in each context, on the synthesized netlist
```

## Measured results

Each figure names the make target that measured it. The requirements'
targets are given beside them.

| Figure | Measured | Target | Target run |
| --- | --- | --- | --- |
| Buffer reads per block, clean channel | 2,464 words, all by the drain, with the column syndromes accumulated at ingest and no zero fill (5,280 with ACCUM.ENABLE 0, of them 2,816 by the syndrome pass), 0 solver and Chien cycles | two full-block reads (5,632 words), 0 solver cycles | `make test-top-clean` |
| Solver and Chien activity, one flipped bit per 20 rows, 64 blocks | 3.78% of block time (430 solver and 228 Chien cycles per block) | at most 5% | `make test-top-activity` |
| Block close to end of the second half-iteration, four dead tracks and one flipped bit per eight live rows | 6,072 cycles highest, 5,927 mean, every block accumulated, first column job 329 cycles after the close at most (8,593 highest and 8,450 mean with ACCUM.ENABLE 0, first column job 2,850 cycles after the close) | 10,000 | `make test-top-throughput`, `make test-top-throughput0` |
| Stream of 64 blocks at line rate, same channel | No drop or early end. The decoder, the slowest stage, takes 9,702 cycles per block at most (9,232 mean). The 48 failed blocks were held for rewritten rows that never came, without a drop | one block per 17,440 cycles | `make test-top-throughput` |
| Line rate with four dead tracks and one flipped bit in each of 28 live rows, 64 blocks | 64 of 64 blocks end clean with the data written. The time from block close to end of the second half-iteration is 8,589 cycles at most (8,578 mean), and the decoder takes 9,528 cycles per block at most (9,458 mean) | every block clean, one block per 17,440 cycles, 10,000 | `make test-top-linerate` |
| Encoder, write channel never stalled | 3,072 cycles per block (12 per row, one bubble), 650 host wait cycles per block | 16 bytes per cycle | `make test-top-wcycles`, `make test-unit-enc` |
| Host rate with the write channel at the tape rate and about 8 rewrites per block | 970.2 MB/s with 7.83 rewrites per block | 1,000 x 256 / (256 + 7.83) = 970.3 MB/s | `make test-top-wrate` |
| Dead-track detection of a track replaced by random bytes | 32 rows, 37 for a track dying mid-block under full slots, and 63 rows worst over 96 offsets | 64 rows | `make test-top-trackdie`, `make test-unit-dtd` |
| Live tracks at one flipped bit per row | no track declared dead in 64 blocks, nor in 65,536 rows per track | never | `make test-top-livetrack`, `make test-unit-dtd` |
| Solver cycles per column | 33, and 36 for a column whose flags add rows to E | at most 40 | `make test-unit-coldec` |
| Byte flags, 64 blocks with 17 to 30 wrong bytes in every column, most flagged | 64 of 64 blocks clean with the data written at the default FLAG_LIMIT, and 0 of 64 clean at FLAG_LIMIT 0, as the model says | every block clean | `make test-top-flagbenefit`, `make test-top-flagbenefit0` |
| Line rate with byte flags, three dead tracks, flagged bursts and one flipped bit per eight live rows, 64 blocks | No drop or early end. The time from block close to end of the second half-iteration is 7,406 cycles at most (7,271 mean), with 35.5 solver cycles per column job. 61 of 64 blocks end clean, the first three failing before the dead tracks are detected, as the model says | one block per 17,440 cycles, 10,000 | `make test-top-flagthroughput` |
| Long-decode blocks beside four-dead-track blocks, 64 blocks at line rate with every fourth a long-decode block of 150 links, two decode contexts | No drop or early end, and every block matches the model. The first decode of every block reaches h = 2 at most 8,595 cycles after its last row (7,846 mean), no block waits for a context, and CNT_OVERLAP counts 16. A long-decode block takes 29,378 to 29,738 cycles beside the other context | every block at h = 2 within 10,000 cycles of its last row, no drop or early end | `make test-top-concurrent` |
| The same stream with one decode context (DECODE.CONTEXTS = 1) | No drop or early end. The 16 blocks right behind a long-decode block reach h = 2 12,029 to 12,088 cycles after their last rows (8,718 mean over all 64), and a block waits up to 3,215 cycles for the context. A long-decode block takes 23,437 to 23,475 cycles | no target, run for comparison | `make test-top-concurrent1` |
| Sync loss at line rate: track 28 never arrives and tracks 2, 13 and 17 are dead, so each block closes on the first row of the block two numbers later, 64 blocks | Missed. The first decode of every block reaches h = 2 22,752 cycles mean and 22,941 highest after the block's last row, all 64 past 10,000, because the close comes about one block period after the last row (25,282 and 25,473 with ACCUM.ENABLE 0). From the close it takes 6,065 mean and 11,546 highest (8,597 and 14,082). Every block accumulated and clean at h = 2, no drop or early end, no timing fallback. The last block, closed by FLUSH with the one before it, requests its first column job 565 cycles after its close, past the 488 its rule allows. The known issues list both | first column job within 400 cycles plus 11 per missing row, h = 2 within 10,000 cycles of each block's last row | `make test-top-syncloss`, `make test-top-syncloss0` (8 blocks: `make test-top-syncloss8`, 21,510 mean and 22,939 highest) |
| Combining two reads, 32 blocks each read twice with five dead tracks in each read (two dead in both) and one flipped bit per eight live rows | Every read fails alone, and 32 of 32 combined blocks end clean with the data written. With RETAIN.ENABLE = 0, 64 of 64 reads fail | every combined block clean | `make test-top-combine`, `make test-top-combine0` |
| Combine pass | 2,944 cycles, the same as a re-pass of the slot | re-pass plus 64 cycles (3,008) | `make test-unit-csyn` |
| Row flag bits read by one syndrome pass | 109,824 (one 39-bit word per buffer word), 720,896 before the store was rebuilt | no target set | `make test-unit-csyn` |
| Chien cycles per column | 16 | 16 | `make test-unit-coldec` |
| Syndrome pass | 2,834 cycles | 2,816 plus a tail | `make test-unit-csyn` |
| Hand-over of accumulated syndromes, with the sparse pass | 179 cycles with no missing row and no flag, 277 with 10 missing rows, 703 with flags in every slice | 200, plus 11 per missing row, 1 per flag word read and 16 per slice with flags | `make test-unit-csyn` |
| Drain of one block | 2,464 cycles for 2,422 beats | one beat per cycle | `make test-unit-out` |
| Line and branch coverage of the RTL | 99.2% of lines (4,942 of 4,984), 98.7% of branches (1,765 of 1,788), and 191 of the 196 cover points of the test plan hit. The other 5, of the two decode contexts, are reachable but waived, as the known issues list | 90%, every cover point | `make coverage` |

The rows of `make test-top-activity`, `linerate`, `flagthroughput`,
`flagbenefit`, `concurrent`, `concurrent1`, `combine`, `trackdie`,
`livetrack`, `wcycles` and `wrate` were measured before accumulation and have not been run again on the current RTL, where
accumulation is on by default.
The `clean` and `throughput` rows were measured on the RTL with accumulation
before its sparse pass was pipelined, and the `syncloss` rows and the unit
figures on the current RTL.

Synthesis of the whole design at the ASAP7 slow corner (`make synth`, 2,222
ps) of the current RTL gave 1,071,558 cells and 360,923.2 um2 with the RAM
macros, and a worst setup slack before buffering of +7.7 ps with no failing
endpoint. The synthesis tool's estimate of the layout meets the clock with 15
ps to spare.
`build/synth/failing.txt` groups any failing endpoints by unit and by start
and end register.

No layout of the whole design has been run. The layout runs unit by unit from
one config and SDC (`make pnr`, outside CI), because the whole design is far
past 40,000 cells. Every signal between two units has one arrival time in the
constraints, which the driving unit must meet 100 ps early and the receiving
unit takes as its input delay, so the two layouts of a path together fit the
clock. Once a unit's clock tree is built, each port is timed from the clock of
a register at its other end (design description, Timing constraints). A port
keeps one reference clock, so where the clocks behind it spread, its setup and
hold checks are stricter by up to that spread. Where the reference is the
register at the port's other end, the timer credits the common clock path and
the check is lenient by that clock's difference of late and early arrival, 6
to 9 ps where it was measured (known issues, Port clocks from the clock
trees). On the
current RTL every unit routes with no DRC error and no unrouted net, and every
routed netlist is proved equal to its RTL whatever value an unknown of the RTL
holds. Eleven of the twelve units meet setup and hold at the slow and fast
corners. The syndrome store misses setup by 13.5 ps at the slow corner, so
`make pnr` fails (known issues, Missed targets). The layouts of the buffer
and of ingest bound the skew of their clock trees (tools document, Clock tree
and hold settings). The known issues give each unit's figures and what a layout
unit by unit leaves unchecked.

On the netlist of the current RTL, `make gl-test` and `make gl-xreset` pass
with no unknown control output and no difference from the RTL copy. On the
same RTL's netlist before the port clock change, which has the same cell
count, area and slacks, `make gl-test-write`, `make gl-test-mode`,
`make gl-test-combine` and `make gl-test-contexts` pass with no unknown control output and no difference
from the RTL copy. See `tools/README.rst` for the tools behind each target.

On the four-dead-track channel of the throughput target, most blocks end
failed and some end clean with wrong bytes, because live rows with two flipped
bits are beyond the code at eps = 32. The RTL matches the reference model
block for block there (`make test-top-throughput`). The known issues list this
and every other known issue.

With two decode contexts, a block that needs a long decode no longer holds
back the blocks behind it. In `make test-top-concurrent` every block reaches
h = 2 within the 10,000-cycle target while a long-decode block runs in the
other context, and no block waits for a context. The same stream with
DECODE.CONTEXTS = 1 (`make test-top-concurrent1`) puts each block that follows
a long-decode block about 2,000 cycles past the target. The long-decode block
pays for this with about 6,000 more cycles of decode, because the solvers,
Chien and the row unit serve both contexts. In `make test-top-deadchain` three
long-decode blocks of 172 links at eps = 16 end by DEADLINE 29,036 to 29,091
cycles after their syndrome passes, and the eight four-dead-track blocks
behind them reach h = 2 at most 8,595 cycles after their last rows. The other
streams of the table keep one context busy at a time. Their activity and
buffer reads are those of the one-context design, and their times to h = 2
and decoder cycles are at most 17 cycles longer (known issues, Decode time
with two decode contexts).
