Thame-CTP interface
===================

Thame-CTP receives calibrated-to-be hit records from 62 crystal links and 3
hodoscope links, finds 3x3 space-time clusters in every 4 ns frame, forms
trigger decisions, and sends one 32-bit trigger word per frame to the trigger
supervisor at a fixed programmed latency. Every cluster and every trigger
decision is kept in a record ring, from which an L1 accept extracts a window of
frames onto a 64-bit AXI4-Stream port. Software configures the block through an
APB4 slave.

This document specifies what you see at the ports and in the registers. The
figures are given for the large build. The small and formal builds change only
the sizes in the build table.

Builds
------

.. list-table::
   :header-rows: 1

   * - Constant
     - Large
     - Small
     - Formal
   * - Columns x rows (``COLS`` x ``ROWS``)
     - 62 x 16
     - 24 x 8
     - 4 x 4
   * - Crystal links (``NUM_XLINKS``)
     - 62
     - 12
     - 1
   * - Hodoscope tiles per layer and half (``TILES``)
     - 12
     - 5
     - 2
   * - Hodoscope links (``NUM_HLINKS``)
     - 3
     - 2
     - 1
   * - Singles instances (``NUM_SINGLES``)
     - 4
     - 2
     - 1
   * - Link buffer, records
     - 128
     - 128
     - 8
   * - Trigger ring, frames
     - 1,024
     - 1,024
     - 8
   * - Frame index, frames (``INDEX_FRAMES``)
     - 2,048
     - 2,048
     - 8
   * - Record ring, words (``RING_WORDS``)
     - 65,536
     - 32,768
     - 64
   * - L1 accept queue (``L1A_DEPTH``)
     - 16
     - 16
     - 2
   * - LATENCY range, frames
     - 16 to 1,024
     - 16 to 1,024
     - 4 to 8

The build is selected by the define ``TCT_BUILD_SMALL`` or ``TCT_BUILD_FORMAL``
and is large when neither is set. The constants live in ``rtl/tct_pkg.sv``.

Geometry
~~~~~~~~

A crystal has a column ``col`` (0 to ``COLS``-1) and a row ``row`` (0 to
``ROWS``-1), and its index is ``col * ROWS + row``. Rows 0 to ``ROWS/2``-1 form
the bottom half and the rest the top half. The beam gap lies between the halves,
so no cluster window crosses it. Crystal link ``l`` carries crystals ``16*l``
to ``16*l+15`` as channels 0 to 15.

The signed cluster coordinate X is ``col - COLS/2`` for ``col < COLS/2`` and
``col - COLS/2 + 1`` otherwise (-31 to 31 without zero in the large build). Y is
``row - ROWS/2`` in the bottom half and ``row - ROWS/2 + 1`` in the top half.
Records hold ``row - ROWS/2`` in a 4-bit two's complement field, which is Y for
the bottom half and Y-1 for the top half.

Hodoscope tile ``t`` of layer ``L`` (0 or 1) in half ``h`` (0 bottom, 1 top) has
index ``(2*h + L) * TILES + t``. Hodoscope link ``j`` carries tiles ``16*j`` to
``16*j+15`` as channels 0 to 15. Channels beyond the last tile must be switched
off in the calibration table.

Clock, reset and frames
-----------------------

The block has one clock (500 MHz in the reference flow) and one synchronous
active-low reset ``i_rst_n``. A frame is two cycles. Phase 0 is the first cycle
of a frame and phase 1 the second.

The block keeps a 16-bit frame counter. After reset it is not synchronized, and
it waits for the frame sync input. The supervisor asserts ``i_sync_valid`` for
one cycle with the system frame number in ``i_sync_frame``. That cycle is phase 0
of frame ``S = i_sync_frame``, and the counter then follows the system numbering.
A later sync pulse is only compared with the counter. A pulse whose number or
phase differs is counted (``SYNC_MISMATCH``) and sets ``SYNC_STATUS.MISMATCH``,
and the counter is left unchanged. Only a reset of the block lets it take a new
sync number.

Release
~~~~~~~

Alignment is driven by time. Frame ``R`` is released in phase 0 of counter value
``R + ALIGN_DELAY``. At its release the energies of every link for that frame are
taken at once, and the frame moves on to cluster finding. The first released
frame is ``S``. Frames before ``S`` are never released, and records for them are
late. When a commit lowers ``ALIGN_DELAY``, the frames that the jump passes are
never released and have no trigger word and no records. A released frame whose
frame ``F + 4`` was passed over is not evaluated for clusters, so its word has no
singles bits and it has no records. The frames released in the 14 frames after
the jump can lose records that were still waiting in a link buffer. When a commit
raises ``ALIGN_DELAY``, releases pause until the counter has caught up.
``ALIGN_DELAY`` is 8 to 88.

In this document ``R`` is the oldest frame not yet released. A record for a frame
below ``R`` is late.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_sync_valid``
     - in
     - 1
     - Frame sync pulse, marks phase 0 of frame ``i_sync_frame``
   * - ``i_sync_frame``
     - in
     - 16
     - System frame number
   * - ``i_link_valid``
     - in
     - ``NUM_LINKS``
     - One record per link and cycle; links ``0 .. NUM_XLINKS-1`` are crystal links, the rest hodoscope links
   * - ``i_link_data``
     - in
     - ``NUM_LINKS`` x 32
     - Link records
   * - ``o_trig_valid``
     - out
     - 1
     - Trigger word transfer, one cycle
   * - ``o_trig_word``
     - out
     - 32
     - Trigger bits
   * - ``o_trig_frame``
     - out
     - 16
     - Frame of the word
   * - ``o_trig_late``
     - out
     - 1
     - Word left after its programmed time
   * - ``i_l1a_valid``
     - in
     - 1
     - L1 accept, one cycle
   * - ``i_l1a_frame``
     - in
     - 16
     - Frame of the accept
   * - ``o_busy``
     - out
     - 1
     - L1 accept queue nearly full
   * - ``o_axis_tvalid``
     - out
     - 1
     - AXI4-Stream valid
   * - ``o_axis_tdata``
     - out
     - 64
     - Event word
   * - ``o_axis_tlast``
     - out
     - 1
     - Last word of an event (the trailer)
   * - ``i_axis_tready``
     - in
     - 1
     - AXI4-Stream ready
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``i_paddr``
     - in
     - 16
     - APB4 byte address
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data
   * - ``o_pready``
     - out
     - 1
     - APB4 ready
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, active high

Link records
------------

A link record is 32 bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:24
     - ``FRAME``
     - Frame number modulo 256
   * - 23:21
     - ``KIND``
     - 0 hit, 1 empty, 2 aux, 3 sync, 4 to 7 reserved
   * - 20
     - ``LAST``
     - Final record of the frame on this link
   * - 19:16
     - ``CHANNEL``
     - Channel on the link
   * - 15:0
     - ``VALUE``
     - Raw pulse integral (hit), raw amplitude (aux), full frame number (sync)

A front end sends the records of each frame in order and sets ``LAST`` on the
final record of the frame. A frame without hits is sent as one empty record with
``LAST`` set, so every frame appears on every link. Aux records are sent on
hodoscope links only, with channel 0 for the LED line, 1 for cosmic top and 2 for
cosmic bottom. A sync record holds in ``VALUE`` the full 16-bit number of the
next frame that the link will send, with ``FRAME`` equal to its low eight bits,
``LAST`` clear and ``CHANNEL`` 0. It belongs to no frame. A front end sends a
sync record before its first frame and may repeat it between frames.

Link lock
~~~~~~~~~

Each link extends the 8-bit frame numbers of its records to 16 bits from its own
sequence, so a link that falls far behind can never be merged into a frame 256
later. After reset a link is unlocked. An unlocked link drops every record but a
sync record and counts it as ``UNLOCKED``. Until the block has taken its frame
sync, every record, sync records included, is dropped and counted as
``UNLOCKED``. A sync record for frame ``N`` locks the link, and ``N`` is then the
next frame expected. A sync record on a locked link that announces a frame other
than ``cur + 1`` is counted as ``PROTOCOL`` and relocks the link at ``N``.

On a locked link let ``cur`` be the frame of the last record that was not a
duplicate, whatever happened to it afterwards.
A record with 8-bit frame ``f`` has the signed step ``d = f - cur`` modulo 256,
in the range -128 to 127, and the extended frame ``cur + d``. A record with
``d < 0``, or with ``d = 0`` after the last record of ``cur``, is a duplicate.
A record whose extended frame lies more than 128 frames below ``R`` unlocks the
link and is counted as late. The link then waits for a sync record.

Classification
~~~~~~~~~~~~~~

Every record that is not dropped earlier enters the link buffer of 128 records.
The reader takes one record per cycle from the buffer for frames in the staging
window ``[R, R+14)``. A record for a later frame waits in the buffer. A hit
record is calibrated and stored in the staging slot of its frame.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Counter
   * - Record for a frame below ``R``, found on arrival, when read from the buffer or when stored
     - Dropped
     - ``LATE``
   * - Record arriving while the link is unlocked
     - Dropped
     - ``UNLOCKED``
   * - Step ``d < 0``, or ``d = 0`` after the last record of the frame
     - Dropped
     - ``DUPLICATE``
   * - Second hit on one channel in one frame, or second aux record on one line
     - Dropped, the first is kept
     - ``DUPLICATE``
   * - Reserved kind, aux on a crystal link, aux channel above 2, empty without ``LAST``, hit on a switched-off channel, extended frame 128 or more above ``R``
     - Dropped
     - ``PROTOCOL``
   * - Record arriving at a full buffer
     - Dropped, frames marked
     - ``OVERFLOW``
   * - Frame released with no record of it at the staging write before the release
     - Frame marked
     - ``MISSING``
   * - Frame released with records at the staging write but without its last record
     - Frame marked
     - ``INCOMPLETE``

The checks on arrival drop a record before it enters the buffer. They are made
in this order, and the first that applies decides: unlocked, more than 128 frames
below ``R`` (late, and the link unlocks), duplicate by step, below ``R`` (late),
128 or more above ``R`` (protocol), full buffer (overflow). A record dropped as a
duplicate or as 128 or more above ``R`` changes neither ``cur`` nor the closed
state of its frame. Every other record
enters the buffer and takes a place in it, and the remaining checks are made when
it is read. A record dropped there (reserved kind, aux on a crystal link, aux
channel above 2, empty without ``LAST``, switched-off channel, second hit or aux)
still closes its frame when it carries ``LAST``. Overflow marks
a range of frames. The range opens at the frame of the first record dropped at a
full buffer, grows to the frame of every later record dropped at a full buffer, and closes once
its last frame has been released. Every frame in the range is marked for the
link.

A frame released with any mark from any link carries the alignment-error flag.
Clusters and trigger records of that frame carry it into the readout. A late
record is never stored in another frame. Its own frame was already marked missing
or incomplete at its release, unless the frame was never released or the link was
relocked to an earlier frame. Each counter is 32 bits per link and wraps.

Link latency
~~~~~~~~~~~~

A link's records for frame ``F`` must arrive no earlier than counter value
``F + ALIGN_DELAY - 75``, so at most 64 frames wait in the buffer at the full
link rate of one record per cycle. They must arrive early enough to be stored
before frame ``F`` is released. A record passes from the link port to the
staging slot in at most 12 cycles when the buffer holds no earlier record. A
frame spends 28 cycles in the staging window, so a frame of 16 hits, or of 16
tiles and 3 aux records on a hodoscope link, whose records are all in the buffer
when the frame enters the window, meets its release.

Note that records are read from the buffer in order. When two consecutive frames
on one link each carry 16 hits, the second frame can only start to be read after
the first, and its last records miss its release. The staging window, not the
buffer depth, therefore limits the burst that one link can carry.

Calibration
~~~~~~~~~~~

The calibrated energy in MeV of a hit with raw integral ``raw`` on a channel with
pedestal ``ped`` (per sample, 4 fractional bits), gain ``gain`` (MeV per count,
12 fractional bits) and the global sample count ``NSAMPLES`` is

``E = clamp(round((16*raw - ped*NSAMPLES) * gain / 65536), 1, 8191)``

where the difference and the product are exact signed integers and ``round``
rounds to nearest with ties to even. The result is therefore correctly rounded
for every input. Energy 0 means no hit. Hodoscope tiles are calibrated in the
same way. Aux records are not calibrated, and the released value of an aux line
is the largest raw amplitude received for it in the frame over all hodoscope
links.

A calibration table entry is 32 bits.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31
     - ``ENABLE``
     - Channel switched on, reset value 0
   * - 30:16
     - ``GAIN``
     - Unsigned, 3 integer and 12 fractional bits
   * - 15:0
     - ``PEDESTAL``
     - Unsigned, 12 integer and 4 fractional bits

Entry ``16*link + channel`` belongs to channel ``channel`` of link ``link``. Only
the enable bits are reset. Software must write every entry it switches on. The
reset configuration has every channel switched off, so no hit is stored before
the first commit after the frame sync.

Clusters
--------

Candidate frame ``t`` is evaluated when frame ``t+4`` is released. The hit
window ``K`` (``HIT_WINDOW``, 0 to 4, values above 4 act as 4) limits the frames
taken into account to ``[t-K, t+K]``. Frames that were never released count as
frames without hits.

Hits are ordered by a key. The larger energy wins, on equal energy the earlier
frame wins, and on equal frame the lower crystal index wins. For every crystal,
its best hit is its hit with the largest key within the window. Crystal ``c`` is
a seed in frame ``t`` when its energy in frame ``t`` is at or above
``SEED_THRESHOLD`` and that hit has the largest key among every hit of the 3x3
crystals around ``c`` within the window. Crystals beyond an array edge or across
the beam gap count as empty. Because the key is a strict order, equal neighbours
give exactly one seed, and no two seeds of frames at most ``K`` apart lie within
each other's 3x3 window.

The cluster energy ``E`` is the 17-bit sum of the best-hit energies of the nine
crystals. The hit count ``N`` is the number of the nine crystals with a hit in
the window. The cluster carries the alignment-error flag when any frame of
``[t-K, t+K]`` carries it.

Per half and frame, the first four seeds in ascending crystal index become
clusters 0 to 3. Further seeds are counted exactly by number in the compact
overflow counter of their half, and the clusters of that half and frame carry the
overflow flag.

Trigger sources
---------------

.. list-table::
   :header-rows: 1

   * - Source
     - Index
     - State in this release
   * - Singles instance ``i``, top half
     - ``i`` (0 to 3)
     - Built
   * - Singles instance ``i``, bottom half
     - ``4 + i``
     - Built
   * - Pair instance ``i``
     - ``8 + i``
     - Not built, reads 0
   * - LED
     - 12
     - Not built, reads 0
   * - Cosmic
     - 13
     - Not built, reads 0
   * - Hodoscope
     - 14
     - Not built, reads 0
   * - Pulser
     - 15
     - Not built, reads 0
   * - Multiplicity
     - 16
     - Not built, reads 0

Sources of instances that a build does not have read 0.

Singles
~~~~~~~

A singles instance has one parameter set for its top and bottom copies. For every
cluster of its half the instance forms these decisions.

.. list-table::
   :header-rows: 1

   * - Cut
     - Decision
     - Enable
   * - 1
     - ``EMIN <= E``, ``E <= EMAX`` and ``N >= NMIN``
     - Always on
   * - 2
     - ``X >= XMIN``
     - ``XMIN_EN``
   * - 3
     - ``E >= P(X) / 65536`` with ``P(x) = C0 + C1*x + C2*x^2 + C3*x^3``
     - ``PDE_EN``
   * - 4
     - Hodoscope layer 1 hit
     - ``L1_EN``
   * - 5
     - Hodoscope layer 2 hit
     - ``L2_EN``
   * - 6
     - Layers 1 and 2 matched
     - ``L1L2_EN``
   * - 7
     - Layers 1, 2 and cluster X matched
     - ``L1L2X_EN``

The coefficients are 32-bit signed integers in units of 2^-16 MeV, and cut 3 is
exact in rational arithmetic. ``E`` is the full 17-bit sum. The hodoscope unit is
not built in this release, so decisions 4 to 7 are 0 and enabling one of them
stops the instance from firing. An enabled instance fires in a half and frame
when any cluster passes cut 1 and every enabled cut. It then writes one record
with every decision of the first passing cluster in cluster order.

Trigger word
------------

The trigger word of frame ``F`` has 32 bits. Bit ``b`` is source ``MAP[b]`` of
frame ``F``, or 0 when ``MAP[b]`` is 17 or more. Each bit then passes a prescaler
with a 16-bit factor ``P``. With ``P = 0`` the bit is always 0. Otherwise the
prescaler counts the frames in which the mapped source is 1, and the bit is 1 in
every ``P``-th of them, starting with the ``P``-th after reset or after the
last commit. Every commit clears every prescaler count at frame ``C``.

The word of frame ``F`` is ready at the end of counter frame
``F + ALIGN_DELAY + 30``, which is 60 cycles after frame ``F`` is released and 52
cycles after frame ``F+4`` is released. When ``LATENCY >= ALIGN_DELAY + 31`` the
word leaves in phase 0 of counter frame ``F + LATENCY``. Otherwise it leaves in
phase 1 of counter frame ``F + ALIGN_DELAY + 31`` with ``o_trig_late`` set, and
is counted as late. With ``ALIGN_DELAY`` at most 88 and ``LATENCY`` at least 128,
no word is late. ``LATENCY`` takes 16 to 1,024, and values below 128 are for
tests. Late words are counted when they leave.

A commit that changes ``LATENCY`` applies the new value to the words of frames
``C`` and later. One word can leave per frame, so when the value is lowered, the
words of frames before ``C`` that are due at or after counter frame
``C + LATENCY`` are dropped and not counted. When it is raised, no on-time word
leaves in the counter frames between.

A word leaves only while ``CTRL.TRIG_OUT_EN`` is 1 in that cycle. Every released
frame has a word, and frames before the first released frame have none. Two
32-bit scalers per bit count the frames with the mapped source set (before the
prescaler) and the words with the bit set (after it), whether or not the word
leaves.

Records
-------

Every record is one 64-bit word. The layouts follow the trigger data banks of the
reference document *HPS Trigger Readiness*, section "Trigger Data Banks", placed
in the upper half of the word. ``T`` is the frame number modulo 1,024.

Cluster record:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D2
   * - 54:42
     - ``E``, saturated at 8191
   * - 41:38
     - Y field (``row - ROWS/2``)
   * - 37:32
     - X, signed
   * - 31
     - Alignment error
   * - 30
     - Compact overflow in this half and frame
   * - 29:14
     - Frame number
   * - 13:10
     - ``N``
   * - 9:0
     - ``T``

Singles record:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D3
   * - 54:52
     - Instance
   * - 51
     - Top half
   * - 50
     - Decision 7 (``H_L1L2X_GEOM_PASS``)
   * - 49
     - Decision 6 (``H_L1L2_GEOM_PASS``)
   * - 48
     - Decision 5 (``H_L2_PASS``)
   * - 47
     - Decision 4 (``H_L1_PASS``)
   * - 46
     - Decision 3 (``PDE_PASS``)
   * - 45
     - Decision 2 (``MINX_PASS``)
   * - 44
     - ``NMIN_PASS``
   * - 43
     - ``EMAX_PASS``
   * - 42
     - ``EMIN_PASS``
   * - 41:32
     - ``T``
   * - 31
     - Alignment error
   * - 17:16
     - Cluster index of the decisions
   * - 15:0
     - Frame number

Unused bits are 0. Types 0x0D4 (pair), 0x0D5 (calibration) and 0x0D6
(multiplicity) are reserved for the units not built in this release.

The records of one frame are written together into the record ring, in this
order: top clusters 0 to 3, bottom clusters 0 to 3, then for each singles
instance in turn its top and its bottom record. A frame has at most 22 words
in the large build.

Readout
-------

The record ring holds ``RING_WORDS`` words and the frame index the start of each
of the last ``INDEX_FRAMES`` frames written. The records of frame ``F`` are
written a fixed few cycles after frame ``F + 30`` is released. Frames that were
never released are never written, and a window frame that was never written is
not available. The readout takes ``BEFORE``, ``AFTER`` and ``WORD_LIMIT`` from a
commit with the write of frame ``C``, and an accept uses the values in force when
its event starts.

An L1 accept for frame ``F`` enters a queue of ``L1A_DEPTH`` entries. An accept
that finds the queue full is dropped and counted, and the next event sent carries
the ``L1A_DROPPED`` flag. ``o_busy`` is asserted while ``L1A_DEPTH - 4`` or more
accepts wait in the queue (1 or more in the formal build). The accept whose event
is being sent no longer counts. Accepts are
served in arrival order, each once the records of frame ``F + AFTER`` have been
written. An accept must arrive no later than counter frame
``F + LATENCY + 512``.

An event contains these words in order:

1. The header.
2. Every record of frames ``F - BEFORE`` to ``F + AFTER``, in ring order, up to
   ``WORD_LIMIT`` records.
3. ``MASK_WORDS`` mask words (21 in the large build).
4. The trailer, with ``o_axis_tlast`` set.

.. list-table:: Header
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D0
   * - 54
     - ``L1A_DROPPED``, an accept was dropped since the previous event
   * - 47:32
     - Event number, counting from 0 after reset, modulo 2^16
   * - 31:16
     - ``F``
   * - 15:8
     - ``BEFORE``
   * - 7:0
     - ``AFTER``

Mask word ``w`` covers crystal links ``3w``, ``3w+1`` and ``3w+2``. Bits 63:55
hold type 0x0D7, bits 54:48 the link ``3w``, and bits 15:0, 31:16 and 47:32 the
channel masks of the three links in that order. Links beyond the last crystal
link read 0. The mask is the union, over every cluster record sent in the event,
of the 5x5 crystals centred on the cluster's seed, cut at the array edges and at
the beam gap.

.. list-table:: Trailer
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D1
   * - 54
     - ``TRUNC_LIMIT``, records beyond ``WORD_LIMIT`` were not sent
   * - 53
     - ``DATA_LOST``, part of the window was not available
   * - 52
     - ``L1A_DROPPED``, as in the header
   * - 31:16
     - ``F``
   * - 15:0
     - Word count of the event, header and trailer included

A window frame is available when it was written since reset and neither its index
entry nor any of its words has been overwritten. The readout checks every word
against the writer's position as it reads it. A frame or word that is not
available is left out and sets ``DATA_LOST``, so a word from a later frame is
never sent in place of the original. The writer never waits for the reader, and
backpressure on the stream never delays the trigger path. An accept whose window
left the index while it waited in the queue is sent as an event without records
and with ``DATA_LOST`` set. Near the limit of the index and the ring, the exact
frame at which data counts as lost depends on the reader's timing. Tests must
accept either the complete frame or ``DATA_LOST``, but never a wrong word.

Configuration
-------------

Registers
~~~~~~~~~

Every register is 32 bits at a word-aligned byte address. Fields not listed read
0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x54435450
     - Block identifier
   * - 0x0004
     - ``BUILD``
     - RO
     - build
     - [7:0] ``COLS``, [15:8] ``ROWS``, [19:16] ``NUM_SINGLES``, [23:20] ``NUM_PAIRS``, [31:24] ``NUM_LINKS``
   * - 0x0008
     - ``CTRL``
     - RW
     - 0
     - [0] ``TRIG_OUT_EN``, takes effect at once
   * - 0x000C
     - ``COMMIT``
     - WO
     - 
     - Writing 1 to [0] requests a commit
   * - 0x0010
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [0] ``PENDING``, [1] ``REFUSED`` (last request refused), [31:16] commit frame ``C``
   * - 0x0014
     - ``FRAME``
     - RO
     - 0
     - [15:0] frame counter, [31:16] ``R``
   * - 0x0018
     - ``SYNC_STATUS``
     - RO
     - 0
     - [0] ``SYNCED``, [1] ``MISMATCH`` (sticky until reset), [31:16] ``S``
   * - 0x001C
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Sticky events, see below
   * - 0x0020
     - ``IRQ_MASK``
     - RW
     - 0
     - Same bits, 1 enables the interrupt
   * - 0x0024
     - ``MON_CTRL``
     - WO
     - 
     - [0] ``SNAPSHOT``, [1] ``CLEAR``
   * - 0x0040 + 4k
     - ``LINK_LOCKED``
     - RO
     - 0
     - Bit ``l`` of word ``k`` is link ``32k + l`` locked
   * - 0x1000
     - ``ALIGN_DELAY``
     - RW, shadow
     - 48
     - [6:0], 8 to 88
   * - 0x1004
     - ``LATENCY``
     - RW, shadow
     - 256
     - [10:0], frames
   * - 0x1008
     - ``NSAMPLES``
     - RW, shadow
     - 1
     - [6:0]
   * - 0x100C
     - ``SEED_THRESHOLD``
     - RW, shadow
     - 100
     - [12:0], MeV
   * - 0x1010
     - ``HIT_WINDOW``
     - RW, shadow
     - 4
     - [2:0], ``K`` in frames
   * - 0x1020
     - ``RO_BEFORE``
     - RW, shadow
     - 2
     - [4:0], frames
   * - 0x1024
     - ``RO_AFTER``
     - RW, shadow
     - 2
     - [4:0], frames
   * - 0x1028
     - ``RO_WORD_LIMIT``
     - RW, shadow
     - 4095
     - [11:0], records per event
   * - 0x1100 + 0x40i
     - ``SINGLE_CTRL``
     - RW, shadow
     - 0
     - [0] ``EN``, [1] ``XMIN_EN``, [2] ``PDE_EN``, [3] ``L1_EN``, [4] ``L2_EN``, [5] ``L1L2_EN``, [6] ``L1L2X_EN``
   * - 0x1104 + 0x40i
     - ``SINGLE_EMIN``
     - RW, shadow
     - 0
     - [16:0], MeV
   * - 0x1108 + 0x40i
     - ``SINGLE_EMAX``
     - RW, shadow
     - 0x1FFFF
     - [16:0], MeV
   * - 0x110C + 0x40i
     - ``SINGLE_NMIN``
     - RW, shadow
     - 0
     - [3:0]
   * - 0x1110 + 0x40i
     - ``SINGLE_XMIN``
     - RW, shadow
     - 0x20
     - [5:0], signed
   * - 0x1114 + 0x40i + 4n
     - ``SINGLE_PDE_C<n>``
     - RW, shadow
     - 0
     - [31:0], signed, 2^-16 MeV
   * - 0x1400 + 4b
     - ``TRIG_MAP``
     - RW, shadow
     - 31
     - [4:0], source of output bit ``b``
   * - 0x1480 + 4b
     - ``PRESCALE``
     - RW, shadow
     - 0
     - [15:0], factor of output bit ``b``
   * - 0x4000 + 4e
     - ``CAL_TABLE``
     - RW, shadow
     - enable 0
     - Calibration entry ``e``, 0 to ``NUM_LINKS*16-1``
   * - 0x8000 + 0x20l + 4k
     - ``LINK_COUNT``
     - RO
     - 0
     - Counter ``k`` of link ``l``: 0 late, 1 missing, 2 duplicate, 3 incomplete, 4 protocol, 5 overflow, 6 unlocked
   * - 0x9000 + 4b
     - ``TRIG_RAW_COUNT``
     - RO
     - 0
     - Frames with the source of bit ``b`` set
   * - 0x9080 + 4b
     - ``TRIG_OUT_COUNT``
     - RO
     - 0
     - Words with bit ``b`` set after prescale
   * - 0x9100
     - ``TRIG_LATE_COUNT``
     - RO
     - 0
     - Late words
   * - 0x9104
     - ``TRIG_SENT_COUNT``
     - RO
     - 0
     - Words sent on the port
   * - 0x9200, 0x9204
     - ``OVERFLOW_COUNT``
     - RO
     - 0
     - Seeds beyond four, bottom and top half
   * - 0x9208
     - ``OVERFLOW_FRAMES``
     - RO
     - 0
     - Half-frames with seeds beyond four
   * - 0x9300
     - ``EVENT_COUNT``
     - RO
     - 0
     - Events sent
   * - 0x9304
     - ``L1A_DROP_COUNT``
     - RO
     - 0
     - Accepts dropped at a full queue
   * - 0x9308
     - ``TRUNC_COUNT``
     - RO
     - 0
     - Events with ``TRUNC_LIMIT`` or ``DATA_LOST``
   * - 0x9400
     - ``SYNC_MISMATCH``
     - RO
     - 0
     - Sync pulses that disagreed with the counter
   * - 0x9404
     - ``RELEASED_COUNT``
     - RO
     - 0
     - Frames released
   * - 0x9408
     - ``ALIGN_ERROR_COUNT``
     - RO
     - 0
     - Frames released with the alignment-error flag

Out-of-range values are stored as written. ``HIT_WINDOW`` above 4 acts as 4.
``SINGLE_XMIN`` resets to -32, so cut 2 passes every cluster until it is set.

Interrupt status bits: [0] commit done, [1] commit refused, [2] sync mismatch,
[3] frame released with alignment error, [4] compact overflow, [5] late trigger
word, [6] L1 accept dropped, [7] event truncated. ``o_irq`` is the OR of
``IRQ_STATUS & IRQ_MASK``.

APB transfers
~~~~~~~~~~~~~

Every transfer completes in its access phase, without wait states. A read
returns the value that the register or counter held in the setup cycle. A write
takes effect at the end of the access cycle, and its checks use the state of that
cycle. A transfer
completes with ``PSLVERR`` and changes nothing in these cases:

- an access to an address not in the map, or not word-aligned,
- a write to a read-only register,
- a write with ``PSTRB`` other than 0xF,
- a write to a shadow register or table entry while a commit is pending,
- a write of 1 to ``COMMIT`` while a commit is pending.

Reads of write-only registers return 0 without error. Table reads return the
shadow copy.

Commit
~~~~~~

Shadow registers and tables hold what software writes. The logic uses active
copies. Writing 1 to ``COMMIT`` picks the commit frame ``C = R + 48`` and sets
``PENDING``. Every unit copies the shadow to its active configuration at the
start of its own processing of frame ``C``, so every frame is processed entirely
under one configuration. When a lowered ``ALIGN_DELAY`` skips frame ``C``, a unit
switches at the first frame after ``C`` that it processes. In a link reader, a
record of frame ``C`` or later that is read before frame ``C`` is released uses
the new calibration table, and every other record the table in force before the
commit. The new table is in force for every record from the release of frame
``C`` on.
``PENDING`` clears at the 32nd release after the first release of frame ``C``
or later, which is the release of frame ``C + 32`` unless a lowered
``ALIGN_DELAY`` skipped frames, and the commit-done interrupt bit is set.

``ALIGN_DELAY`` and ``LATENCY`` are run constants. A commit request while
``CTRL.TRIG_OUT_EN`` is 1, whose shadow value of either differs from its active
value, is refused. A commit request before the block has taken its frame sync is
refused too. ``REFUSED`` and the commit-refused interrupt bit are set, and
nothing changes. A new ``ALIGN_DELAY`` takes effect from the release after
frame ``C``, and a new ``LATENCY`` for the words of frames ``C`` and later.

Monitoring
~~~~~~~~~~

Every counter is 32 bits, wraps, and counts every event, several in one cycle
where they coincide. Counter reads return the snapshot copy. Writing
``MON_CTRL.SNAPSHOT`` copies every counter at the next phase 0, and
``MON_CTRL.CLEAR`` clears every counter then. With both bits set, the snapshot
takes the values before the clear. Events of the cycle in which the clear takes
effect are counted after it.

Reset
-----

.. list-table::
   :header-rows: 1

   * - Port
     - In reset
     - First cycle after reset
   * - Links
     - Records ignored and not counted
     - Accepted and counted as unlocked until sync
   * - ``i_sync_valid``
     - Ignored
     - Taken
   * - APB
     - ``o_pready`` low
     - Accepts a transfer
   * - Trigger word port
     - ``o_trig_valid`` low
     - No word until frame ``S + LATENCY``
   * - L1 accept
     - Ignored, ``o_busy`` low
     - Accepted
   * - AXI4-Stream
     - ``o_axis_tvalid`` low
     - No event until an accept is served
   * - ``o_irq``
     - Low
     - Low

Reset clears the frame counter, the sync, the link locks, every counter, the
queues, the ring pointers, and the shadow and active configuration, which take
the reset values of the register table. Table data other than the enable bits is
not reset. The ring contents are not reset, but nothing written before a reset is
ever sent after it.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A link record for frame ``R`` in the cycle of its release
     - Late
   * - ``COMMIT`` written in the cycle in which ``PENDING`` clears
     - Refused with ``PSLVERR``, because the write sees ``PENDING`` of its own cycle
   * - ``MON_CTRL.CLEAR`` and counter events in the same cycle
     - The events of that cycle count after the clear
   * - ``IRQ_STATUS`` write of 1 and a new event on the same bit in one cycle
     - The bit stays set
   * - L1 accept at a full queue in the cycle an entry leaves
     - Dropped
   * - Sync pulse and reset
     - Reset wins
   * - Table write and calibration of a hit on the same entry
     - The hit uses the active copy, and the write goes to the shadow copy
   * - ``CTRL.TRIG_OUT_EN`` cleared in the cycle a word leaves
     - The word follows ``TRIG_OUT_EN`` of its own cycle

Not built in this release
-------------------------

The position, hodoscope, pair and multiplicity-and-calibration units are not in
this release. Their trigger sources read 0, no pair, multiplicity or calibration
records are written, and the histograms are absent.
