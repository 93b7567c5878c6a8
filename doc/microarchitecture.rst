Microarchitecture
=================

Tupiza-IMD is a CTU pipeline of seven units on one clock. Each stage works on
its own CTU and hands it on with a descriptor, so up to six CTUs are in flight:
two in fetch and one in each later stage. We design to a CTU period of 2,900
cycles, which covers 3840x2160 and 4096x2160 at 60 pictures per second and
384 MHz.

.. code-block:: text

           APB                 AXI4 read
            |                      |
        +-------+  picture   +-----------+  desc   +---------+
        |  ctl  |----------->|   fetch   |-------->|   pre   |
        +-------+            | src ring  |         +---------+
          ^  | cfg ring      +-----------+              | desc + pre result
          |  v (by tag)        ^  ^   ^  slot free      v
          |                    |  |   +----------+ +---------+
          |                    |  +--------------->|   rmd   | cand store
          |                    |        source     +---------+
          |                    |                        | desc + half
          |              +-----------+  jobs   +---------------+
          |              |    rdo    |<------->|     tree      |
          |              |  2 lanes  | results | final store   |
          |              +-----------+ 4x4 wr  | decision list |
          |                                    +---------------+
          |  picture done  +---------+  desc + half    |
          +----------------|   out   |<----------------+
                           +---------+
                            |       |
                         syntax   reconstruction

Stage handshakes
----------------

Every handshake is ``valid`` and ``ready``. A transfer happens in a cycle where
both are high, and ``valid`` with its payload holds until then. A stage takes
a CTU only when it can finish it without waiting on its output, so
back-pressure from either stream moves up one stage at a time and nothing is
lost. Stages never stop at a picture boundary. Every unit reads the
configuration fields it needs from the ring entry named by the CTU's tag, and
latches them when it starts the CTU.

====================  ===============  ==========================================
Interface             From, to         Payload
====================  ===============  ==========================================
``tpz_pic_if``        ctl, fetch       tag of the oldest queued picture, taken when
                                       fetch starts its first CTU (commit)
``tpz_desc_if``       fetch, pre       CTU descriptor with its source slot
``tpz_ctu_if``        pre, rmd         descriptor and preprocessing result
``tpz_ctu_if``        rmd, tree        descriptor, preprocessing result and the
                                       candidate store half written
``tpz_desc_if``       tree, rdo        CTU start, so rdo can fill its original
                                       cache from the slot
``tpz_job_if``        tree, rdo        lane job, one interface per lane
``tpz_result_if``     rdo, tree        lane result, one per lane
``tpz_commit_if``     tree, rdo        scratch-to-final-store copy, one per lane
``tpz_done_ctu_if``   tree, out        descriptor, final store half, decision list
                                       length, CTU distortion and rate, nominal
                                       count and guard flags
``tpz_done_if``       out, ctl         tag of a picture whose last CTU has left
                                       both streams (release)
====================  ===============  ==========================================

The CTU descriptor (``ctu_desc_t``) carries the tag, the CTU column and row,
``QpY``, first and last flags of the picture and the source slot index.

Source ring
-----------

tpz_fetch owns five source slots. A slot holds one padded CTU in 192 words of
32 samples: luma row ``y`` in words ``2y`` and ``2y + 1`` (samples 0 to 31 and
32 to 63), Cb row ``y`` in word ``128 + y`` and Cr row ``y`` in word
``160 + y``, sample ``k`` of a word in bits ``10k + 9 .. 10k``. Beside each
slot a downsampled companion holds 96 words of 16 samples: luma row ``y`` in
words ``2y`` and ``2y + 1``, Cb row ``y`` in word ``64 + y`` and Cr row ``y``
in word ``80 + y``.

A slot is handed to pre with the descriptor once the CTU and its companion are
complete. pre reads the companion, rmd and rdo read the slot, each through its
own read port that names the slot, with data one cycle after the request. The
three readers always name different slots. rdo returns the slot on
``tpz_slot_if`` after its last read of the CTU, and fetch reuses it.

Candidate store
---------------

tpz_rmd writes its candidate lists into one half of a double-buffered store
and hands the half to tpz_tree with the CTU. PU ``k`` in z-scan order at depth
``d`` has index ``{0, 1, 5, 21, 85}[d] + k``. tpz_tree reads entries with data
one cycle later and releases the half with one pulse when it has finished the
CTU's reads. rmd writes the next CTU into the other half meanwhile. A read of
PU index 0 to 20 also returns the rough split choice of that CU on ``narrow``
with the data, and every other read returns ``NarrowNone``. The store also
shows the CUs narrowed to their split in the half being read, one bit per PU
index 0 to 20 on ``narrowed_split``, decoded from its choice flops without a
read. tpz_tree needs them for its reserves.

Rough search
------------

tpz_rmd scores depth by depth, and in z-scan order within a depth, so a PU's
parent and its earlier neighbours are always scored before it. A walk lists
the blocks of the searched PUs from the picture size and the depth limits
alone, a 64x64 PU as its four 32x32 quadrants and the four 4x4 PUs of an 8x8
CU as one block, so it runs ahead of the scoring. The gather reads a block's
above row (from our own above line in the top CTU row), its original rows and
its left column, and packs the rows into one third of the original buffer.
It then loads the raw references into tpz_rmd_prep, which substitutes them
and prepares the smoothed copy and the DC value while the block before it is
scored, and the gather goes on with the next block.

References are kept centred on the corner in 129 entries, the left column
below it and the above row above it, whatever the block size. The scan order
of substitution is then the entry order, and the entries past a block are
never available, so neither the assembly nor the substitution depends on the
size. Availability comes in units of four samples (16 left, the corner and 16
above), so substitution scans the 33 units instead of the samples. The left
column of a block at the left CTU edge is the saved right column of the left
CTU shifted by the block's row, and its above row is the read window shifted
by the block's column, both by a multiple of four.

The predictor makes 32 samples a cycle for any of the 35 modes: one row of a
32x32 block, two rows of a 16x16, four rows of an 8x8, or a 4x4 block twice
with two different modes. For an angular mode the references are first
projected into one straight line of 97 entries, the above row for a vertical
mode and the left column for a horizontal one, with the other side projected
onto its negative end. Each sample then blends two neighbouring line entries.
The 32 lanes form four slots of eight, and in every mode and block size the
eight samples of a slot reach at most eight consecutive line entries (a slot
of a 4x4 block holds two of its rows). Each slot therefore cuts a window of
nine entries from the line with one shifter, starting at the lowest position
of its lanes, and each lane takes its pair from the window at an offset of
zero to seven. For example, lanes 24 to 31 of row 0 of a 32x32 block in mode 5
read line entries 14, 14, 15, 15, 16, 16, 17 and 18, each with the entry after
it, so that slot's window holds entries 14 to 22. This replaces a 97-way
multiplexer per lane and sample. Each entry of the negative end picks among
the references that the 15 modes with negative angles project onto it, with
the reference index written as a constant per mode. An index computed from
the mode made synthesis build a 129-way multiplexer per entry, which was most
of the predictor and stopped ABC's area script at 9 GB.

Four neighbouring lanes always share a row, and lane ``l`` of group ``g`` sits
in column ``4b + l``, where ``b`` depends only on ``g`` and the block size. The
products ``(x + 1) * angle`` and ``(y + 1) * angle`` that give the line
positions are therefore formed once per group, and each lane of a horizontal
mode adds ``l * angle``. The blend is computed as
``32 * near + frac * (far - near)`` and planar as
``N * (left + top) + (x + 1) * (right - left) + (y + 1) * (below - top)``.
The group forms ``4b * (right - left)`` once and each lane adds one to four
times the step, so a lane keeps two multipliers, the blend and the below term.

The SATD folds each beat into Hadamard accumulators as it arrives, so one
candidate takes 32, 8 and 2 cycles on 32x32, 16x16 and 8x8 blocks and half a
cycle on a 4x4. The rows of a beat that fall into the same 8x8 block, two of a
16x16 and four of an 8x8, are first combined by butterflies, so every
accumulator adds one term per beat. The 8-point row transform of eight lanes
is the sum and difference of the 4-point transforms of its two halves, and
those are also the row transforms of a 4x4 block, so both sizes share them.
Every stage is as wide as its largest value, since a residual lies within
1,023: 13 bits after the 4-point rows, 14 after the 8-point rows, 15 for the
4x4 coefficients and 17 in the accumulators.

Before the rough split choice, ``make synth-unit SYN_UNIT=tpz_rmd`` gave
383,992 cells, 51,056 um2 and +293 ps at 2,600 ps, against 410,977 cells and
+353 ps before this rework of the predictor and the SATD. The predictor takes 114,339 cells (12,944 um2),
down from about 133,000, and the SATD 111,019 (13,979 um2), down from about
119,000. The worst path still runs from the SATD's 4x4 result into the
sorter's costs. Mapped flat by ABC's area script under a 6 GB cap, as
``make synth`` maps a block, the predictor came to 141,511 cells and 15,011 um2 at +694 ps, with a
peak of 3.2 GB (``make synth-unit SYN_UNIT=tpz_rmd_pred`` with
``SYNTH_HIERARCHICAL=0 ABC_AREA=1``). That run was made before the position
products were shared per group. tpz_rmd_rank keeps only the three lowest
costs of a PU, which is all the candidate store and the children's lists need.

4x4 PUs
~~~~~~~

Reading each 4x4 PU on its own costs about nine cycles for the above row, four
rows, the below-left rows and the turnaround, against five cycles of
prediction. We therefore read the four PUs of an 8x8 CU together, as an 8x8
block whose left column stops after 12 rows, the below-left of the third PU.
The rows go into two words of the original buffer, the first and second PU in
the lower and upper 16 lanes of the first word and the third and fourth PU in
the second, and the predictor picks the word and half from the PU's index.
Column 3 and row 3 of the block are kept on the side, because they hold the
left, above and corner references of the second, third and fourth PU. When the
last row is in, the 17 references of all four PUs are cut out at once, so the
next group is read while the four contexts go through substitution one after
the other. A 4x4 context takes its DC value in the filter cycle and skips the
DC stage, so the next one is ready four cycles after the previous one is
taken.

Lists that wait for a neighbour
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A PU's list depends on its parent and on its left, above, above-left,
above-right and below-left neighbours, and in the 4x4 chain the PU just before
is nearly always one of them. We start the next PU while the one before it is
still being sorted, so at most one neighbour, the pending PU, can be missing
when the list is built. Its best mode is counted as one new proposal of
unknown value at its place in the list. Every mode that is then still within
``RMD_CAP`` is in the final list whatever that best mode turns out to be, and
only one mode is missing. That mode, the tail, is the pending PU's best mode,
or the next proposal after the cap (the fallback) when the list already holds
it.

For example, with a cap of 10 and a parent whose modes give seven distinct
proposals, a pending left neighbour and no other neighbour, the list is built
from the seven parent proposals, the first two seeds not already present and
the tail. The third such seed is the fallback.

The known modes are issued first, in ascending order, and the tail last. A 4x4
beat carries two modes, so a waiting 4x4 list with an odd number of known
modes keeps its last one back to share the tail's beat. The tail is chosen
from the sorter output in the cycle the pending PU is written. With lists of
ten the pending PU is nearly always written before the known modes run out, so
the tail rarely waits. A list with no missing mode is marked early and is
issued whole.

Sorting and overlap
~~~~~~~~~~~~~~~~~~~

SATD totals wait in a queue until their PU's MPMs are known, then get the mode
rate added and go into the sorted list, whose head is written to the candidate
store. The MPMs of a PU are looked up when it starts sorting, so they always
see the final rough modes of its neighbours. At most two PUs are in flight
from their list request to their store write, and a new one is taken while two
are in flight only in the cycle the older one is written. Its list is asked
for when it is taken, or ahead while the PU before it is issued if that PU is
the only one in flight. A PU whose parent is still in flight waits for it, and
a change between 4x4 and larger blocks waits until the older PUs have left,
because 4x4 totals leave the SATD three cycles earlier.

A 4x4 PU issues five beats and its list arrives two cycles after it is taken,
so 4x4 PUs follow one per six cycles. Starting one every five cycles would
need room for three PUs in flight, because a PU is written six cycles after
its last beat.

Rough split choice
~~~~~~~~~~~~~~~~~~

tpz_rmd_narrow keeps ``B`` of every searched PU of depths 0 to 3 in flops (85
entries of 29 bits), taken from the sorter's lowest cost as the PU is written
and doubled at depths 0 and 1. The choices are decided while the CTU is
ranked, so they add no cycle to it.

The CUs of ``DEPTH_MAX`` are the leaves of the choice, and when it is 4 the
8x8 CUs are. A leaf's ``T`` is its ``B``. For an 8x8 CU we add up its four
4x4 PUs as they are written, and in the cycle of the fourth we take the
smaller of that sum and the CU's ``B``. Leaves arrive in z-scan order, and in
the next cycle each one adds its ``T`` to a running sum of its parent's
children. The fourth child decides the parent in that same cycle. The
parent's ``B`` is read, the cheaper side and the difference are formed,
``SPLIT_MARGIN`` times the cheaper side is built from four shifted terms, and
the CU is narrowed to the cheaper side when 16 times the difference beats
that product. This is the rule of the specification rearranged so that only
the cheaper side is multiplied. A CU goes to its split only when its parent
PU was searched or the CU was decided by leaves, whose CUs explore no split.
Otherwise a cheaper split leaves it at ``NarrowNone``. The choice goes into
the CTU's half of the candidate store, and the cheaper side, the parent's
``T``, is registered and added into the sum of its own parent in the next
cycle in the same way. A CU that was not searched is not decided and keeps
``NarrowNone``. Its parent was not searched either, because it crosses the
picture edge or is shallower than ``DEPTH_MIN``.

For example, in a CTU of depths 0 to 4 the fourth 4x4 PU of the last 8x8 CU
is written in cycle ``W``. The last 16x16 CU is decided in ``W + 1``, the
last 32x32 CU in ``W + 2`` and the 64x64 CU in ``W + 3``. The scoring side
reports the end of the CTU three cycles after its last write at the
earliest, so every choice is in the store before the CTU is handed over.
``a_choice_before_handover`` and ``a_choice_complete`` in tpz_rmd_chk check
this on every CTU.

A leaf and a climbing ``T`` always add into sums of different depths, so
each has its own adder. Fourth leaves come at least four cycles apart and a
``T`` climbs for two cycles at most, so at most one CU is decided per cycle
and one comparison serves every depth (``a_narrow_one_node``). Edge CUs deeper
than ``DEPTH_MAX`` are ranked after the leaves and play no part. Each half of
the store holds 21 choices, reset to ``NarrowNone`` when the half is cleared
at the start of a CTU, and with ``ROUGH_SPLIT`` clear no choice is written.

With the choice, ``make synth-unit SYN_UNIT=tpz_rmd`` gives 403,319 cells,
53,681 um2 and +185 ps, against 408,096 cells, 54,383 um2 and +237 ps when a
pass after the ranking decided the choices. tpz_rmd_narrow alone takes
18,832 cells (2,453 um2) and 2,681 flops, most of them the costs. Behind the
flat ports of ``make synth-unit`` its worst path runs without a register from
the ``depth_max`` port through the decision to the choice outputs, which
carry the 520 ps port delay at both ends and fail by 438.5 ps there. In the
design that path starts at a configuration register and ends in the candidate
store. The ten worst paths of ``make synth`` all run from the state of
tpz_rmd_score into the predictor's position registers, which the choice does
not touch, and paths below those ten were not read.

Cycles per CTU
~~~~~~~~~~~~~~

``make test-rmd`` reports the cycles from taking a CTU to handing it over on
its pictures, with every list at its cap of 10. The depth tests run their
pictures again with ``ROUGH_SPLIT`` clear and fail when any CTU takes another
number of cycles or starts at another distance from the one before.

======================  ==================  ==============
Depths searched         Test                Cycles per CTU
======================  ==================  ==============
0 and 1                 ``depth_0_1_bd8``   2,628
1 and 2                 ``depth_1_2_*``     2,618
2 and 3                 ``depth_2_3_*``     2,623
3 and 4                 ``depth_3_4_bd10``  2,890
0 to 4                  ``depth_0_4_*``     6,763
======================  ==================  ==============

Every two-depth range predicts for 2,560 cycles. Depths 3 and 4 add about one
idle cycle for each of their 320 PUs, while the list of the PU just taken is
built, and the other ranges add less than 70 cycles. With lists of ten the
count is the same on every CTU of these tests, because neither the reads nor
the lists make a PU wait.

Lanes
-----

tpz_tree issues jobs to the two lanes of tpz_rdo. A job is one transform block
of one component with one mode and its ``4N + 1`` reference samples. The lane
smooths the references itself, predicts, transforms, quantizes, reconstructs
and writes the block's levels and samples into one of its two scratch buffers,
or into a slot of its loop store for a loop job. The result returns the job's
ID, ``D``, the rate of the block (coded block flag and levels), the coded block
flag and the bottom row and right column of the reconstruction. A commit
copies a square region of a scratch buffer, or one loop slot, into the final
store through the lane's ``tpz_fs_wr_if`` port, one word a cycle, and pulses
``done`` with the last word. Lane ``L`` writes bank ``L``.

Each lane has two paths. Loop jobs (``loop`` set, always 4x4) take the loop
path, and every other job takes the block path, 4x4 blocks included. The paths
share only the job port, the original cache read, the result port and the
commit port, so a loop job never waits for a block to pass through the lane.
The lane module takes a ``LaneIndex`` parameter, because a splice names its
source lane by number.

CTU start and original cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The original cache holds two whole CTUs, one in each half, and both lanes read
the same copy. The ``k``-th CTU start fills half ``k mod 2`` and every job of
that CTU names the half in its ``ctu`` bit. tpz_rdo takes a start once the
previous fill is done and neither lane has a job in flight on the half it will
overwrite (``region_busy``). The fill reads one source slot word per cycle and
its last write lands 193 cycles after the start is taken. Two cycles later
``half_ready`` rises for the half and the slot goes back to fetch. The lanes
keep taking jobs of the other half throughout, so the fill of the next CTU
hides behind the jobs of the current one.

A lane reads one beat per cycle and gets it on the next cycle, never stalled.
The cache keeps 4-sample quads in four banks, with quad ``(row, col4)`` of a
component in bank ``col4[1:0] ^ {row[0], row[1]}``. The four quads of any beat
land in four different banks:

================  =========================  ==============================
Block             Quads of one beat          Why the banks differ
================  =========================  ==============================
4x4               rows ``r`` to ``r+3``,     ``row[1:0]`` takes all four
                  one ``col4``               values
8x8               rows ``r``, ``r+1``,       ``row[0]`` flips bit 1 and
                  ``col4`` ``c``, ``c+1``    ``col4[0]`` flips bit 0
16x16, 32x32      one row, ``col4`` ``c``    ``col4[1:0]`` takes all four
                  to ``c+3``                 values
================  =========================  ==============================

Every bank is split into side 0 and side 1 by ``col4[2]``, plus a third RAM
that holds the XOR of the two sides. All three use the quad's source slot
word as the address (``2 * row + col4[3]`` for luma, ``128 + row`` for Cb and
``160 + row`` for Cr), plus 192 for cache half 1. A slot word carries quads
``q`` and ``q + 4`` of the same bank and address, so the fill writes both
sides and their XOR together and never reads the cache.

Because each lane wants exactly one quad from each bank, a bank only has to
settle a pair of requests. Lane 0 always reads directly. Lane 1 reads directly
unless it wants another word of the same side, and then it reads the other
side and the XOR RAM at its own address and XORs the two words back:

========================================  ==========================  ==================
Requests in one bank                      Side 0, side 1 and XOR      Lane 1 data
                                          RAM reads
========================================  ==========================  ==================
only one lane reads                       one side                    direct
lanes on different sides                  both sides                  direct
same side, same address                   one side, shared            direct
same side, different addresses            both sides and XOR          other side ^ XOR
========================================  ==========================  ==================

No RAM is ever asked for two words, so two reads never collide. For example,
lane 0 reading row 5 of a luma 16x16 block at ``col4`` 4 to 7 while lane 1
reads the 4x4 block at rows 8 to 11, ``col4`` 5 puts both lanes on side 1 of
all four banks. Lane 1 then gets each of its quads from side 0 and the XOR RAM.
The same holds when the two lanes read different cache halves, which happens
while one lane finishes a CTU and the other starts the next.

The cache uses 12 RAMs of 384 by 40 bits, which is 184,320 bits against the
122,880 bits of two CTUs and 245,760 for a copy per lane. We keep whole CTUs
rather than two 32x32 luma quadrants because the jobs of a 64x64 CU read all
four quadrants and each CTU start fills a whole half, so a fill per quadrant
would hold the lanes between quadrants. An XOR group of four sides would
save bits (153,600) but needs two slot words per write and RAMs 192 deep,
which take two 128-deep tiles each and come to 40 tiles instead of 36.

Block pipeline
~~~~~~~~~~~~~~

A beat is 16 samples: a whole 4x4 block, two rows of an 8x8 block, a row of a
16x16 block or half a row of a 32x32 block. Blocks of 8x8 and up go through the
long pipeline: prediction with the original read, residual, forward row pass,
transposer, forward column pass, quantization (rate and level scratch write
branch off here), dequantization, inverse column pass, transposer, inverse row
pass and reconstruction with SSE. The row and column passes handle two 8-point
lines, one 16-point line or half a 32-point line. A 32-point line takes two
beats, which we fold into an even half for the 16-point unit and an odd half
with its own products, so 32x32 coefficients leave the column pass as even rows
then odd rows of each column. The two beats of a 32-point line must follow each
other, and they leave each pass one cycle later than a narrower beat would.

The passes reach the 4-point core by butterflies and multiply only in the odd
halves. Every constant product is a shift and one add on top of the input's
3x, 5x, 9x and 11x, and a negative matrix entry adds the inverted product, with
the missing ones added once to the rounding offset. The 32-point odd half has
one set of sums for eight outputs and uses it in two cycles. The forward pass
forms odd coefficients 1 to 15 in the cycle after the fold and 17 to 31 in the
next, which is still in time because the odd half leaves a cycle after the even
half. The inverse pass sums the first eight odd coefficients of the line in the
cycle they arrive and the last eight, held, in the next cycle, and adds the two
before the even half joins them.

A 4x4 block on the block path is one beat and needs no transposer. It takes the
short path (``tpz_rdo_short``) in place of the four long passes, where one unit
runs both forward passes in two cycles and another both inverse passes, with
the turn between the passes done by wiring. Each output of a pass is one sum
of at most seven shifted terms of the input line, its butterflies and 74 times
one input, with the rounding offset as one more term. A DST term and a DCT term
share each row of that sum through a multiplexer, so an output has one
carry-save tree and one carry-propagate adder for both transforms. For example,
forward coefficient 1 is ``64 o0 + 16 o0 + 2 o0 + o0 + 32 o1 + 4 o1`` for the
DCT and ``64 s + 8 s + 2 s`` for the DST, with ``o0 = x0 - x3``, ``o1 = x1 -
x2`` and ``s = x0 + x1 - x3``. The forward passes cut their results to 16 bits
after the shift, so their sums are formed in 19 and 24 bits from 11-bit
residuals and 16-bit intermediates, and the inverse sums take 25 bits.
Quantization, dequantization, rate and reconstruction are shared with the long
pipeline. Its prediction and original go down a seven-stage delay line to the
reconstruction, while those of longer blocks wait in a RAM until the inverse
row pass hands back their residual.

The transposers keep a block in sixteen banks of 64-bit words. A word holds
four neighbouring elements of one written line (a row in the first transposer,
a column in the second), so a written beat fills four words. Word ``g`` of
line ``l`` in a written beat goes to bank ``{g, l[2:0]}`` in an 8x8 block and
to bank ``(l + 4g) mod 16`` in a larger one, where in a 32x32 block ``l`` is
the line's place among the sixteen lines that one read beat crosses. A written
beat then touches four banks, and a read beat takes
one element from each of sixteen words in sixteen banks, or two from each of
eight words in an 8x8 block. For example, column 5 of a 16x16 block is read
from word column 1 of all sixteen rows, element 1 of every word. A block takes
one word of every bank per four beats, so an 8x8 block needs 1 word of every
bank and a 32x32 block 16. Each bank has 64 words, split into a ring of 48 for
background blocks and a ring of 16 for chain blocks (see below). Its RAM is 128
words deep with the upper half unused, because the wrappers keep arrays of up
to 4,096 bits in flops and a 64-word bank would stay there. Background
blocks take ring room in order when their prediction starts and give it back
when their last beat has been read, so up to eight background blocks, at most
three of them 32x32, can be in a transposer at once. A bank returns the old
word when it is read and written at the same address, so a read of the beat
being written takes it from a bypass register instead.

Every stage has a fixed latency for a block size. A chain job sees exactly
these latencies, and a background block may wait before its prediction and
before each transposer read.

==========================================  ======
Stage                                       Cycles
==========================================  ======
job accept to first prediction beat         4
forward pass, row or column                 3
transposer, last beat in to first beat out  1
quantization                                2
dequantization                              1
inverse pass, column or row                 3
reconstruction to result                    2
short path, forward or inverse              2
each pass of a 32-point line                +1
==========================================  ======

A 4x4 luma job on the block path may also splice and substitute its references
like a loop job (see below). Since nothing on the block path waits for a splice
after the accept, such a job is taken only once every block it splices from is
reconstructed.

Chain priority
~~~~~~~~~~~~~~

tpz_tree sets ``chain`` on a job that a later job of the same hypothesis waits
for. A chain job runs through the block path as if the lane were free. Its
beats pass the prediction and the two transposer reads at cycles that are fixed
when it is taken, and background blocks (``chain`` clear) fill the other
cycles. Nothing that is already in flight ever holds a chain job up, so the 8x8
and 16x16 chains meet their 28 and 64 cycles behind a background block of any
size. For example, a chain 8x8 job taken three cycles after a background 32x32
block has its first beat 4 cycles later, in the middle of the 32x32 prediction.
The 32x32 block stops predicting for the four chain beats, both blocks fill the
first transposer side by side, the chain block is read out as soon as its last
beat is in and its result comes back 28 cycles after its first beat, about 190
cycles ahead of the 32x32 block.

The prediction unit has a generator for chain jobs and one for background jobs,
plus a spare register that takes the next background job so that background
blocks follow each other without a gap. Each transposer read side has the same
two classes. A chain block is read from the cycle its last beat is written, and
background blocks are read in order in any cycle the schedule leaves them. A
chain 32x32 block is read from the first transposer two cycles before its last
beat is in, because its first column beat needs only rows 0 to 15 and its
second takes the row beat written in the same cycle from the bypass. This saves
the two cycles that bring the 32x32 chain to 210.

A chain job taken in cycle ``a`` with ``n`` beats is read at these cycles:

==================  ==================  ======================
Block               First transposer    Second transposer
==================  ==================  ======================
4x4                 ``a + 2`` (slot)    ``a + 7`` (slot)
8x8 and 16x16       ``a + n + 6``       ``a + 2n + 15``
32x32               ``a + n + 5``       ``a + 2n + 16``
==================  ==================  ======================

``tpz_rdo_sched`` marks these cycles in one mask per transposer when it takes
the job, 136 and 210 cycles ahead. A 4x4 job has no transposer reads, so we
mark the cycles in which its beat meets the column pass output and the row pass
output instead. The background read of each transposer and the background 4x4
beats then keep clear of the marks:

* A background beat is never read in a marked cycle or next to one. Around the
  marks of the first transposer two cycles stay clear, because a wide beat
  leaves both the column pass and the inverse column pass a cycle late and so
  arrives at the second transposer two cycles after a narrow beat read with
  it.
* A narrow beat is never read in the cycle after a wide one, and in the first
  transposer not in the two cycles after.
* Both beats of a 32-point line are read together, and the first is read only
  if the next two cycles carry no mark (three in the first transposer).
* A background 4x4 beat is predicted only if its column pass slot and its row
  pass slot are free. Column reads make way for a 4x4 beat predicted in the
  same cycle, and row reads check the 4x4 beats already predicted.

The same rules hold at the prediction. The chain generator always issues, and
the background generator does not start a 32-point line while a chain job is
loaded, being taken or ready to be taken, so a chain block never has to wait
for a pair to finish.

A chain job is taken when its marks and the two cycles around them are free,
the chain rings of both transposers and the chain half of the prediction store
have room for it and a chain context is free. A chain ring also counts as free
when every chain read still marked in that transposer comes before the job's
first write into it, 5 cycles after the accept for the first transposer and 9
cycles after its first column read for the second. The count alone gives the
room back only at the last read of the block before. In the 32x32 latency tests
the first chain job of each CTU is offered while the last one of the CTU before
is still being read from the second transposer, and with the count alone it
waited up to 11 cycles at the port. A chain job of ``n`` beats also lets the
next chain job in only ``n + 1`` cycles later, so that the chain generator is
free and a narrow beat never follows a wide one. Chain jobs that depend on each
other meet these conditions easily, because each one is offered only after the
result of the one before, and ``tpz_rdo_chk`` asserts that a chain job is taken
in the cycle it is offered whenever these conditions hold. A background job is
taken when a background context is free and the spare register will be empty
when its setup is done. Its block then starts predicting once the background
ring of the first transposer and the background half of the prediction store
have room, and it is read from the first transposer once the background ring of
the second transposer has room.

A job that can finish ahead of an earlier one would have its scratch words
overwritten by that job. So a chain job waits while a background job of the
same scratch buffer and component is in flight, and a 4x4 job waits while a
larger job of either class does. The scratch slots of tpz_tree put a chain
candidate and the background candidates beside it in different buffers, so the
first wait is rare.

====================================  =======================  ===================
Storage per lane                      Size                     Form
====================================  =======================  ===================
transposer banks, two transposers     2 x 16 x 64 x 64 bits    wrappers of 128
                                                               words, one macro
                                                               each
prediction and original store         384 x 320 bits           wrapper, macros
4x4 delay line                        7 x 320 bits             flops
generators and spare register         3 x about 1,700 bits     flops
====================================  =======================  ===================

4x4 loop
~~~~~~~~

The loop path closes the 4x4 loop of the architecture. Each PU after the first
is predicted from both candidates' reconstructions of the PU before it, so
each lane takes two loop jobs per PU, the candidate spliced from branch A and
then from branch B. A loop job's first prediction beat comes exactly 9 cycles
(``LaneLoopTurn``) after the first beat of the job it splices from, on the same
lane or on the other one, provided the splicing job was taken at least two
cycles before that source's reconstruction is formed. In practice tpz_tree
offers the next PU's jobs as soon as the current PU's jobs are taken.

Taken loop jobs wait in a queue of two. The head starts once it is two cycles
old, its original is in the loop path's own store (or arrives from the cache
that cycle) and every source it splices from is reconstructed. A loop job with
``chain`` set is put ahead of a waiting job without it, unless it splices from
that job or names the same loop slot, so the NxN and split trial chains never
queue behind chroma or 2Nx2N work. Loop results still leave in take order.
From the start the path is fixed:

==============================================  =====
Step                                            Cycle
==============================================  =====
splicing, substitution, mode setup (start)      0
prediction (``tpz_rdo_pred4``)                  1
first (and only) prediction beat                2
forward short path                              2 to 4
quantization, levels to the loop store          4 to 6
dequantization                                  6 to 7
inverse short path                              7 to 9
reconstruction formed, loop store written       9
result valid                                    11
==============================================  =====

The reconstruction formed in cycle 9 is shown to both lanes in the same
cycle, so a job waiting on it starts then and has its first beat in cycle 11,
9 cycles after its source's. The loop path has its own predictor for 4x4
blocks, short paths, quantizer, dequantizer, rate and reconstruction, built
from the block path's modules except for the predictor. The predictor picks
the angular reference positions from the mode in the start cycle and the
sample values in the next, because a 4x4 block needs no smoothing.

Splicing replaces a reference unit with the edge of a reconstruction in the
loop store: the left and below-left units with the right column of the source
block (``p(-1, y) = right[y mod 4]``), the above and above-right units with its
bottom row and the corner with its bottom-right sample. Substitution then
treats every unit with a clear ``avail`` bit as missing. Units are whole, so a
missing unit copies the last sample of the nearest available unit before it in
the scan, units before the first available one copy that unit's first sample,
and with no unit available every reference is ``1 << (BD - 1)``. For example,
with ``avail = 5'b00110`` the below-left unit takes ``refs[4]``, and the above
and above-right units take ``refs[8]``. Splice and ``avail`` are ignored for
chroma jobs.

The loop store holds 16 slots per lane, each one 4x4 word of 16 samples and 16
levels in raster order. Slots 0 to 7 take NxN PUs and slots 8 to 11 the
transform split trial of an 8x8 CU. The samples (2,560 bits) are flops, because
the edges of every slot are shown to both lanes in every cycle. The levels
(4,096 bits) are read only by commits and sit in a RAM wrapper of 16 words. A
slot is marked pending from the cycle a loop job naming it is taken until that
job's reconstruction is written, and only the newest job of a slot clears the
mark. Each lane shows the other its slots' ready bits and edges on
``loop_link_t``, with a slot being written in the current cycle already shown
as ready with the new edges. The slot and owner of that reconstruction are
looked up from the inverse short path's next beat a cycle ahead and
registered, so the link's slot select starts at flops.

Each loop path keeps the originals of two 8x8 CUs (``tpz_rdo_loop_orig``), so
a loop job never reads the cache at its start. An entry holds six words of 16
samples: the four luma 4x4 blocks of the CU in z-order, then the Cb and Cr 4x4
blocks, 1,920 bits per lane in flops. A luma loop job at ``(x4, y4)`` uses the
CU ``(x4 / 2, y4 / 2)`` and word ``2 * (y4 mod 2) + (x4 mod 2)``, and a chroma job
at ``(x4, y4)`` the CU ``(x4, y4)`` and word 4 or 5.

A job whose CU is not held takes the entry that no queued job uses. After every
job, the other entry is loaded with the next 8x8 CU in z-order of the last CU
taken, so while one CU's loop runs the next one is read. The NxN chain of range
{3,4} and the split trials of range {2,3} follow z-order, so their CUs are
loaded about one CU (four turns) ahead of their first job. For example, once
the first PU job of CU 5 is taken, CU 6 is read into the other entry, and CU 5's
entry stays until its last job has started.

The words are read through the lane's cache port as 4x4 beats, the queued
jobs' words first. The block path has priority at the port, because a chain
beat must never wait, but while a word is missing the loop path holds the
block path's background beats back (``bg_hold``), except the second beat of a
32-point line. Only chain beats can therefore delay a load, by at most one
chain block's prediction (64 cycles for a 32x32 block), and no lane lends its
port to the other. A cache half that is being refilled takes the words of its
entries away, and a queued loop job keeps its half busy until it starts.

``tpz_rdo_chk`` checks the turn on every loop job whose original is in the
store when it is taken: the job starts no later than two cycles after the take,
one cycle after the loop job its lane started before it, or 9 cycles after the
start of the latest job it splices from, whichever of these comes last. The
10-cycle turn is the second of these, when a lane starts the job of branch B
right after that of branch A.

Results
~~~~~~~

The two paths merge at the result port. The block path goes first, and a loop
result waits in a queue of 16 contexts, one per loop job taken and not yet
returned, so loop jobs beyond 16 in flight are not taken. Block results leave
in the order they finish, which puts a chain result ahead of the background
blocks it overtook, and loop results leave in loop issue order. tpz_tree
matches every result by its ID. A result that is not taken keeps the port until
it is. The block path has 16 contexts for background jobs and 16 for chain
jobs, and a context is given back when its result is taken. The last scratch
write of a block-path job lands at the end of the first cycle its result is
valid, and a loop job's word is in the loop store from the cycle before its
result.

The table gives the cycles from the first prediction beat to the result of a
chain job or of any job on a free lane, with the result port ready, as
``make test-rdo`` measures them. A job taken on a free lane with its sources
ready has its first prediction beat ``LaneFirstBeat`` (4) cycles after the
accept on either path, and a chain job does so with background blocks in flight
too. ``tpz_rdo_pkg`` keeps the figures as ``LaneLatency4x4`` to
``LaneLatency32x32``.

=================  =====  ===============  ===============
Block              Beats  From first beat  From job accept
=================  =====  ===============  ===============
4x4, either path   1      9                13
8x8                4      28               32
16x16              16     64               68
32x32              64     210              214
=================  =====  ===============  ===============

These meet the 28, 64 and 210 cycles that the schedule needs for dependency
chains. A background job takes at least as long and returns when the chain jobs
around it let it through.

Scratch and commits
~~~~~~~~~~~~~~~~~~~

Each lane has two scratch buffers of 384 words at final store addresses, split
into eight banks by ``(bx + by) mod 8`` for the 4x4 block ``(bx, by)``. Levels
arrive in column beats and samples in row beats, so each is gathered until it
completes a column or a row of block words (up to eight), and the group is
written in one cycle. A commit with ``from_loop`` set copies slot
``loop_slot`` of the lane's loop store to the final store word of its 4x4
block instead, in one cycle. A commit is taken when the lane's previous commit
has issued its last read, so commits of a lane finish in order, loop commits
included, and a commit reads from the cycle after it is taken, so one taken
with the result or later sees the job's data.


Final store
-----------

The final store in tpz_tree has two halves, one written by the lanes while
tpz_out reads the other. Each half has two banks, one per lane, of 384 words:
luma 4x4 block ``(bx, by)`` at ``16 * by + bx``, Cb at ``256 + 8 * by + bx``
and Cr at ``320 + 8 * by + bx``. A word holds 16 samples and 16 levels in
raster order within the 4x4 block. Winners reach the store through commits
from the lanes' scratch buffers, and a bank bit per word, set by every lane
write, says which bank holds the final data.

Beside it the decision list holds the CU and transform-tree entries of the CTU
in coding order (``dl_entry_t``), from which tpz_out builds the syntax packet.
tpz_out reads the store through the bank bits, so it asks for an address and
gets the final word. It releases the half with one pulse after the last read
of both packets, and halves are released in the order they were handed over.

Search in tpz_tree
------------------

tpz_tree walks the CU quadtree of a CTU with a stack of four frames, one per
depth, and decides in post-order. On entering a CU it admits the CU's work
against the guard limits, reads the candidate store entries and adds the CU's
nominal cost, so the count and the guard flags are those of the pre-order walk
in the specification. The children
are decided first and committed to the final store. The CU's unsplit
hypotheses are then coded in the lanes' scratch buffers, and if the unsplit
side wins the split decision, its winner is committed over the children and
its decision list entries replace theirs. A CU that explores no split is kept
as soon as its hypotheses are decided, without waiting for J.

The walk does not wait for a CU below the 64x64 that explores no split. When
the evaluation takes such a CU, the walk moves it into a record of its own and
enters the next CU at once, so the admission, the candidate reads and the
count of the next CU are done while the current one is still evaluated. The
record adds the CU's distortion and rate to its parent when the evaluation
reports them, and starts the finalize in that same cycle unless another
finalize is still writing its list. The next CU is handed to the evaluation
once the record is empty or in the cycle the record's CU starts its
finalize, and then takes the record's place. A parent's post-order step
waits until the record is empty, because the parent needs the sums of all
its children.

CTU start and end
~~~~~~~~~~~~~~~~~

tpz_tree takes the next CTU from tpz_rmd as soon as the current one has
started, and sends its descriptor to tpz_rdo at once. tpz_rdo fills
the cache half of that CTU while the lanes still run the current CTU's jobs,
so no lane waits for a fill. The k-th descriptor fills half ``k mod 2``, and
every job carries the half of its own CTU in ``ctu``. The taken CTU starts
(settings latched, above line loaded) once the current CTU has drained and
its final store half is free. At most one CTU waits in this way, so tpz_rmd
may hold both candidate store halves. The walk of a CTU ends once its record
is empty and the last finalize has written its list, and the CTU then drains
the lanes and commits before its edges are stored.

Count and admission
~~~~~~~~~~~~~~~~~~~

``tpz_tree_walk`` keeps the chain part ``N`` and the beat part ``M`` of the
count, and each frame holds the rest after its CU and, while its children are
walked, the reserve its children still have to code. The cost tables are
constants in ``tpz_tree_pkg`` (``FullChain``, ``FullBeats``, their ``Split``
forms, ``FallbackChain``, ``FallbackBeats`` and the 8x8 NxN costs).

``tpz_tree_reserve`` works out the reserves of a CU in the cycle the walk
moves to it and registers them for the entry cycle: the CU's own chain and
beats and, for a CU with a hypothesis, the chain of its four children
together. We count from the 8x8 CUs up. Four children cost the same fallback
beats as their parent, so the beat reserve is 6 per 8x8 CU inside the CU.
Their fallback chain exceeds the parent's by a fixed ``d(e)`` of 12, 64 and
66 cycles at depths 0, 1 and 2 (864 against 852, 280 against 216, 136
against 70). The chain reserve is therefore the 8x8 fallback chain (34, or 48
with NxN alone) per 8x8 CU inside the CU, less ``d(e)`` for every CU of depth
``e`` in it that the fallback walk codes whole. That walk codes a CU whole
when it lies inside the picture, has a hypothesis and is not narrowed to its
split, and every CU inside it counts as coded whole too. For example, a 64x64
CU 40 samples wide at ``DEPTH_MIN = 0`` holds 40 CUs of 8x8 and codes its two
left 32x32 CUs whole, with the eight 16x16 CUs inside them, so its chain
reserve is ``40 * 34 - 2 * 64 - 8 * 66 = 704``.

The picture edge, the settings and the rough split choice do not change
during a CTU, so the unit keeps these counts for every CU of depths 0 to 2 as
logic on them, with the choice taken from the store's ``narrowed_split``. The
walk's position only selects the counts of the CU, which a short sum of
products turns into its reserves. The children's chain of a CU with a
hypothesis comes from the same counts without the CU itself. No cycle is added
to the walk, and the admission reads its reserves from registers as before.

In the entry cycle the rest of the CU is its parent's remaining reserve less
the CU's own, which also becomes the parent's remaining reserve for the next
child. Both admission checks (full search against ``GUARD_FALLBACK`` and the
transform split against ``GUARD_SPLIT``) run side by side on the chain and
beat parts, and the beat check compares with twice the limit. The checks
decide the fallback, the split trial, the two flags and whether the CU runs
beside its children. One register holds ``P`` of the CU that runs beside its
children, because no CU inside it can do so. A CU that explores its split sets
its frame's remaining reserve to its rest, plus its children's reserves, plus
``H`` when it codes an unsplit hypothesis. The walk reports ``max(N, ceil(M / 2))``,
saturated to 16 bits.

The hardware still evaluates a CU's unsplit hypotheses after its children, so
a CU that the count treats as running beside its children does not do so yet.

The rough split choice arrives on the candidate store's read port with the
entry of a CU's 2Nx2N PU. The admission needs it in the entry cycle, so the
walk reads that entry once more in the cycle before it enters a CU of depth 0
to 2, which is the idle cycle that starts the CTU, the parent's count cycle or
the previous sibling's return. No cycle is added. The choice counts only for a
CU that has a 2Nx2N hypothesis and could explore its split, because those are
the CUs the specification narrows. The rough search writes a choice for no
other CU, which the reserve unit relies on, and tpz_tree_chk asserts that the
read port and ``narrowed_split`` agree on every CU the walk enters.

* A CU narrowed to its unsplit hypothesis is walked as one that explores no
  split.
* A CU narrowed to its split takes its split alone on entry, whatever the
  guard. Its frame drops the 2Nx2N hypothesis, and it skips the admission and
  adds nothing to the count, so it is walked like a CU without a hypothesis.
  Its children then see no ``H`` in their rest, its split flag goes out as 1,
  it never runs beside its children and it sets neither guard flag. Its
  reserve is already the sum of its children's, so the count stays within
  the limit. The walk still reads its 2Nx2N entry, which keeps the walk's
  cycles per CU as they were.
* Every other CU with a hypothesis is admitted as without the choice and
  takes the fallback when its full search is refused.

tpz_rmd narrows a CU to its split only where its parent has a 2Nx2N
hypothesis or its children explore no split. A CU narrowed to its split
therefore lies inside a CU that runs beside its children, or its children
explore no split. The second case takes the shallowest CUs of {0,1}, {1,2},
{2,3} and {2,4} to their split alone, and their children are then walked
like the children of a CU without a hypothesis.

For example, take a whole CTU of depth range {0,3} in which the rough split
choice narrows the first 32x32 CU and its first 16x16 child to their split,
and no other CU. The first 32x32 CU is not coded whole, and of its children
only the last three are, so its chain reserve is ``16 * 34 - 3 * 66 = 346``,
its fallback 216 plus the extras 64 and 66 of the two narrowed CUs. The
64x64 CU keeps its own reserve of 852, its fallback, but its children's chain
reserve is ``64 * 34 - 3 * 64 - 15 * 66 = 994`` rather than ``4 * 216 = 864``.
Its full search runs beside its children and costs ``max(1,064, 994) + 4 =
1,068`` in chain, within every ``GUARD_FALLBACK`` that PUSH accepts. The first 32x32 CU enters with a
chain rest of ``994 + 4 - 346 = 652``, which holds ``H`` for the 64x64 CU's
decision. It takes its split alone and adds nothing, and its first child
enters with ``652 + 346 - 136 = 862``, without ``H``. That 16x16 CU takes its
split alone too, so its first 8x8 CU enters with ``862 + 136 - 34 = 964``
and is admitted while ``N + 34 + 964`` is within ``GUARD_FALLBACK``.

Hypotheses
~~~~~~~~~~

A hypothesis is coded in steps. A step issues every independent job it can
and compares J in rank order, taking each entry as soon as the results of its
slot are back. No step waits for jobs that its decision does not need.

* 2Nx2N luma (``tpz_tree_luma``). The first step carries every luma candidate
  of the first block of size ``L`` and the sub-blocks of the transform split
  trial. The trial is the longest chain of the step, so its first sub-block
  goes out ahead of the candidates. Only the first-ranked candidate's blocks
  and the trial's sub-blocks are chain jobs, and the other candidates go as
  background blocks. Above 8x8 a sub-block is a block-path job that reads the
  one before it from slot 3's map. We offer it while that one is still in
  flight, and ``tpz_tree_lanes`` holds it until the result is back. Only one
  sub-block is held at a time, so the lanes' pool stays open to other
  requests. The next block of size ``L`` starts once the luma results of this
  block are back, because the first-ranked candidate's next block is
  predicted from the form that its split decision chose.
* Split trial of an 8x8 CU. The four 4x4 sub-blocks are loop jobs on the
  lane of slot 3 (lane 1), sub-block ``b`` in loop slot ``TrialLoopSlot + b``
  (8 to 11), so they never meet the NxN PUs in loop slots 0 to 7. Each later
  sub-block splices its units inside the CU from the sub-blocks before it, as
  the NxN PUs do, and is offered as soon as the one before it is taken, so
  the chain runs at the loop's 9-cycle turn. For example, sub-block 3 takes
  its left unit from slot 10, its corner from slot 8 and its above unit from
  slot 9, while its below-left and above-right units lie later in z-scan
  order and are substituted. The trial's jobs are not speculative, so their
  edges still go into slot 3's map through the normal result writes. A chosen
  split sets all four ``split`` bits of the CU, and the finalize commits it
  from the loop store as four 4x4 words.
* Chroma of an 8x8 CU (``tpz_tree_chroma``). The five chroma modes a
  hypothesis may code depend on its luma winner, so we keep the J of every
  chroma mode we run and pick the mode once the luma is decided. In an 8x8 CU
  the chroma is one 4x4 block per component whatever the luma decides, its
  references lie outside the CU, and both hypotheses code the same blocks.
  Every mode that some winner can make legal therefore runs once from the
  CU's start: planar, 26, 10, DC, 34, the mode of each 2Nx2N candidate and of
  each candidate of NxN PU 0, at most ten. A mode is a pair of speculative
  loop jobs, Cb on lane 0 and Cr on lane 1, in the same loop slot of both
  lanes, and carries its table entry in ``cbf_idx``. The chroma unit adds up
  each entry's SSE, rate and coded block flags as the results come back, and
  the reconstructions stay in the loop stores.

  Beside the NxN PUs the modes take loop slots 8 to 15 and then slot 1, which
  PU 0 never uses. Beside the split trial, which takes slots 8 to 11 of lane 1,
  they take slots 0 to 7. Only a tenth mode finds no slot, and it can only be
  the second candidate of PU 0. It runs in slot 1 once PU 0 has chosen that
  candidate, because the ninth mode in slot 1, PU 0's first candidate, is then
  legal for no winner.

  When the 2Nx2N luma is decided, or PU 0 for the NxN hypothesis, the unit
  compares the J of the winner's five legal modes in index order, each as soon
  as its entry is back, with ``CHROMA_DM`` for index 4 and ``CHROMA_OTHER``
  otherwise. The choice is therefore the one of the specification, and no
  mode runs twice. The winner's held edges go through the loop edge port of
  ``tpz_tree_lanes`` into the chroma maps of slot 0 (2Nx2N) or slot 1 (NxN),
  from which the finalize copies them, and the finalize commits its two
  chroma words from the loop slot. A hypothesis whose luma mode the other one
  has already picked for takes that choice as it is.

  The runs are the last requests of the evaluation, behind the luma
  candidates, and at most eight are in flight, so that they never fill the
  flight table or the pool ahead of the luma and NxN chains. A CU's runs start
  once no run of the previous CU is out, so every result that comes back
  belongs to the current table.
* Chroma of larger CUs. The winner's candidates go in two groups over the
  free scratch slots, four candidates and then the last one, each candidate
  with its Cb and Cr blocks on one lane. The next chroma block of a group
  waits for the group's own results. The chroma needs the luma winner's mode
  and its split. Where the blocks do not depend on the split (16x16 CUs
  without the split trial, and any CU with one candidate and no trial), we
  start the chroma with the luma in the first candidate's mode. If another
  candidate wins, the chroma runs again in the winner's mode once the first
  run is done, and the first run's results are dropped. 32x32 and 64x64 CUs
  with more than one candidate wait for the winner, because their chroma
  would hold up the luma candidates in the lanes. Every chroma job is a
  background job, so a lane reads the luma chains out ahead of it.
* NxN (``tpz_tree_nxn``). Every candidate of a PU is a 4x4 loop job, which
  writes its levels and samples into a slot of its lane's loop store rather
  than into a scratch buffer. Candidate a always runs on lane 0 and candidate b
  on lane 1. The J comparison of a PU takes too long to sit inside the 4x4
  loop, so we speculate. As soon as the lanes have taken a PU's jobs, we offer
  the next PU twice, once spliced from candidate a of the current PU (branch A)
  and once from candidate b (branch B). The four jobs go in the order a from A,
  b from A, a from B and b from B, so each lane gets its two on consecutive
  requests. When the current PU is decided, the branch built on the loser is
  dropped. A job of branch ``r`` of PU ``k`` writes loop slot ``{k, r}`` of its
  lane, so the 14 jobs of a CU never share a slot. PU 0 has branch A only, and
  a PU whose predecessor has one candidate has one branch.

  Only the PU directly before is speculated. PU ``k`` is offered once PU
  ``k - 2`` is decided, because that decision says which branch of PU
  ``k - 1`` survives and therefore which slot PU ``k`` splices from. Every
  unit inside the CU is spliced, so the PUs read no slot map:

  ====  ======================  ==============================
  PU    Unit from PU ``k - 1``  Units from earlier winners
  ====  ======================  ==============================
  0     none                    none
  1     left                    none
  2     above-right             above (PU 0)
  3     left                    above (PU 1), corner (PU 0)
  ====  ======================  ==============================

  Every NxN job is speculative (``spec``), so tpz_tree_acc skips it and the
  lanes write none of its edges. The NxN unit keeps the SSE, rate and coded
  block flag of each result by lane and loop slot, with a count of the jobs
  in flight on every slot. Loop results of a lane return in issue order, so
  a late result of the previous CU on the same slot always comes before ours,
  and an entry is complete once its count is back to zero. Before PU 0 goes
  out we wait until no job of the previous CU is in flight, because PU 0
  reuses slots that such a job may still splice from. J is computed for each
  candidate of the PU being decided as soon as its result is taken, straight
  from ``done``, and candidate b wins only with a strictly lower J.

  The winner's held edges are then written into slot 3's luma map through the
  loop edge port of tpz_tree_lanes, and finalize copies that map into the
  final map as for any hypothesis. A winning NxN hypothesis is committed from
  the loop stores with ``from_loop``, PU ``k`` from slot ``{k, r}`` of the
  winner's lane. Slot 3's luma map is free because the transform split is
  never tried in a CU with an NxN hypothesis, and the NxN jobs use no scratch
  buffer. The NxN unit therefore starts on CU entry beside the 2Nx2N luma.
  The 2Nx2N luma keeps the MPMs it
  read on entry, because the mode map lookup follows the PU being decided
  while the NxN unit runs.

  The chroma modes run beside the PUs. The NxN chroma needs only the mode of
  PU 0, so it is picked as soon as PU 0 is decided and its entries are back.

The evaluation has one request port, taken in this order: luma chain jobs,
NxN PUs, the chroma groups of a larger CU, the luma candidates that no later
job waits on, and last the chroma runs of an 8x8 CU.

For an 8x8 CU with both hypotheses the order is therefore:

==========================  ==========================================
Work                        Starts after
==========================  ==========================================
2Nx2N luma, 3 candidates    CU entry
chroma modes                CU entry, once the previous CU's runs
                            are back
NxN PU 0                    CU entry, once the previous CU's NxN jobs
                            are back
NxN PU 1                    PU 0 taken
NxN PU 2                    PU 1 taken and PU 0 decided
NxN PU 3                    PU 2 taken and PU 1 decided
NxN chroma choice           PU 0 and its legal modes
2Nx2N chroma choice         2Nx2N luma and its legal modes
2Nx2N against NxN           PU 3 and both chroma choices
==========================  ==========================================

A PU's decision is in the NxN unit's registers 14 cycles after its first
prediction beat when its results leave the lanes at once: 9 to the result, 1
to take it, 3 for J and 1 for the compare. PU ``k + 2`` has its first beat 7
cycles later, 21 after that of PU ``k`` against the 18 of two 9-cycle loops.
With the result port shared by the four jobs of a PU, a traced simulation of
one 64x64 noise CTU at depths 3 and 4 (a one-off run, not a make target)
showed about 11 cycles per PU from the decision of PU 0 to that of PU 3, and
63 to 68 cycles from CU entry to the last PU edge write. The CU took about
150 cycles there, when the chroma still ran after the luma decisions.

J is computed in a pipeline (``tpz_tree_rdcost``). The 28x24 product of lambda
and rate is built from four 14x12 partial products, and the ``>> 12`` applies
to the lowest one alone, because the other three are multiples of 2^12. A
fourth stage compares. The luma, NxN and chroma units and the comparison of
the two hypotheses each have a comparator of their own.

Scratch slots
~~~~~~~~~~~~~

Every job writes one of four scratch slots, a slot being one buffer of one
lane (lane = bit 0, buffer = bit 1). The slots are given out so that a winner
is never overwritten before it is committed:

===========================  =====================================
Role                         Slot
===========================  =====================================
first luma candidate         0, with its chosen split forms copied in
second and third candidate   1 and 2
transform split trial        3
NxN PU winners' edges        slot 3's luma map, no scratch buffer
8x8 chroma modes             loop slots, no scratch buffer
8x8 chroma winners' edges    chroma maps of slots 0 (2Nx2N) and 1 (NxN)
chroma of a larger CU        every slot but the current best
===========================  =====================================

Luma and chroma words sit at different addresses, so a slot can hold the luma
of one hypothesis and the chroma of another. The chroma modes of an 8x8 CU
need ten 4x4 reconstructions per component at most, which the four scratch
buffers cannot hold, so they stay in the loop stores:

===================  ==================  ==========================
CU                   NxN PUs, trial      Chroma modes
===================  ==================  ==========================
NxN hypothesis       NxN in 0, 2 to 7    8 to 15, then 1
split trial          lane 1, 8 to 11     0 to 7
2Nx2N alone          none                8 to 15
===================  ==================  ==========================

A job waits while a commit of its lane that reads its words is queued or
running, and a loop job waits in the same way while a commit of its lane still
reads its loop slot. A commit waits while a commit of the other lane that
writes its words is running. Commits keep program order in one queue.

Finalize
~~~~~~~~

When a CU is kept, ``tpz_tree_fin`` latches the winner and the CU, copies the
winner's edges into the final map and its modes into the mode map, queues its
commits beside the copies and writes its decision list entries. The mode map
is filled and the luma copy goes out in the start cycle, both straight from
the evaluation's hypothesis, and the Cb and Cr copies follow in the two cycles
after it.

The evaluation reports the hypothesis in the cycle after its chroma pick or
its comparison of the two hypotheses is done, and the walk may start the
finalize and hand over the next CU in that same cycle. In the next cycle the
2Nx2N luma of the next CU reads its most probable modes from the filled map
and sends its first request, which sees the luma copy through the bank
bypass. The evaluation sends no luma request while it waits for the walk, so
the luma copy never meets one on the banks' port. A chroma request of the next
CU waits while the copy of its own component is still to come. Every request
then reads the kept CU's units from the final map like any other decided
unit. The commits and the list go on behind it.

The next CU starts beside the finalize only while it lies apart from the kept
one. The lanes hold back a job only while a queued commit reads its scratch
words, compared by position, or its loop slot. So the next CU waits until the
commits are queued when it overlaps the kept CU (a parent evaluated after its
children), or when the winner is committed from the loop stores (NxN, or the
split trial of an 8x8 CU), whose slots the next CU's loop jobs reuse.

A CU entered while a finalize is open, or while the record holds a CU that is
not finalized yet, takes its list address when the list before it is done,
and the next finalize and the end of the CTU wait for it. The walk reads a
CU's first candidate entry in the cycle it enters the CU.

References
~~~~~~~~~~

References come from edge maps. Each map keeps the bottom row and right column
of every 4x4 unit of the CTU, and there is one final map and one map per slot.
A job reads units outside its CU from the final map, units inside its CU from
its chain's slot map and units inside the split trial's block from slot 3.
Availability follows the z-scan rule and the picture edges.

The maps are held in RAM banks (``tpz_tree_edge_bank``), with a set of banks
for each component. Bottom rows are banked by unit column and right columns by
unit row. Luma bottom-row bank ``k`` holds every unit with ``x4 = k`` in all
five maps, at address ``16 * map + y4``, and right-column bank ``k`` holds
every unit with ``y4 = k``, at ``16 * map + x4``. Chroma has eight banks of
each kind, laid out the same way. The above row of a job is one row of units
and its left column is one column, so both come out of a single read of every
bank of the component. For example, a 16x16 luma block at
``(x4, y4) = (4, 8)`` reads units 4 to 11 of row 7 from bottom-row banks 4 to
11 and units 8 to 15 of column 3 from right-column banks 8 to 15. The
above-left corner shares its banks with the last unit of a 16-unit run (eight
in chroma). That unit then lies past the CTU and is never available, so the
corner takes the bank.

We compute every bank address in the request cycle and rotate the bank outputs
into place in the next, so the refs still come one cycle after the request.
Block edges are written one cycle after they arrive. A copy reads its source
in the cycle it arrives and writes its destination in the next. A bank returns
a word written in its read cycle in place of the RAM's old word, so a request
sees every write and copy presented before its own cycle, as it did when the
maps were flops.

Issue
~~~~~

``tpz_tree_lanes`` turns a request of the evaluation into a lane job. The
edges of a result go to the maps in the cycle the result is taken, so they are
written in the next cycle and a request in that cycle already reads them. The
maps return the references one cycle after the request, and from there the
job goes through substitution straight into its lane's register. A request in
cycle ``r`` therefore puts its job on the lane port in ``r + 2`` when the lane
register is free.

The unit is split in two. ``tpz_tree_lanes`` keeps the flight table, the
stale check of the request cycle, substitution, the lane registers, the
result return and the commits (``tpz_tree_commit``). ``tpz_tree_pool`` holds
the gather stage, the pool entries and the last returned result, patches the
stale units and chooses the job that goes to a lane register.

The evaluation may also offer a request before the jobs that write its
references have returned. In the request cycle we compare every reference unit
with the jobs in flight. A unit is stale when a non-speculative job of the same
component writes it (the bottom row of the job for a unit read as an above
unit, its right column for a left unit, either one for the corner) into the
map the unit is read from. The final map is written only by copies, and units
spliced from the loop stores are not read from a map, so neither can be stale.
Speculative jobs write no map and are never a source. The job that returns in
the request cycle counts as in flight, because its edges land one cycle too
late for the read.

A request with stale units goes into a pool with its gathered references. For
every stale unit the entry keeps the ID of its writer, and for the corner also
whether it lies on the writer's bottom row or right column. The result taken in
cycle ``t`` is registered with the low three bits of its ``x4`` and ``y4``, and
in ``t + 1`` it replaces every stale unit it writes, in the pool and in the
gather stage alike. An entry whose last stale unit is replaced in ``t + 1``
goes through substitution into its lane register in the same cycle.

Left unit ``j`` takes chunk ``y4 + j - writer y4`` of its writer's right
column, and above unit ``j`` takes chunk ``x4 + j - writer x4`` of its bottom
row, where a chunk is four samples. Every unit of one side that a result writes
has the same offset modulo 8, so each entry rotates the result's two edges once
by its own offsets, and unit ``j`` then takes chunk ``j mod 8`` of the rotated
edge and the corner chunk 7. For example, a 16x16 request at
``(x4, y4) = (4, 8)`` whose left units 2 and 3 wait on an 8x8 block at
``(2, 10)`` rotates that block's right column by 6, so the two units take its
chunks 0 and 1. The rotation costs three mux levels per edge and entry, where
a chunk select for every unit would cost one 8:1 mux per unit.

===============================================  ===========
Step                                             Cycle
===============================================  ===========
last writer's result taken, edges to the maps    ``t``
result registered, stale units replaced,
substitution, job into the lane register         ``t + 1``
job valid on the lane port                       ``t + 2``
===============================================  ===========

One job a cycle goes to a lane register. The oldest pool entry that has no
stale unit left and whose lane register is free goes first, and a gathered
request without stale units goes straight on when no entry is ready. A held
entry therefore never holds up the requests behind it, with two exceptions. A
loop job does not pass an earlier loop job that it splices from, and a
splicing job waits while its source is still offered on a lane port and not
taken, because the lane must take the source first.

===================  =====================================================
Register             Contents
===================  =====================================================
flight table         16 entries under the job ID: CBF index, component,
                     slot, block, loop slot and the speculative flag
gather stage         the request, its ID, its stale units and their writers
pool                 3 entries: the request, its ID, references by unit,
                     avail bits, stale units, their writers and the
                     corner's edge
returned result      ID, low position bits, bottom row and right column of
                     the last result
lane registers       one job per lane
===================  =====================================================

A request is taken only while the pool keeps an entry for it, because its
references are read once. With three entries, two held requests still leave
room for the requests behind them. A lane's ready comes late in the cycle from
tpz_rdo, so the choice of the job and the room for the next request are worked
out for all four values of the two lanes' free bits and selected by the real
ones last. The ready then reaches the request handshake and the edge banks'
read enables through a few gates only. Two jobs in flight must never write the
same unit of one map, because a stale unit remembers one writer.

``tpz_tree_chk`` keeps its own table of the pending edge writes and checks
three rules. A job never reaches its lane register while a result it depends on
is still out (``a_issue_after_writers``). A dependent job goes to its lane
register in the cycle after its last result unless its lane register is held
or another job goes in that cycle (``a_issue_delay``), so the issue delay from
the result to the job on the lane port is 2 cycles. No unit has two writers in
flight (``a_one_writer``). At the end of a run the checker prints how many jobs
waited for a result and the longest issue delay it saw.

Between CUs the checker measures the gap from the last result taken before a
CU enters the evaluation, which the decision of the CU before it needed, to
the first job of the CU offered on a lane port. A fallback CU decides nothing,
so the CU after it is bound like any dependent job, and ``a_cu_gap`` checks a
gap of at most 2 cycles there. The assertion is switched off in the bind file,
because the next CU still enters the evaluation only after the decision of the
one before it. On a fallback CU the last result is summed, the luma reports
its winner, and for an 8x8 CU the chroma pick starts in that cycle. The
evaluation reports the hypothesis one cycle after the pick, the record starts
the finalize and the next CU starts in that cycle, and its luma request goes
to the lane port 3 cycles later. Over the 264 CUs that follow a fallback CU
in ``cycles_guard_noise_depth34`` that takes 17 cycles on average and at most
27 (``make test-top``). The checker prints the gap and the mean cycles from
one CU start to the next at the end of each run.

To meet the bound, the next CU's first request must reach the pool before the
result it waits for, which takes an evaluation that holds a second CU, with
sums and scratch slots of its own, while the first waits for its results.

A copy moves only the bottom row and right column of its region. A later job
reads a decided region only through those units, because any other unit of
the region is either inside the job's CU or later in z-scan order and
unavailable. A copy of any size is therefore one read and one write of the
banks. The bottom-right sample of a unit appears in both of its fields, but a
block or copy writes only the bottom field of its bottom row and the right
field of its right column, so the sample is current in one field only. A flag
per unit and map records which one, and the corner is read from that field.

Each bank has one read port, and the user must keep two rules:

- a copy never comes in the same cycle as a reference request of the same
  component,
- a copy and block edges of the same component never come in one cycle.

Other pairings are free, because every component has its own banks. At the
end of a CTU the final map's bottom row and right column are read in the cycle
after ``store_start``, and the banks hold them while the above line is written
back and the left CTU column is latched. No request or copy may come during
the store, which holds because the store starts once the lanes and commits are
idle.

Units off the CTU come from the above lines (loaded for 128 luma and 64 chroma
samples at CTU start, written back at the end) and from the left CTU's column,
which is taken from the final map at the end of each CTU. The above-left
corner is saved before the store of the CTU overwrites it. When a CU is kept,
its region is copied from its winner's maps into the final map, and its modes
into a 16x16 mode map that gives the most probable modes.

=====================  ==================  ========
Storage                Shape               Bits
=====================  ==================  ========
edge map banks         1r1w 128x40, 64     153,600
edge map corner flags  flops               1,920
edge bank bypass       flops               2,624
luma above line        1rw 256x160         40,960
chroma above lines     1rw 128x160, 2      40,960
left CTU column        flops               1,280
mode map               flops               1,632
final store, list      as above
=====================  ==================  ========

The edge map banks use 80 of their 128 words in luma and 40 in chroma. We
declare 128 words so that each bank takes one regfile macro, because a bank of
80 words would stay in flops.

The final store sets its bank bit with every lane write, so the last commit of
a word decides which bank tpz_out reads.

Cycles
~~~~~~

The table sets the architecture's budget for each depth range and transform
split setting beside what we measure, each with its test. The noise tests code
a 256x128 picture of 10-bit noise at QP 22 at a 200-cycle read latency and 10%
stalls under the reset guard limits of 2,600. The period is the mean over the
picture. Real is the mean of the cycles that ``tpz_tree_chk`` counts from the
first job of a CTU to its last result, and the count is the largest nominal
count of the picture. ``make test-top`` prints all three in each test's log.
The fractal rows code 256x128 of a 256x192 mandelbrot picture at QP 27.

======================  =======  ======  =====  =====  ===================================
Depth range, split      Budget   Period  Real   Count  Test
======================  =======  ======  =====  =====  ===================================
{0,1}, split on         2,200    4,613   4,266  2,432  ``cycles_guard_noise_depth01``
{0,1}, split on         2,200    4,670   4,578  2,432  ``cycles_guard_mandel_depth01``
{0,1}, split on         2,200    4,066   3,763  2,432  ``second_candidate_64x64``
{1,2}, split on         1,984    6,131   5,986  2,564  ``cycles_guard_noise_depth12``
{1,2}, split on         1,984    6,061   5,951  2,564  ``cycles_guard_mandel_depth12``
{1,2}, split on         1,984    4,356   4,282  2,176  ``tu_split_on`` (fractal, QP 27)
{1,2}, split off        1,984    3,057   2,982  1,312  ``tu_split_off`` (fractal, QP 27)
{2,3}, split on         2,600    7,598   7,512  2,590  ``cycles_guard_noise_depth23``
{2,3}, split on         2,600    6,830   6,676  2,600  ``cycles_guard_mandel_depth23``
{3,4}, split on         2,624    4,350   4,295  2,596  ``cycles_guard_noise_depth34``
{3,4}, split on         2,624    4,266   4,282  2,596  ``cycles_guard_mandel_depth34``
reset range, split on   2,900    6,769   5,938  2,432  ``cycles_target_noise_reset``
======================  =======  ======  =====  =====  ===================================

The budgets are the architecture's rows for the worst case of each range
({2,3} held near 2,600 by the guard) and the design period for the reset
range.

The noise test picture is easier than noise in general. ffmpeg's geq filter
gives every slice thread its own random state, starting at 0. The picture
therefore repeats one strip of 14 rows down its height, and its Cb and Cr
planes are equal. The strip height follows the number of slices, which the
picture generator fixes at nine on every machine.
Its CUs never try a transform split in {0,1}, {1,2} and the reset range.
``make perf`` therefore also codes eight 256x128 pictures of seeded 10-bit
noise at the same settings (``noise_seed1`` to ``noise_seed8``, in which every
row seeds geq's random state from the seed, the plane and the row). On them
{0,1}, {1,2} and the reset range try 3 to 12 transform splits per picture.
The {0,1} and {1,2} periods are 4 to 12% longer than on the test picture, and
the other ranges stay within 3% of it:

=============  ========================  ==============  ==============  ========================================
Depth range    Period, mean              Worst period    Real, mean      Tests
=============  ========================  ==============  ==============  ========================================
{0,1}          4,863 to 5,155 (seed 1)   6,132 (seed 5)  4,602 to 4,770  ``cycles_guard_noise_seed*_depth01``
{1,2}          6,381 to 6,553 (seed 1)   7,038 (seed 5)  6,260 to 6,386  ``cycles_guard_noise_seed*_depth12``
{2,3}          7,674 to 7,746 (seed 7)   8,021 (seed 7)  7,579 to 7,657  ``cycles_guard_noise_seed*_depth23``
{3,4}          4,328 to 4,402 (seed 1)   4,537 (seed 5)  4,279 to 4,325  ``cycles_guard_noise_seed*_depth34``
reset range    6,709 to 6,878 (seed 1)   7,789 (seed 5)  6,185 to 6,269  ``cycles_target_noise_seed*_reset``
=============  ========================  ==============  ==============  ========================================

The seed in parentheses names the picture of the highest figure. The worst
period is the longest steady-state period of any CTU over the eight pictures,
and the count is the same as on the test picture in every range. On the
fractal the worst periods are 6,089, 7,419, 7,690 and 5,261 cycles in {0,1},
{1,2}, {2,3} and {3,4}.

On average over each picture the real cycles are 1.6 to 3.0 times the
count, so its check
(``NominalCheck``) stays off. The count charges the schedule of the
specification, and the hardware does not run that schedule yet:

* A CU's unsplit hypotheses are evaluated after its children rather than
  beside them, so the two chains add up where the count takes the longer.
* The chroma of a CU from 16x16 up starts with its luma only where its blocks
  do not depend on the luma winner, and its five candidates go in two groups
  after the luma decision. An 8x8 CU runs its chroma modes from its start, but
  its chroma pick (the comparison and two edge writes) still follows its luma
  decision.
* The next CU enters the evaluation only after the current CU's decision, so
  its first job reaches a lane several times later than the 2 cycles of the
  issue bound allow (see Issue). The walk, the candidate reads and the
  finalize's commits and list are off that path.
* A dependent block on the block path pays ``LaneFirstBeat`` (4 cycles)
  between the accept and its first prediction beat on top of the lane latency
  and the 2-cycle issue. The shortest chain is therefore 34, 70 and 216 cycles
  per 8x8, 16x16 and 32x32 block, against the 30, 66 and 212 of ``c`` in the
  specification.

The {2,3} period of the noise picture rose from 5,806 cycles under the
earlier count, because the reserve lets the transform split trial run in
more CUs while the count charges it beside the children. The rough split
choice leaves the streams of that picture in the two-depth ranges unchanged.
On the fractal it takes many of the shallowest CUs of {0,1}, {1,2} and
{2,3} to their split alone, which saves their unsplit search, and with it
the fractal's periods are 4,670, 6,061 and 6,830 cycles in these ranges,
against 5,440, 6,851 and 7,967 with ``ROUGH_SPLIT`` clear. The reset range
also runs all five depths through tpz_rmd, whose 6,763 cycles per CTU at the
largest caps (see Rough search) hold its period.

Rate tables and configuration
-----------------------------

tpz_ctl presents all ten ring entries and both table banks to every unit on
``tpz_cfg_if``. An entry does not change while it is committed or queued, so
a unit may latch what it needs at any time during the CTU. Every field of
``PIC_SEARCH``, ``ROUGH_SPLIT`` and ``SPLIT_MARGIN`` among them, goes into
the entry with the rest of the shadow set. Only tpz_rmd reads the two rough
split settings, and tpz_tree takes the resulting choice from the candidate
store.

Storage
-------

Every RAM is a ``tpz_ram_1rw`` or ``tpz_ram_1r1w`` wrapper. Simulation and
lint see a behavioural array. Synthesis (``SYNTHESIS`` defined) keeps arrays
of up to 4,096 bits in flops and tiles larger ones with the ASAP7 fakeram
macros, which have one port and no write mask, or with the fakeregfile macros
for two-port arrays. The wrapper registers the tile select for its read
multiplexer and holds the last read word, because a macro's output is not
defined after a cycle without a read and some units rely on the hold.

=========================  ============  =====  ======================  =====
Array                      Shape         Count  Macro                   Tiles
=========================  ============  =====  ======================  =====
fetch source slot          1rw 192x320   5      fakeram7_128x64         10
fetch downsampled slot     1rw 96x160    5      fakeram7_128x64         3
tree luma above line       1rw 256x160   1      fakeram7_256x32         5
tree chroma above lines    1rw 128x160   2      fakeram7_128x64         3
tree edge map bank         1r1w 128x40   64     fakeregfile_128x64      1
final store samples        1rw 384x160   4      fakeram7_128x64         9
final store levels         1rw 384x256   4      fakeram7_128x64         12
decision list              1rw 512x60    2      fakeram7_128x64         4
rmd above line             1r1w 128x320  1      fakeregfile_128x64      5
rmd original beats         1r1w 96x320   1      fakeregfile_128x64      5
candidate store            1r1w 682x20   1      fakeregfile_128x64      6
rdo original cache bank    1r1w 384x40   12     fakeregfile_128x64      3
rdo transposer bank        1r1w 128x64   64     fakeregfile_128x64      1
rdo scratch samples        1r1w 96x160   16     fakeregfile_128x64      3
rdo scratch levels         1r1w 96x256   16     fakeregfile_128x64      4
rdo prediction queue       1r1w 256x320  2      fakeregfile_128x64      10
rdo lane results           1r1w 32x705   2      fakeregfile_32x46       16
=========================  ============  =====  ======================  =====

``make test-ram`` compares every shape's tiled build, with our own cycle models
of the macros, against the behavioural build, and ``make ram-map-check`` has
Yosys confirm that no memory over 4,096 bits is left in the synthesis view.
