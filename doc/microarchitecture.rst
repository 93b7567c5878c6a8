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
``tpz_done_ctu_if``   tree, out        descriptor, final store half, decision list
                                       length, CTU distortion and rate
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
CTU's reads. rmd writes the next CTU into the other half meanwhile.

Lanes
-----

tpz_tree issues jobs to the two lanes of tpz_rdo. A job is one transform block
of one component with one mode: position in 4-sample units of its component
in the CTU, size, mode, ``QpY``, the final store half and the ``4N + 1``
reference samples after substitution, ``refs[0]`` being ``p(-1, 2N - 1)`` and
``refs[4N]`` being ``p(2N - 1, -1)`` in scan order. The lane applies the
smoothing filter itself. A job is issued only when every sample it predicts
from is final.

The result returns the job's ID, ``D``, the rate of its transform block
(coded block flag and levels), the coded block flag, and the bottom row and
right column of the reconstruction for the neighbour buffers of tpz_tree.
Results of one lane return in issue order.

tpz_tree sends a CTU's start to tpz_rdo before any of its jobs, and tpz_rdo
takes the start only when no job is offered on either lane. Luma jobs of a CTU
come in 32x32 quadrant order across both lanes, because the original cache
holds two quadrants and a job for quadrant ``q + 2`` gives up the buffer of
quadrant ``q``. Index 0 of ``bottom`` and ``right`` is the leftmost or top
sample. tpz_rdo returns the slot after the last quadrant of the CTU inside the
picture is read, or at the next CTU start when a quadrant inside the picture
is never used.

When ``write_fs`` is set the lane writes the block's reconstruction and levels
into the final store, one 4x4 block a word. Lane ``L`` writes bank ``L``. Every
write of a job is done before its result is handed over, so a CTU is complete
in the store once its last result is in.

Final store
-----------

The final store in tpz_tree has two halves, one written by the lanes while
tpz_out reads the other. Each half has two banks, one per lane, of 384 words:
luma 4x4 block ``(bx, by)`` at ``16 * by + bx``, Cb at ``256 + 8 * by + bx``
and Cr at ``320 + 8 * by + bx``. A word holds 16 samples and 16 levels in
raster order within the 4x4 block. A bank bit per 4x4 block and component says
which bank holds the final data, so a decision flips bits instead of copying
data.

Beside it the decision list holds the CU and transform-tree entries of the CTU
in coding order (``dl_entry_t``), from which tpz_out builds the syntax packet.
tpz_out reads the store through the bank bits, so it asks for an address and
gets the final word. It releases the half with one pulse after the last read
of both packets, and halves are released in the order they were handed over.

Rate tables and configuration
-----------------------------

tpz_ctl presents all ten ring entries and both table banks to every unit on
``tpz_cfg_if``. An entry does not change while it is committed or queued, so
a unit may latch what it needs at any time during the CTU.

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
final store samples        1rw 384x160   4      fakeram7_128x64         9
final store levels         1rw 384x256   4      fakeram7_128x64         12
decision list              1rw 512x60    2      fakeram7_128x64         4
rmd above line             1r1w 128x320  1      fakeregfile_128x64      5
candidate store            1r1w 682x20   1      fakeregfile_128x64      6
rdo original cache bank    1r1w 128x80   8      fakeregfile_128x64      2
rdo prediction delay       1r1w 64x320   2      fakeregfile_64x64       5
rdo lane results           1r1w 32x705   2      fakeregfile_32x46       16
rdo level delay            1r1w 16x256   2      flops                   
=========================  ============  =====  ======================  =====

``make test-ram`` compares every shape's tiled build, with our own cycle models
of the macros, against the behavioural build, and ``make ram-map-check`` has
Yosys confirm that no memory over 4,096 bits is left in the synthesis view.
