Decoding algorithm
==================

This section is normative for the RTL and the reference model alike. The
decoder follows the anchored iterative decoder of "Anchored Iterative Decoding
of Reed-Solomon Product Codes for High-Rate Magnetic Tape Storage" (section
III.B), with the post-processing of its section III.C, adapted to hardware as
described here.

State
-----

The state of a block is its bytes, the row syndromes (S1, S2 per row), the
column syndromes (S_0 to S_31 per column), an anchor bit per column, a row
list, a column list, the half-iteration count h and the type of the next pass.
E is the set of erased rows and eps the number of rows in it (see the
interface specification). At decode start the anchor bits are clear, both
lists are empty, h is 0 and the next pass is a column pass.

Passes
------

1. The first pass is a column pass, and row and column passes alternate, except
   that a pass after post-processing is always a column pass. The first column
   pass visits every column and the first row pass visits every row. Later
   passes visit only the entries put on their list since the previous pass of
   that kind, and take them off the list. Every row and column pass increments
   h, also one whose list is empty.
2. Column pass. A visited column with all syndromes zero is anchored and
   skipped. Any other visited column c is decoded with its erasures E_c (see
   Byte flags) by bounded-distance errors-and-erasures decoding. On success every correction
   is applied to the bytes, the row syndromes of each corrected row are
   updated, those rows go on the row list, the column's syndromes become zero,
   and the column is anchored. On failure nothing changes.
3. Row pass. A visited row with zero syndromes is skipped. Otherwise the
   single-error solve locates column c = 174 - log(S2/S1) with value
   e = S1^2/S2. It locates nothing when S1 or S2 is zero or the log exceeds
   174. The correction is applied only when column c is not anchored and e has
   at most two bits set (the binary-image filter). Applying it zeroes the row
   syndromes, updates the syndromes of column c and puts c on the column list.
4. At the end of every pass the decision is taken in this order. A pending
   early end (preemption or deadline) ends the block. Otherwise, h at or above
   the cap ends the block with the CAP flag. Otherwise, when h is at least 2
   and the pass changed no byte, the loop has converged and post-processing
   runs. Otherwise the next pass starts.

Within a pass, columns (or rows) are independent, so results do not depend on
the order in which they are visited or on which solver takes a column. A pass
reads only syndromes that every update of the previous pass has reached.

Post-processing
---------------

5. Vote step. Every failing row (nonzero syndromes) whose single-error solve
   locates a column gives that column one vote. Every column with at least
   VOTE votes (33 by default) is judged miscorrected: its anchor is released,
   and every failing row that locates it has its correction applied without the
   filter.
6. Stall step, only when the vote step judged no column. When exactly one or
   two columns have nonzero syndromes, every failing row is solved in erasure
   mode at those columns, without the filter, and the nonzero corrections are
   applied. With two columns at locators X1 and X2, e1 = (S2 + S1 X2) /
   (X1 (X1 + X2)) and e2 = (S2 + S1 X1) / (X2 (X1 + X2)). With one column at
   locator X1, e1 = S1 / X1, and a row whose S2 differs from e1 X1^2 is left
   alone.
7. When post-processing changed a byte, the post-processing round count
   increments and a column pass over the changed columns follows. Otherwise
   the block ends. Post-processing steps are not half-iterations, and they run
   only when h is below the cap, so the cap bounds the loop.

Corrections applied by post-processing update syndromes and lists exactly as
row-pass corrections do.

Erased rows
-----------

8. When eps is 32, the column code has no check left. A column fill that
   absorbed a live error cannot be told from a correct one, and it would
   spread that error into every erased row. For such a block anchoring is
   disabled, and rows in E are not row-decoded, not counted in votes and not
   solved in the stall step. Their bytes are set by column fills alone. When
   eps is below 32, rows in E are decoded like any other row. When eps is
   above 32 the block is not decoded.

Byte flags
----------

F_c is the set of rows whose kept copy flags the byte of column c (see the
interface specification). The erasures of column c are

* E_c = E together with F_c, when byte flags are enabled for the block and
  E together with F_c holds at most FLAG_LIMIT rows;
* E_c = E otherwise,

and eps_c is the number of rows in E_c. Byte flags are enabled when FLAG_LIMIT
is not 0 and track erasures are not disabled. Because FLAG_LIMIT is at most
31, a column with flags keeps at least one check, and eps_c reaches 32 only
when E alone holds 32 rows. The rules that key on eps (the four-track rule,
the eps above 32 rule and the descriptor's eps) use eps, the number of rows in
E, never eps_c.
A column is dropped in a pass when it is decoded with E_c = E while F_c holds
a row outside E. The row pass, the vote step and the stall step do not use
the flags.

Combining two reads
-------------------

A combined block takes each row from one of the two reads of the block (see
the interface specification). Read 1 is the retained copy and read 2 the
re-read. Each copy of row r gets a rank from its own read, the first of these
that applies:

* 0 when it is missing or malformed;
* 1 when its track is in that read's erasure mask, whether or not track
  erasures were disabled for that read;
* 4 when it was exact at arrival and its row syndromes were zero at the end
  of that read's last decode;
* 3 when its row syndromes were zero at the end of a decode with h > 0;
* 2 otherwise.

For a read that was not decoded (h = 0), the end of its decode is its
arrival. A staged rewritten row of read 2 that replaces its stored row (see
Rewritten rows in the interface specification) ranks 4, whatever its track.
The combined row is the copy of higher rank, and read 2's copy on a tie.
Apart from such a staged row, only a copy that arrived well-formed off its
read's mask ranks above 1, so a zero-filled missing row or
a row of a dead track is never taken as checked.

The combined block's erasure mask is the set of tracks that are in the mask
of read 1 and also in the mask of read 2
(track erasures disabled when it holds more than four). Its missing rows are
the rows whose chosen copy ranks 0 or 1 and are zero, and every other row
holds its chosen copy's bytes. A row's exact-at-arrival bit and its byte flags
are those of its chosen copy, and a staged row counts as exact. A missing row
is not exact and has no flags, whichever copy ranked higher. A row is taken
from the retained copy when read 1's copy ranks higher than read 2's and at
least 2, so a missing row is never counted as taken. E, the flag
rule and the decode then follow as for any block, from a clear state.

Column decoding
---------------

The extension row has locator 0, so an error there adds to S_0 only and gives
no Chien root. Berlekamp-Massey over S_0 to S_31, with the erasures entered
first (the erasure locator over rows of E_c other than 255, and register length
eps_c), ends with length L and locator Lambda. L - deg Lambda = 1 means the
extension row is in error or erased, and its value is the S_0 residual, S_0
plus the sum of the other error values. A column fails when
2(L - eps_c) + eps_c > 32, when L - deg Lambda > 1, when the number of distinct
roots over rows 0 to 254 differs from deg Lambda, or when L = deg Lambda and
the S_0 residual is nonzero. The Forney value at a root X is
X Omega(X^-1) / Lambda'(X^-1), with Omega = S Lambda mod x^32 and
S(x) = S_0 + S_1 x + ... + S_31 x^31. A correction of value zero changes
nothing, is not counted and puts no row on the row list.

End of a block
--------------

A block ends clean when all row and column syndromes are zero. Its status
reports h, the post-processing rounds, the CAP and early-end flags, the erasure
mask and the per-codeword flags: row failing (nonzero row syndromes at the
end), column failing (nonzero column syndromes at the end), column anchored
(anchor bit at the end) and row exact at arrival (well-formed with zero
syndromes as received, whatever its sync-loss flag). The reference model must reproduce block content, h
and these flags exactly.

A clean block as received runs a full column pass that anchors every column,
then a full row pass that changes nothing, and ends clean with h = 2 and no
solver cycle.

Limits of the code
------------------

Some patterns are beyond the code. At eps = 32 a live row with two errors
cannot be located, because every erased row then carries a multiple of its
syndromes. Such a block ends failed, or, when the filter passes a row
miscorrection, clean with wrong bytes. With four dead tracks and one flipped
bit per eight live rows, the reference model ends about 72% of blocks failed
and about 6% clean with wrong bytes, because a live row with two flipped bits
is common on that channel. The smallest stall that the stall step clears is
two columns by 17 rows at eps = 0 and two columns by 5 rows at eps = 24,
where one of the two columns can also miscorrect in the first column pass and
the block then fails. A two-by-two pattern is corrected by the first column
pass when eps is 24 or less. At eps = 32 it ends failed, or clean with wrong
bytes when a row miscorrection passes the filter.
