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
   * - Pair instances (``NUM_PAIRS``)
     - 4
     - 2
     - 1
   * - Link buffer, entries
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
   * - Record ring row, words (``ROW_WORDS``)
     - 40
     - 32
     - 32
   * - Record ring, words (``RING_WORDS``)
     - 81,920
     - 65,536
     - 256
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

The block keeps a 16-bit frame counter. After reset it counts frames from 0 but
is not synchronized, and it waits for the frame sync input. The supervisor
asserts ``i_sync_valid`` for one cycle with the system frame number in
``i_sync_frame``. That cycle is phase 0
of frame ``S = i_sync_frame``, and the counter then follows the system numbering.
The pulse is registered at the port, so the block has taken its sync from the
next cycle on, which is phase 1 of ``S``. A read of ``FRAME`` or ``SYNC_STATUS``
set up in the pulse cycle returns the state before the sync, and one set up in
the next cycle or later returns ``SYNCED`` set, ``S`` and the counter at ``S``
or later. A ``COMMIT`` write whose access phase is the pulse cycle or earlier is
refused as a request before sync. One set up in the pulse cycle or the next is
taken with ``C = S + 72``, because ``R`` is ``S`` until the first release.
A later sync pulse is only compared with the counter. A pulse whose number or
phase differs is counted (``SYNC_MISMATCH``) and sets ``SYNC_STATUS.MISMATCH``,
and the counter is left unchanged. Only a reset of the block lets it take a new
sync number.

Release
~~~~~~~

Alignment is driven by time. Frame ``R`` is released in phase 0 of counter value
``R + ALIGN_DELAY``, and this document calls that cycle ``T_R``. At its release
every link reads the entries of frame ``R`` from its buffer over the two cycles
of the frame. The energy map of the frame (every crystal, tile and aux line, with
the alignment-error flags) is handed to cluster finding in cycle ``T_R + 3``,
which is phase 1 of counter ``R + ALIGN_DELAY + 1``. The first released frame is
``S``. Frames before ``S`` are never released, and records for them are late.
``ALIGN_DELAY`` is 8 to 88.

In this document ``R`` is the release pointer, the frame after the last released
frame (``S`` before the first release). A frame passed by a lowered
``ALIGN_DELAY`` therefore counts as released.

A commit that changes ``ALIGN_DELAY`` realigns the links (see "Realignment"
under "Classification"). When it lowers the value, the frames that the jump
passes are never released and have no trigger word and no records. A released
frame whose frame ``F + 4`` was passed over is not evaluated for clusters, so its
word has no singles bits and it has no records. When it raises the value,
releases pause until the counter has caught up. No frame is released twice.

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
     - Stop sending L1 accepts, because the queue is nearly full or a new accept could lose part of its window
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

A record that arrives in cycle ``a`` is checked in cycle ``a + 2`` and, when it
is stored, written into the link buffer at the end of cycle ``a + 10``. Every
check against the release pointer uses ``R_w``, the value of ``R`` at the end of
cycle ``a + 10``, which is the release pointer as it will stand at the write.
While releases run one frame per frame period, ``R_w`` is
``k + 6 - ALIGN_DELAY`` for a record that arrives in counter frame ``k``.

Each link extends the 8-bit frame numbers of its records to 16 bits from its own
sequence, so a link that falls far behind can never be merged into a frame 256
later. After reset a link is unlocked. An unlocked link drops every record but a
sync record and counts it as ``UNLOCKED``. Until the block has taken its frame
sync, every record, sync records included, is dropped and counted as
``UNLOCKED``. The sync counts as taken for records that arrive in the cycle after
the ``i_sync_valid`` pulse or later, so a record in the pulse cycle itself is
dropped. A sync record for frame ``N`` locks the link, and ``N`` is then the
next frame expected. A sync record on a locked link that announces a frame other
than ``cur + 1`` is counted as ``PROTOCOL`` and relocks the link at ``N``. The
16-bit number ``N`` is taken as the frame nearest the counter. A locked link
whose ``cur`` has fallen more than 24,576 frames below the release pointer is
stale, and a sync record on it is counted as ``PROTOCOL`` whatever frame it
announces. Locks
and ``cur`` are kept through a realignment.

On a locked link let ``cur`` be the frame of the last record that was neither a
duplicate nor 128 or more frames beyond ``R_w``, whatever happened to it
afterwards. A record with 8-bit frame ``f`` has the signed step
``d = f - cur`` modulo 256, in the range -128 to 127, and the extended frame
``cur + d``. A record with ``d < 0``, or with ``d = 0`` after the last record of
``cur``, is a duplicate. A record whose extended frame lies more than 128 frames
below ``R_w`` unlocks the link and is counted as late. The link then waits for a
sync record.

Classification
~~~~~~~~~~~~~~

Records are checked as they arrive, in the link's own frame order. A hit or aux
record that passes every check is calibrated and written into the link buffer
of 128 entries as one entry: its channel, its calibrated energy (the raw
amplitude for an aux record) and the low bits of its frame. Empty records, sync
records and ``LAST`` flags are not stored. The checks are made in the order of
the table, and the first that applies decides.

.. list-table::
   :header-rows: 1

   * - Check
     - Condition
     - Action
     - Counter
   * - 1
     - Record before the frame sync, or a record other than sync on an unlocked link
     - Dropped
     - ``UNLOCKED``
   * - 2
     - Sync record
     - Locks or relocks the link
     - ``PROTOCOL`` when a locked link is told a frame other than ``cur + 1``
   * - 3
     - Step ``d < 0``, or ``d = 0`` after the last record of the frame
     - Dropped
     - ``DUPLICATE``
   * - 4
     - Extended frame more than 128 below ``R_w``
     - Dropped, the link unlocks
     - ``LATE``
   * - 5
     - Extended frame 128 or more beyond ``R_w``
     - Dropped, ``cur`` unchanged
     - ``PROTOCOL``
   * - 6
     - Extended frame below ``R_w``
     - Dropped
     - ``LATE``
   * - 7
     - Extended frame 65 to 127 beyond ``R_w`` (beyond the early limit)
     - Dropped, frame marked
     - ``PROTOCOL``
   * - 8
     - Reserved kind, aux on a crystal link, aux channel above 2, empty without ``LAST``, hit on a switched-off channel
     - Dropped
     - ``PROTOCOL``
   * - 9
     - Hit on a channel, or aux record on a line, already stored in this visit of the frame
     - Dropped, the first is kept
     - ``DUPLICATE``
   * - 10
     - Hit or aux record of a revisited frame
     - Dropped, frame marked
     - ``DUPLICATE``
   * - 11
     - Hit or aux record while 128 entries are held for the link
     - Dropped, frame marked
     - ``OVERFLOW``
   * - 12
     - Any other hit or aux record
     - Stored
     -
   * - 13
     - Empty record with ``LAST``
     - Nothing stored
     -

A record that reaches check 8 has arrived in time for its frame, whatever
happens to it there, and closes its frame when it carries ``LAST``. Records
dropped by checks 1 to 7 leave the closed state of their frame unchanged, but a
record dropped by check 7 moves ``cur`` like any other record. The switched-off
check uses the calibration table that the link is using at the check (see
"Commit").

A visit of a frame begins with an in-time record of it that follows an in-time
record of another frame, or that is the first in-time record since the link
locked or relocked. It lasts until an in-time record of another frame arrives.
The frame is revisited for the whole visit when, at its first record, the last
frame stored for the link is the same frame or a later one. This only happens
after a sync record has relocked the link to an earlier frame. Check 9 counts
only the entries stored in the current visit, so a hit dropped by check 10 or
11 does not make a later hit on the same channel a duplicate. Together the two
checks keep the buffer in frame order, and no frame ever holds two entries of
one channel or aux line. Every check compares frames as extended frame numbers,
never modulo 2^16, however many frames lie between them, so a link that stores
nothing or sends nothing in time for a long spell is checked like any other.

The entries held for a link, when a record that arrived in cycle ``a`` is
checked, are the records stored from earlier arrivals, less the entries of
frames released in cycle ``a`` or before, and less the entries dropped by a
realignment at the release of a frame ``C`` with ``T_C`` at or before ``a``.

The checker keeps the state of every frame for each link. At the release of
frame ``R`` each link reads the entries of ``R`` from the head of its buffer,
eight in each of the two cycles of the frame (sixteen on a hodoscope link), places
each energy at its channel and each aux amplitude at its line, and frees the
entries. A frame of 16 hits, or of 16 tiles and 3 aux records on a hodoscope
link, is therefore always read whole. The frame is then judged for the link.

.. list-table::
   :header-rows: 1

   * - Frame state at its release
     - Counter
   * - Marked (check 7, 10 or 11, or a realignment)
     - ``INCOMPLETE``
   * - No record arrived in time
     - ``MISSING``
   * - Records arrived in time, none with ``LAST``
     - ``INCOMPLETE``
   * - Closed by a record that arrived in time
     -

A frame released as missing or incomplete on any link carries the
alignment-error flag. Clusters and trigger records of that frame carry it into
the readout. A late record is never stored in another frame, and a frame that
lost a record to an early, late or overflow drop is never released complete
without the flag. Each counter is 32 bits per link and wraps.

Realignment
^^^^^^^^^^^

A commit that changes ``ALIGN_DELAY`` takes effect from the release after frame
``C``, and it realigns every link around the release of ``C``:

- Every entry of a frame after ``C`` that is still in a link buffer at the end
  of cycle ``T_C + 1`` is dropped and counted in ``FLUSHED``, one count per
  entry. These are the entries of records that arrived in cycle ``T_C - 9`` or
  before.
- Every frame after ``C`` of which a record arrived in time in cycle
  ``T_C - 9`` or before is marked, so it is released as incomplete if it is
  released at all.
- Records that arrive in cycle ``T_C - 8`` or later are checked against the new
  release schedule through ``R_w``, and are kept.
- Locks and ``cur`` are kept, so no link needs a new sync record.

With a lowered value the frames passed by the jump are never released, and
their records are late from cycle ``T_C - 8`` on. With a raised value the frames
after ``C`` wait in the buffers until releases resume, and the early limit keeps
counting from the paused ``R_w``. A commit that leaves ``ALIGN_DELAY`` unchanged
does not realign.

Link latency
~~~~~~~~~~~~

A record of frame ``F`` is in time when it arrives in cycle ``T_F - 11`` or
before, which is phase 1 of counter ``F + ALIGN_DELAY - 6``. A record that
arrives in cycle ``T_F - 10`` or later is late. A record of a frame more than 64
frames beyond ``R_w`` is dropped as early (check 7), which while releases run
one per frame period means an arrival before counter ``F + ALIGN_DELAY - 70``.

Within these limits a link must send the records of frame ``F`` no earlier than
counter value ``F + ALIGN_DELAY - 64``. At the full link rate of one record per
cycle, which is two records per frame, at most 127 entries are then held, and
no record is lost. A burst above that rate is absorbed as long as the entries
held stay below 128. For example, a link that holds no other entry can send
eight frames ``F`` to ``F + 7`` of 16 hits each back to back, one record per
cycle, with the last record in cycle ``T_(F+7) - 11``, and every hit is used.

Calibration
~~~~~~~~~~~

The calibrated energy in MeV of a hit with raw integral ``raw`` on a channel with
pedestal ``ped`` (per sample, 4 fractional bits), gain ``gain`` (MeV per count,
12 fractional bits) and the global sample count ``NSAMPLES`` is

``E = clamp(round((16*raw - ped*NSAMPLES) * gain / 65536), 1, 8191)``

where the difference and the product are exact signed integers and ``round``
rounds to nearest with ties to even. The result is therefore correctly rounded
for every input. Energy 0 means no hit. A hit is calibrated when it is checked,
with the table and sample count that its link is using in that cycle (see
"Commit"). Hodoscope tiles are calibrated in the same way. Aux records are not
calibrated, and the released value of an aux line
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

Position
--------

Every cluster gets a position from the position unit: the energy-weighted sums
of its column and row positions, the centroid ``(x, y)``, the radius
``hypot(x, y)`` and the angle ``atan(x/y)`` in degrees. Column and row positions
come from two loadable geometry tables, so no geometry is fixed in the logic. The
arithmetic below is exact integer arithmetic, and every step that drops bits
names its rounding, so a model that follows it gives the same bits as the block.

Geometry tables
~~~~~~~~~~~~~~~

The column table holds ``XCOL[c]`` for ``c`` = 0 to ``COLS``-1 at register
``0x6000 + 4c``, and the row table holds ``YROW[r]`` for ``r`` = 0 to
``ROWS``-1 at register ``0x6200 + 4r``. The positions are the centres of the
crystal front faces in millimetres, with x along the columns and y along the
rows, positive in the top half.

.. list-table:: Geometry table entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:16
     -
     - Read 0, writes ignored
   * - 15:0
     - ``POSITION``
     - Signed, 4 fractional bits (1/16 mm), -2048 to 2047.9375 mm

Writes go to the shadow copy and reads return it. The active copy takes the
shadow copy at the commit, so every cluster of frame ``C`` and later uses the new
tables and every earlier cluster the old ones. Reset loads both copies with the
defaults.

The reference documents give neither the crystal size nor the width of the beam
gap. The defaults therefore use round figures, a pitch of 15 mm in both
directions and 20 mm between the inner faces of the two halves, centred on the
beam, so that every default is exact in the table format. In units of 1/16 mm
they are

- ``XCOL[c] = 120 * (2c - COLS + 1)``,
- ``YROW[r] = 120 * (2r - ROWS + 1) + 160`` in the top half and
  ``120 * (2r - ROWS + 1) - 160`` in the bottom half.

In the large build this gives -457.5 to 457.5 mm for the columns and 17.5 to
122.5 mm for the top rows. You should load the surveyed positions before a run.

Arithmetic
~~~~~~~~~~

The inputs are the cluster's column ``col``, row ``row``, energy ``E`` and six
line sums. ``colsum[k]`` is the sum of the best-hit energies of the window
crystals in column ``col-1+k``, and ``rowsum[k]`` that of the window crystals in
row ``row-1+k`` (``k`` = 0, 1, 2), with crystals beyond an edge or across the
beam gap counted as empty. Each set of line sums adds up to ``E``, and ``E`` is
at least 1. Below, ``floor`` rounds toward minus infinity, as an arithmetic
right shift does.

1. Weighted sums. ``Xk`` is ``XCOL[col-1+k]`` when that column exists and 0
   otherwise, and ``Yk`` is ``YROW[row-1+k]`` when that row exists and 0
   otherwise (a row across the beam gap keeps its table value, and its line sum
   is 0). Then ``SX = colsum[0]*X0 + colsum[1]*X1 + colsum[2]*X2`` and
   ``SY = rowsum[0]*Y0 + rowsum[1]*Y1 + rowsum[2]*Y2``, exact, in MeV times
   1/16 mm.
2. Reciprocal of ``E``. ``p = floor(log2(E))`` (0 to 16) and
   ``M = E * 2^(16-p)``, so ``2^16 <= M < 2^17``. The seed index is
   ``i = floor(M / 2^7) - 512`` (0 to 511) and the seed
   ``R0 = floor(2^24 / (1025 + 2i) + 1/2)`` (8196 to 16368). One Newton step
   follows: ``T = M * R0``, ``D = 2^31 - T`` and ``R = floor(R0 * D / 2^22)``.
   ``R * 2^-(22+p)`` approximates ``1/E``.
3. Centroid. ``QX = floor(SX * 2^(8-p))`` and
   ``x = floor((QX * R + 2^27) / 2^28)``. ``y`` is formed from ``SY`` in the same
   way. Both have 6 fractional bits (1/64 mm). Because ``R * 2^-(22+p)`` never
   exceeds ``1/E``, both lie within -131,072 to 131,068 and need no clamp.
4. Vector. ``bits(v)`` is the bit length of ``v`` for ``v >= 0`` and of
   ``-v-1`` for ``v < 0``, and ``L = max(bits(SX), bits(SY))`` (0 to 33). Then
   ``A = floor(SY * 2^(24-L))`` and ``B = floor(SX * 2^(24-L))``. When ``SY < 0``,
   ``A`` is replaced by ``-A-1`` and ``B`` by ``-B-1``. The angle is taken from
   the sums rather than from ``x`` and ``y``, because the reciprocal cancels in
   ``x/y`` and the sums are exact, so the angle keeps its accuracy close to the
   beam axis.
5. Rotation. With ``X0 = A``, ``Y0 = B`` and ``Z0 = 0``, for ``n`` = 0 to 17:
   when ``Yn >= 0``, ``X(n+1) = Xn + floor(Yn / 2^n)``,
   ``Y(n+1) = Yn - floor(Xn / 2^n)`` and ``Z(n+1) = Zn + ATAN[n]``; otherwise
   ``X(n+1) = Xn - floor(Yn / 2^n)``, ``Y(n+1) = Yn + floor(Xn / 2^n)`` and
   ``Z(n+1) = Zn - ATAN[n]``. The constants are
   ``ATAN[n] = floor(degrees(atan(2^-n)) * 2^18 + 1/2)``.
6. Angle. ``angle = floor((Z18 + 2^9) / 2^10)``, clamped to -23,040 to 23,040
   (-90 to 90 degrees), in 1/256 degree. When ``SX`` and ``SY`` are both 0 the
   angle is 0.
7. Radius. The gain constant is ``G = floor(2^20 / K + 1/2) = 636,751``, with
   ``K`` the product of ``sqrt(1 + 2^-2n)`` over ``n`` = 0 to 17. Then
   ``CR = floor(R * G / 2^20)``, ``s = 44 + p - L`` and
   ``radius = floor((X18 * CR + 2^(s-1)) / 2^s)``, with 6 fractional bits
   (1/64 mm). It stays below 185,400 (2,897 mm) for any table contents.

.. list-table:: Rotation constants ``ATAN[n]``
   :header-rows: 1

   * - ``n``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - ``ATAN[n]``
     - 11,796,480
     - 6,963,869
     - 3,679,517
     - 1,867,780
     - 937,515
     - 469,214
   * - ``n``
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
   * - ``ATAN[n]``
     - 234,664
     - 117,339
     - 58,671
     - 29,335
     - 14,668
     - 7,334
   * - ``n``
     - 12
     - 13
     - 14
     - 15
     - 16
     - 17
   * - ``ATAN[n]``
     - 3,667
     - 1,833
     - 917
     - 458
     - 229
     - 115

.. list-table:: Position of a cluster
   :header-rows: 1

   * - Field
     - Width
     - Unit
     - Value
   * - ``sx``, ``sy``
     - 34, signed
     - MeV x 1/16 mm
     - ``SX``, ``SY``
   * - ``x``, ``y``
     - 18, signed
     - 1/64 mm
     - Centroid
   * - ``radius``
     - 18
     - 1/64 mm
     - Distance of the centroid from the beam axis
   * - ``angle``
     - 16, signed
     - 1/256 degree
     - ``atan(x/y)``, -90 to 90 degrees

The limits of the specification are 0.05 mm on the centroid and the radius and
0.005 degrees on the angle, against a float64 evaluation of ``x = SX/(16E)``,
``y = SY/(16E)``, ``radius = hypot(x, y)`` and ``angle = degrees(atan(x/y))``
with the table values in millimetres. The worst errors measured are given in the
README.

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
     - Built
   * - LED
     - 12
     - Built
   * - Cosmic
     - 13
     - Built
   * - Hodoscope
     - 14
     - Built
   * - Pulser
     - 15
     - Built
   * - Multiplicity
     - 16
     - Built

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
exact in rational arithmetic. ``E`` is the full 17-bit sum. Decisions 4 to 7 are
the hodoscope flags of the cluster, which the next section defines. An enabled
instance fires in a half and frame
when any cluster passes cut 1 and every enabled cut. It then writes one record
with every decision of the first passing cluster in cluster order.

Hodoscope
~~~~~~~~~

The hodoscope unit finds the hit tiles of every released frame, keeps each hit
for a programmed number of frames, and gives every cluster four flags, which
every singles instance uses as its decisions 4 to 7.

In one layer of one half, let ``e(t)`` be the released energy of tile ``t``
(0 to ``TILES``-1), with 0 for no hit. The value ``v(t)`` of the tile is
``e(t)`` when ``e(t)`` is at least 1 and at least ``HODO_HIT_THRESHOLD``, and 0
otherwise. Tile ``t`` is hit in the frame when ``v(t) > 0`` and at least one of
``v(t)``, ``v(t-1) + v(t)`` and ``v(t) + v(t+1)`` is at or above
``HODO_TILE_THRESHOLD``. The sums are exact. Positions beyond either end of the
layer have value 0, and tiles of another layer or half are never neighbours.

With ``P = HODO_PERSIST + 1`` (1 to 8 frames), a tile is persistent in frame
``F`` when it was hit in any released frame of ``[F-P+1, F]``. Frames that were
never released have no hits. A layer of a half is hit in frame ``F`` when any of
its tiles is persistent in ``F``. Layer 1 is ``L`` = 0 and layer 2 is ``L`` = 1.

A cluster of frame ``F`` in half ``h`` with the signed coordinate X gets these
flags.

.. list-table::
   :header-rows: 1

   * - Decision
     - Flag
     - Set when
   * - 4
     - Layer 1 hit
     - Layer 1 of half ``h`` is hit in ``F``
   * - 5
     - Layer 2 hit
     - Layer 2 of half ``h`` is hit in ``F``
   * - 6
     - Layers matched
     - Some layer-1 tile ``a`` and layer-2 tile ``b`` of half ``h`` are both
       persistent in ``F`` and bit ``b`` of match entry ``h*TILES + a`` is set
   * - 7
     - Layers and X matched
     - Some pair ``a``, ``b`` as for decision 6 has X inside the range of tile
       ``a`` and inside the range of tile ``b``

The match table has ``2*TILES`` entries at byte address ``0x6400 + 4e``. Entry
``e = h*TILES + a`` holds in bits ``[TILES-1:0]`` the mask of the layer-2 tiles
of half ``h`` that layer-1 tile ``a`` matches. The range table has ``4*TILES``
entries at byte address ``0x6600 + 4e``, one per tile index
``e = (2*h + L)*TILES + t``.

.. list-table:: Range entry
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 13:8
     - ``XMAX``
     - Largest X in range, signed
   * - 5:0
     - ``XMIN``
     - Smallest X in range, signed

X lies inside the range when ``XMIN <= X <= XMAX``. Other bits of both tables
read 0 and ignore writes. Reset clears both tables, shadow and active, so
decisions 6 and 7 are 0 until the tables are loaded and committed.

Every frame is judged under its own configuration. The thresholds and ``P`` of
frame ``F`` are those in force for ``F``, and the clusters of ``F`` use the
tables in force for ``F``. A hit keeps the frame in which it was found, and a
commit neither clears nor extends it. For example, with ``P`` raised from 2 to
8 at commit frame ``C``, a hit of frame ``C-1`` is persistent in frames ``C-1``
to ``C+6``. Reset clears every hit, so no tile is persistent from a frame before
the reset.

Pair
~~~~

A pair instance looks for a top and a bottom cluster that are close in time.
Every top cluster of frame ``tT`` and bottom cluster of frame ``tB`` with
``|tT - tB| <= 4`` form one pair, which belongs to frame ``t``, the later of the
two, and has the time difference ``dt = |tT - tB|``. Frame numbers are compared
modulo 2^16. Frames that were never evaluated have no clusters, and clusters of
frames evaluated before a reset never pair with clusters after it.

Every pair of frame ``t`` is judged under the parameters in force for frame
``t``, and this holds for the decisions of both of its clusters, also for a
cluster of an earlier frame. For example, when a commit at frame ``C`` changes
``EDIST_F``, a pair of a cluster of frame ``C-2`` and a cluster of frame ``C``
uses the new factor for both clusters, and a pair of clusters of frames ``C-3``
and ``C-1`` the old one. A pair instance forms these decisions.

.. list-table::
   :header-rows: 1

   * - Decision
     - Pass when
     - Enable
   * - Energy
     - Both clusters have ``EMIN <= E <= EMAX`` and ``N >= NMIN``
     - Always on
   * - Window
     - ``dt <= WINDOW``, where values above 4 act as 4
     - Always on
   * - Sum
     - ``SUM_MIN <= ET + EB <= SUM_MAX``
     - ``SUM_EN``
   * - Difference
     - ``|ET - EB| <= DIFF_MAX``
     - ``DIFF_EN``
   * - Energy-distance
     - The energy-distance bit of the lower-energy cluster, which is the top one
       when ``ET = EB``
     - ``EDIST_EN``
   * - Coplanarity
     - ``|AT - AB| <= COPLANAR_MAX``
     - ``COPLANAR_EN``

``ET`` and ``EB`` are the full 17-bit energies of the top and the bottom
cluster, and ``AT`` and ``AB`` their angles from the position unit in 1/256
degree. Sums and differences are exact, without wrap or saturation.

The energy-distance cut is ``E + R * F >= H`` in rational arithmetic, with ``R``
the distance in millimetres of the exact centroid ``(SX/E, SY/E)`` from the
origin of the geometry tables, ``F`` the value of ``EDIST_F`` in 1/256 MeV per
mm, and ``H`` the value of ``EDIST_THRESHOLD`` in MeV. Because
``R = sqrt(SX^2 + SY^2) / (16 * E)``, the cut is decided in integers. With
``D = H - E``, the energy-distance bit of a cluster is 1 when ``D <= 0`` or

.. code-block:: text

    F^2 * (SX^2 + SY^2) >= 2^24 * D^2 * E^2

and 0 otherwise. Every product is exact. For example, a cluster of
``E = 100`` whose centroid is at (30, 40) mm has ``SX = 48,000`` and
``SY = 64,000``, so with ``F = 1,024`` (4 MeV per mm) both sides are
``2^24 * 200^2 * 100^2`` at ``H = 300``, and the bit is 1. At ``H = 301`` it
is 0.

An enabled instance fires for frame ``t`` when any pair of frame ``t`` passes
the energy and window decisions and every enabled cut. A disabled cut is still
decided and recorded. The instance then writes one pair record with the
decisions of the first passing pair in this order:

1. Each top cluster of frame ``t`` in cluster order, with the bottom clusters of
   frames ``t-1``, ``t-2``, ``t-3`` and ``t-4`` in that order, each frame's
   clusters in cluster order.
2. Each bottom cluster of frame ``t`` in cluster order, with the top clusters of
   frames ``t``, ``t-1``, ``t-2``, ``t-3`` and ``t-4`` in that order, each
   frame's clusters in cluster order.

.. list-table:: Pair record
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D4
   * - 54:52
     - Instance
   * - 50
     - Coplanarity decision
   * - 49
     - Energy-distance decision
   * - 48
     - Difference decision
   * - 47
     - Sum decision
   * - 46
     - Energy decision
   * - 41:32
     - ``T`` of frame ``t``
   * - 31
     - Alignment error of either cluster
   * - 30:28
     - ``dt``
   * - 27:26
     - Cluster index of the top cluster
   * - 25:24
     - Cluster index of the bottom cluster
   * - 15:0
     - Frame number ``t``

A pair instance decides frame ``t`` 8 cycles after the bottom half of ``t``
leaves the position unit. That is 55 cycles after the release of ``t`` and 3
cycles before the release of ``t + 29``, by which every trigger source of frame
``t`` must have arrived. The energy-distance bits take 7 of the 8 cycles, and
the other decisions wait for them.

Multiplicity and calibration triggers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The multiplicity and calibration unit forms sources 12 to 16 and writes the
multiplicity and calibration records. The decisions of frame ``F`` exist when
the clusters of ``F`` are evaluated, that is when ``F`` and ``F+4`` are both
released. A released frame whose clusters are never evaluated has sources 12 to
16 at 0 and no multiplicity or calibration record, as it has no singles. Its
aux lines still count for the cosmic trigger and it still advances the pulser.

The multiplicity trigger counts, per half, the clusters of frame ``F`` with
``MULT_EMIN <= E <= MULT_EMAX`` and ``N >= MULT_NMIN``, where ``E`` is the full
17-bit sum. With ``W`` = ``MULT_WINDOW`` (0 acts as 1 and values above 16 act as
16), ``S_top`` and ``S_bottom`` are the sums of these counts over the frames
``[F-W+1, F]`` of their half, and ``S_total = S_top + S_bottom``. Frames without
evaluated clusters count 0. Source 16 is set when ``MULT_CTRL.EN`` is 1,
``S_top >= MULT_MIN.TOP``, ``S_bottom >= MULT_MIN.BOTTOM`` and
``S_total >= MULT_MIN.TOTAL``. Each frame's counts are formed under the cut of
that frame's configuration, and ``W`` and the minima are those of frame ``F``,
so a commit leaves the counts of an open window as they were.

The calibration triggers use the aux lines released with the frame (the largest
raw amplitude received for each line, 0 when none was received) and the
hodoscope layers. A line passes in a frame when its amplitude is at least 1 and
at or above its threshold.

.. list-table::
   :header-rows: 1

   * - Source
     - Index
     - Set in frame ``F`` when
   * - LED
     - 12
     - ``LED_EN`` is 1 and the LED line passes ``LED_THRESHOLD``
   * - Cosmic
     - 13
     - See below
   * - Hodoscope
     - 14
     - At least one of ``HODO_TOP_EN`` and ``HODO_BOT_EN`` is 1, and in every
       enabled half both layers are hit in ``F``
   * - Pulser
     - 15
     - ``PULSER_EN`` is 1 and the pulser fires, see below

The cosmic lines pass ``COSMIC_THRESHOLD``. Let ``D`` be ``COSMIC_WINDOW``, with
values above 256 acting as 256. With both ``COSMIC_TOP_EN`` and
``COSMIC_BOT_EN`` set, source 13 is set in ``F`` when the top line passes in
``F`` and the bottom line passes in some released frame of ``[F-D, F]``, or the
other way round. A coincidence is therefore marked once, in the frame of its
later line. For example, with ``D`` = 256, a top pulse in frame 1000 and a bottom
pulse in frame 1256 set the source in frame 1256, and a bottom pulse in frame
1257 sets nothing. With one side enabled, the source is set in every frame in
which that side passes. With neither, it is 0. Whether a line passed in an
earlier frame was decided under the threshold of that frame.

The pulser has a 32-bit phase accumulator ``A`` and a 32-bit LFSR state ``S``,
and both step once at every released frame, whether the pulser is enabled or
not. In periodic mode (``PULSER_RANDOM`` = 0), ``A`` becomes
``(A + PULSER_STEP) mod 2^32`` and the pulser fires when that sum carries past
2^32. In random mode, ``S`` becomes ``(S >> 1) XOR (S[0] ? 0x80200003 : 0)``,
the Galois form of ``x^32 + x^22 + x^2 + x + 1`` with period ``2^32 - 1``, and
the pulser fires when the new ``S`` is below ``PULSER_STEP``. Reset, and the
first released frame at or after every commit frame ``C``, set ``A = 0`` and
``S = 1`` before that frame's step. With ``PULSER_STEP`` = 2^28 the periodic
pulser therefore fires in frames ``C+15``, ``C+31`` and so on, and
``PULSER_STEP`` = 0 never fires.

Apart from that restart, a commit changes no state of the unit. The thresholds,
enables, windows and step of frame ``F`` are those in force for ``F``. Reset
clears the multiplicity counts, the memory of earlier cosmic pulses and the
pulser.

A multiplicity record is written for a frame with source 16 set, and a
calibration record for a frame with any of sources 12 to 15 set. Both carry the
alignment-error flag of the frame's own release.

.. list-table:: Multiplicity record
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D6
   * - 54:47
     - ``S_total``
   * - 46:40
     - ``S_bottom``
   * - 39:33
     - ``S_top``
   * - 31
     - Alignment error
   * - 25:16
     - ``T``
   * - 15:0
     - Frame number

.. list-table:: Calibration record
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D5
   * - 54
     - Pulser fired (source 15)
   * - 53
     - Hodoscope (source 14)
   * - 52
     - Cosmic (source 13)
   * - 51
     - LED (source 12)
   * - 50
     - Both layers of the bottom half hit
   * - 49
     - Both layers of the top half hit
   * - 48
     - Cosmic bottom line passed in this frame
   * - 47
     - Cosmic top line passed in this frame
   * - 41:32
     - ``T``
   * - 31
     - Alignment error
   * - 15:0
     - Frame number

Trigger word
------------

The trigger word of frame ``F`` has 32 bits. Bit ``b`` is source ``MAP[b]`` of
frame ``F``, or 0 when ``MAP[b]`` is 17 or more. Each bit then passes a prescaler
with a 16-bit factor ``P``. With ``P = 0`` the bit is always 0. Otherwise the
prescaler counts the frames in which the mapped source is 1, and the bit is 1 in
every ``P``-th of them, starting with the ``P``-th after reset or after the
last commit. Every commit clears every prescaler count at frame ``C``.

A trigger source of frame ``F`` must arrive no later than cycle ``T_(F+29)``,
which is ``T_F + 58`` while ``ALIGN_DELAY`` is unchanged. The word of frame ``F``
is formed from the sources in cycle ``T_(F+30)``, which is then ``T_F + 60``,
phase 0 of counter frame
``F + ALIGN_DELAY + 30`` and 52 cycles after frame ``F+4`` is released. When
``LATENCY >= ALIGN_DELAY + 31`` the word leaves in phase 0 of counter frame
``F + LATENCY``. Otherwise it leaves in phase 1 of counter frame
``F + ALIGN_DELAY + 31`` with ``o_trig_late`` set, and is counted as late.
In these rules ``ALIGN_DELAY`` is the value under which frame ``F + 30`` is
released, except around a lowered value (see below). With ``ALIGN_DELAY`` at
most 88 and ``LATENCY`` at least 128, no word is late. ``LATENCY`` takes 16 to
1,024, and values below 128 are for tests. A value outside the range of the
build (see "Builds") is not allowed, and the words that leave under it are not
specified. The formal build resets ``LATENCY`` to 256, so it needs a value in
range committed before ``TRIG_OUT_EN`` is set. Late words are counted when they
leave.

A commit that lowers ``ALIGN_DELAY`` passes over frame ``F + 30``, or releases
it before ``T_F + 60``, for each of the last 30 frames released before the
change, frame ``C`` included. The word of each of these frames is still formed
in cycle ``T_F + 60``, which is phase 0 of counter
frame ``F + ALIGN_DELAY + 30`` with the value under which frame ``F`` was
released. That value also decides whether the word is late and when a late word
leaves. The word of frame ``C`` therefore takes the new ``LATENCY`` and the old
``ALIGN_DELAY``. The first frame released after the change has its word formed
one frame later, in cycle ``T_(F+30)``. For example, with ``C`` = 1394,
``ALIGN_DELAY`` lowered from 48 to 8 and ``LATENCY`` 38, the late word of frame
1394 leaves in phase 1 of counter frame 1473 and that of frame 1435 in phase 1
of counter frame 1474.

A commit that raises ``ALIGN_DELAY`` from ``D`` to ``D'`` pauses release for
``D' - D`` frame periods after frame ``C``. The word of every frame is still
formed at the release of frame ``F + 30``, so the words of frames ``C - 29`` to
``C`` are formed ``2 * (D' - D)`` cycles later than on the old schedule, in phase
0 of counter frame ``F + D' + 30``. For these frames ``D'`` decides whether the
word is late and when a late word leaves, as it does for the frames released
after the change. No frame is passed over, so every frame keeps its word, and
the raise itself drops no word. With ``L`` the ``LATENCY`` before the commit and
``L'`` the one after it, the words leave as follows:

.. list-table::
   :header-rows: 1

   * - Frame ``F``
     - Word formed in phase 0 of counter frame
     - On time, in phase 0 of ``F + LATENCY``, when
     - Otherwise late, in phase 1 of counter frame
   * - ``C - 30`` and earlier
     - ``F + D + 30``
     - ``L >= D + 31``
     - ``F + D + 31``
   * - ``C - 29`` to ``C - 1``
     - ``F + D' + 30``
     - ``L >= D' + 31``
     - ``F + D' + 31``
   * - ``C`` and later
     - ``F + D' + 30``
     - ``L' >= D' + 31``
     - ``F + D' + 31``

Every late word sets ``o_trig_late`` and is counted in ``TRIG_LATE_COUNT`` when it
leaves. A raise never makes two words due in one cycle, because on-time words
leave in phase 0, at most one per counter frame, and late words leave in phase 1
of a counter frame that grows with ``F``. When ``D + 31 <= L < D' + 31``, the
words of frames ``C - 29`` to ``C - 1`` leave late, and counter frames
``C + L - 29`` to ``C + D' + 1`` carry no word. When ``L >= D' + 31`` they all
leave on time. For example, with ``C`` = 1394, ``ALIGN_DELAY`` raised from 8 to
48 and ``LATENCY`` 39, the word of frame 1364 is formed in counter frame 1402
and leaves on time in phase 0 of counter frame 1403. The word of frame 1365 is
formed in counter frame 1443 and leaves late in phase 1 of counter frame 1444,
and that of frame 1394 in phase 1 of counter frame 1473. Counter frames 1404 to
1443 carry no word, and every later word is late. With ``LATENCY`` 79 the same
words leave on time in phase 0 of counter frames 1443, 1444 and 1473.

A commit that changes ``LATENCY`` applies the new value to the words of frames
``C`` and later. Every earlier frame keeps the value that applied to it however
many commits follow, and its on-time word leaves in phase 0 of counter frame
``F + LATENCY`` with that value unless a lowered value drops it. One word can
leave per frame, so when the value is lowered, the on-time words of frames
before ``C`` that are due at or after counter frame ``C + LATENCY`` are dropped
and not counted. Late words are never dropped. When the value is raised, no
on-time word leaves in the counter frames between.

Every released frame has a word, and frames before the first released frame
have none. Two 32-bit scalers per bit count the frames with the mapped source
set (before the prescaler) and the words with the bit set (after it), whether
or not the word leaves.

A word leaves only while ``CTRL.TRIG_OUT_EN`` is 1 in that cycle. A word due in a
cycle in which it is 0 does not leave and is counted neither in
``TRIG_SENT_COUNT`` nor in ``TRIG_LATE_COUNT``. After a commit that changes
``ALIGN_DELAY`` or ``LATENCY``, ``TRIG_OUT_EN`` can be set again in any cycle
after the access phase of the ``COMMIT`` write, before or after the commit takes
effect. No later cycle is needed, because the unit forms and schedules every word
whether or not the port is enabled, and the enable only gates the port. The
words due before it is set again are the only ones lost.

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

Each cluster record is followed by two position records, which carry the
position unit's values at their full precision (see "Position"), so no field is
rounded on its way out.

Position record:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D8
   * - 54:37
     - ``x`` in 1/64 mm, signed
   * - 36:19
     - ``y`` in 1/64 mm, signed

Polar record:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:55
     - Type 0x0D9
   * - 54:37
     - ``radius`` in 1/64 mm, unsigned
   * - 36:21
     - ``angle`` in 1/256 degree, signed

Unused bits are 0. The pair record is given in "Pair", and the multiplicity and
calibration records in "Multiplicity and calibration triggers".

The records of one frame are written together into the record ring, in this
order:

1. Top clusters 0 to 3, each followed by its position and polar records.
2. Bottom clusters 0 to 3, each followed by its position and polar records.
3. For each singles instance in turn, its top and then its bottom record.
4. One pair record for each pair instance that fired, in instance order.
5. The multiplicity record, when source 16 is set.
6. The calibration record, when any of sources 12 to 15 is set.

.. list-table:: Largest number of words in one frame
   :header-rows: 1

   * - Build
     - Clusters and positions
     - Singles
     - Pairs
     - Multiplicity and calibration
     - Total
   * - Large
     - 24
     - 8
     - 4
     - 2
     - 38
   * - Small
     - 24
     - 4
     - 2
     - 2
     - 32
   * - Formal
     - 24
     - 2
     - 1
     - 2
     - 29

Every frame fits one row of the record ring (``ROW_WORDS`` words).

Readout
-------

The record ring holds one row of ``ROW_WORDS`` words for each of the last
``INDEX_FRAMES`` frames written, frame ``F`` in row ``F mod INDEX_FRAMES``. The
frame index holds the frame number and word count of every row. The records of
frame ``F`` are written in one cycle, nine cycles after its trigger word is
formed, and can be read from the next cycle on, so the ring keeps the records of
the last ``INDEX_FRAMES`` frames whatever their number. That cycle is
``T_(F+30) + 9``, except after a lowering of ``ALIGN_DELAY`` by ``d < 30`` frames
at ``C``. Frames ``C + d - 29`` to ``C`` are then written in cycle ``T_F + 69``,
with ``T_F`` under the value with which each was released, and frame ``C + d + 1``
is written one frame after frame ``C``. Writes stay in frame order, at most one
per frame. A frame whose ``F + 30`` is never released, because it was
never released itself or because a lowered ``ALIGN_DELAY`` passed over
``F + 30``, is never written, and a window frame that was never written is not
available. The readout takes ``BEFORE``, ``AFTER`` and ``WORD_LIMIT`` from a
commit with the write of frame ``C``, or with the first frame written after
``C`` when frame ``C`` is never written, and switches once per commit. An accept
uses the values in force when its event starts, that is when the reader takes
the accept from the queue. On a stalled stream that can be long before the
header leaves.

An L1 accept for frame ``F`` enters a queue of ``L1A_DEPTH`` entries in the
cycle after it arrives. The reader can start the next event once it has issued
the trailer of the previous one and its output buffer of eight words has room,
even while words of earlier events wait there on a stalled stream. An accept that
finds ``L1A_DEPTH`` accepts in the queue is dropped and counted, and the first
event that starts in a later cycle carries the ``L1A_DROPPED`` flag. Accepts are
served in arrival order, each once the records of frame ``F + AFTER`` or of a
later frame have been written. When no
earlier accept waits, no event is being sent and ``i_axis_tready`` is high, the
header leaves nine cycles after the accept or eight cycles after that write,
whichever is later. An
accept must arrive no later than counter frame ``F + LATENCY + 512``. ``o_busy``
tells the trigger supervisor to stop sending accepts, and is described under
"Busy" below.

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
     - ``L1A_DROPPED``, an accept was dropped since the previous event started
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

A window frame is available when its row has been written since reset and its
index entry still holds its frame number, that is until a later frame of the
same row (``F + INDEX_FRAMES`` unless that frame is never written) has been
written. The readout checks every word against the writes of its row as it reads
it. A frame or word that is not
available is left out and sets ``DATA_LOST``, so a word from a later frame is
never sent in place of the original. The writer never waits for the reader, and
backpressure on the stream never delays the trigger path. An accept whose window
left the index while it waited in the queue is sent as an event without records
and with ``DATA_LOST`` set, and so is an accept that has waited until the last
frame written is 24,576 frames past it, whatever its rows hold. Near the limit of the index, the exact frame at which
data counts as lost depends on the reader's timing. Tests must
accept either the complete frame or ``DATA_LOST``, but never a wrong word.

Full load
~~~~~~~~~

At full load every frame writes ``W`` words, 38 in the large build and 32 in the
small build, and the stream sends at most one word per cycle. An event of a
window of ``n = BEFORE + AFTER + 1`` frames then holds ``W * n + MASK_WORDS + 2``
words, which is 213 words for five frames in the large build and 166 in the small
build. At full load, where the first window frame holds records and
``WORD_LIMIT`` is above 0, every header is followed by at most five idle
cycles, so the stream sustains one accept per about 109 frames (85 in the small
build) at that window, and faster accepts wait in the queue.

The writer rewrites one row every two cycles while the event takes ``W`` cycles
per window frame, so a late event can lose the frames at the end of its window.
Let ``c`` be the number of cycles from ``T_F`` to the cycle in which the header
leaves. With ``i_axis_tready`` held high, frame ``F - BEFORE + k`` of the window
is complete when every earlier window frame was sent whole and

.. code-block:: text

    c + W * (k + 1) <= 2 * (INDEX_FRAMES + 30 - BEFORE + k) + 9

The whole window is therefore complete when
``c + W * n <= 2 * (INDEX_FRAMES + 30 + AFTER) + 9``. An accept for frame ``F``
that arrives in phase 0 of counter frame ``F + LATENCY``, while the queue is
empty and no event is being sent, has ``c = 2 * (LATENCY - ALIGN_DELAY) + 9``.
Every event sent before it adds its word count and the idle cycles that follow
its header. A frame that misses the bound by more than four cycles is
cut short and flagged as above, and one that misses it by four cycles or fewer may
go either way.

For example, at ``LATENCY`` 1,024 with ``BEFORE = AFTER = 31`` and
``ALIGN_DELAY`` 8, an accept that arrives in counter frame ``F + LATENCY`` loses
frames ``F + 26`` to ``F + 31`` at full load even with an empty queue. With ``BEFORE = AFTER = 2`` at ``LATENCY`` 1,024, an event
is complete when at most eight events are sent before it, the one in progress
included. At ``LATENCY`` 128 every accept that enters the queue is complete at a
window of five frames. ``o_busy`` keeps the supervisor from queueing an accept
that would miss this bound.

Index entries are not cleared by reset, but every row has a written bit that
reset clears. A frame that a lowered ``ALIGN_DELAY`` skips keeps the entry of an
older frame in its row, which is told apart by its frame number, and a row not
written since reset is never read, even when its entry holds a matching frame
number from before the reset.

Busy
~~~~

``o_busy`` is asserted in a cycle when either of two terms holds at the end of
the cycle two cycles before it:

- The queue term: ``L1A_DEPTH - 4`` or more accepts wait in the queue (1 or more
  in the formal build). An accept no longer counts once its event has started.
- The window term: one more accept, for the oldest frame allowed, could lose
  part of its window at the settings in force, and the readout is not idle.

The two-cycle delay comes from the readout unit, which registers the accept
and the stream handshake at its inputs and holds both terms in registers. An
accept therefore reaches ``o_busy`` two cycles after it arrives, and an accept
that arrives in the cycle after another is judged without it.

``o_busy`` is low in reset and in the first cycle after it. The formal build has
the queue term alone, because its deadline ``D`` below is negative at every
setting.

The readout is idle at the end of a cycle when every accepted event has sent
its trailer by the end of that cycle and no accept was taken in it. An accept
counts from the cycle it is taken, whether it waits in the queue or its event is
being sent.

The window term compares a drain bound ``Q`` and a frame bound ``P`` with a
deadline ``D``. ``Q`` is an upper bound, in cycles, on the time until every
event already accepted has sent its trailer, provided that no realignment
happens in that time. Every event is counted with the
same event bound ``E``, whatever records it turns out to hold. ``P`` bounds the
time from the start of an event to the last record word of any window frame,
less the time by which that frame is rewritten after the first window frame.
The quantities are:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value in cycles
   * - Event bound ``E``
     - ``min(W * n, WORD_LIMIT) + n + MASK_WORDS + 18``, with
       ``n = BEFORE + AFTER + 1``
   * - Frame bound ``P``
     - ``min(W * n, WORD_LIMIT) - j + 18``, with
       ``j = min(n - 1, floor((WORD_LIMIT - 1) / W))``, or ``j = 0`` when
       ``WORD_LIMIT`` is 0
   * - Deadline ``D``
     - ``2 * (INDEX_FRAMES + 30 + ALIGN_DELAY - LATENCY - 512 - BEFORE) - BUSY_MARGIN``
   * - Wait bound ``R_F``
     - ``max(0, 2 * (F + AFTER + 30 + ALIGN_DELAY - X) + BUSY_MARGIN)``
   * - ``BUSY_MARGIN``
     - 16

``W`` is the full-load frame size given under "Full load". ``E`` bounds the
cycles from the moment an event can start to the cycle its trailer leaves,
header, mask words, trailer and the reader's own gaps included. ``D`` is the
time from the arrival of an accept for the oldest frame still allowed,
``F = X - LATENCY - 512`` in counter frame ``X``, to the rewrite of its first
window frame. ``R_F`` bounds the time an accept for frame ``F`` that arrives in
counter frame ``X`` waits for its window to be written. ``F - X`` is taken as a
signed 16-bit difference, so a frame more than 32,767 frames ahead of the
counter counts as behind it. In the same way, an accept is served once frame
``F + AFTER`` is not ahead of the last frame written, with the difference taken
as a signed 16-bit number, so an accept for a frame 32,767 frames ahead of the
counter is served at once, without records and with ``DATA_LOST``.
``BUSY_MARGIN`` covers the cycles between a row write and the reader's check,
and the depth of the reader's pipeline.

``P`` is the largest, over the window frames ``k = 0`` to ``n - 1``, of
``min(W * (k + 1), WORD_LIMIT) + (k + 1) + 17 - 2 * k``. That is the header,
the reader's gaps and every record up to the last one of window frame ``k`` at
full load, less the two cycles per frame by which frame ``k`` is rewritten after
frame 0. Because ``W`` is at least 2, the largest term is that of frame ``j``,
the window frame that holds record number ``WORD_LIMIT`` at full load, or the
last window frame when the full-load window holds no more than ``WORD_LIMIT``
records. Without a word limit, ``P`` is ``(W - 1) * n + 19``. Mask words and the
trailer are not read from the ring and do not count in ``P``.

``D`` and ``R_F`` need no allowance for the registered inputs. The accept, the
counter frame, the releases that time the row writes and the stream handshake
all reach the rule one cycle after the pins, so every interval that the rule
compares keeps its length. The stream leaves one cycle after the reader reads
it, so the trailer that ends ``Q`` now comes one cycle later after the last
read of the ring, which errs on the safe side.

``Q`` is an 18-bit count that is 0 after reset and is updated at the end of every
cycle in two steps:

1. When every event accepted in earlier cycles has sent its trailer by the end
   of this cycle, ``Q`` becomes 0. Otherwise ``Q`` falls by 1, unless the stream
   stalled in the cycle (``o_axis_tvalid`` high and ``i_axis_tready`` low), and
   it never falls below 0.
2. When an accept for frame ``F`` was taken in the cycle, ``Q`` becomes
   ``max(Q, R_F) + E``, with ``Q`` from step 1. A dropped accept is not taken.
   When ``Q`` was 2^17 or more at the start of the cycle, the accept leaves
   ``Q`` as step 1 made it instead, to avoid a wrap.

The window term is ``Q + P > D`` with ``Q`` as updated, while the readout is not
idle, or the switch hold ``H`` described below. ``E``, ``P`` and ``D`` are
compared as signed numbers, so a negative ``D`` asserts the term whenever the
readout is not idle. The oldest frame is the worst case, because its records
are all written, so it can start as soon as the events before it have been
sent, and its window is the first to be rewritten. A newer frame can wait up to
``R_F`` for its records, and each of its window frames is rewritten two cycles
later per frame, which covers that wait. An accept for a frame ahead of the
counter can wait longer, and ``R_F`` counts that wait for the accepts behind it.

Apart from the switch hold, the window term is low in the cycle after an idle
cycle, whatever ``P`` and ``D`` are, so ``o_busy`` never stays asserted on an
idle readout for longer than that hold. An accept taken while the readout is
idle starts its event as soon as its window is written. Where ``P > D``, even
such a lone event can lose the end of its window (see "Busy guarantee").

The rule takes ``BEFORE``, ``AFTER``, ``WORD_LIMIT``, ``LATENCY`` and
``ALIGN_DELAY`` from the commit that the readout switches to at the write of
frame ``C``, and an accept adds the ``E`` in force when it is taken. Events
accepted before the switch were counted with the old ``E`` but can start with
the new window, so the switch hold keeps ``o_busy`` asserted until they have
left:

- ``H`` is set at the end of the cycle in which the readout switches and at the
  end of each of the three cycles after it.
- In later cycles, ``H`` is cleared at the end of a cycle in which the readout
  is idle.

``H`` is clear after reset. The window term is therefore low in the cycle after
any idle cycle that is neither the cycle of a switch nor one of the three cycles
after it. The busy unit checks that with an assertion. A test may rely on
``o_busy`` following the rule to the cycle, except in the eight cycles after
the write of frame ``C``. Accepts in reset are ignored and are not taken.

Busy guarantee
~~~~~~~~~~~~~~

An accept for frame ``F`` that is taken while ``o_busy`` is low is sent without
``DATA_LOST`` when all of these hold:

- ``P <= D`` at the settings in force.
- It arrives in counter frame ``F + LATENCY`` or later, that is not before the
  trigger word of frame ``F``, and no later than ``F + LATENCY + 512``.
- Every frame ``G`` of its window was written, that is released after the block
  took its sync, with neither ``G`` nor ``G + 30`` passed over.
- ``i_axis_tready`` stays high from its arrival until its trailer leaves.
- No other accept arrived in the cycle before it.
- No commit is pending or waiting to switch at its arrival, and none switches
  before its trailer leaves. No realignment happens in that time.

You can therefore stop accepts while ``o_busy`` is high, send at most one
accept in any two consecutive cycles, and rely on every event of an accept
taken while ``o_busy`` is low. One accept per frame, as the trigger words leave,
meets that spacing. An accept sent earlier than counter frame
``F + LATENCY`` is not covered itself, but its wait is counted in ``Q``, so it
does not put the covered accepts behind it at risk.

Backpressure delays every waiting event, and an event whose window is rewritten
meanwhile is flagged with ``DATA_LOST``. ``Q`` does not fall in a stalled cycle,
so ``o_busy`` stays asserted for as long as the waiting events still need, and
an accept taken after the stall while ``o_busy`` is low is covered again once
``i_axis_tready`` stays high.

``P <= D`` is the window bound. Without a word limit it reads

.. code-block:: text

    (W - 1) * n + 2 * BEFORE + 35 <= 2 * (INDEX_FRAMES + 30 + ALIGN_DELAY - LATENCY - 512)

At ``ALIGN_DELAY`` 8 in the large build, every window up to 63 frames meets it at
``LATENCY`` 360 or less, and at ``LATENCY`` 1,024 the largest symmetric window
that meets it is ``BEFORE = AFTER = 13``. Where the bound is not met, ``o_busy``
falls only when the readout is idle, so accepts that obey it are sent one at a
time. An accept for a frame late in its allowed range can then lose the end of
its window at full load, and the frames lost are left out and flagged with
``DATA_LOST`` as under "Full load". At ``LATENCY`` 1,024 and ``ALIGN_DELAY`` 8,
a lone full-load event for the oldest frame allowed loses frames ``F + 9`` to
``F + 20`` at ``BEFORE = AFTER = 20``, and ``F - 3`` to ``F + 31`` at
``BEFORE = AFTER = 31``.

With ``o_busy`` obeyed at full load and the bound met, you can take at least one
accept per ``E`` cycles on average. At a five-frame window that is one accept per
117 frames (94 in the small build), at ``LATENCY`` 128 and 1,024 alike, against
the one per about 109 frames (85) that the stream sustains, because ``E`` allows
for the reader's gaps. At ``LATENCY`` 1,024 and ``ALIGN_DELAY`` 8 with a
five-frame window, ``D - P`` is 876 cycles, so an accept is taken while three
full-load events and most of a fourth are still to be sent.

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
   * - 0x1030
     - ``HODO_HIT_THRESHOLD``
     - RW, shadow
     - 0
     - [12:0], MeV
   * - 0x1034
     - ``HODO_TILE_THRESHOLD``
     - RW, shadow
     - 0
     - [13:0], MeV
   * - 0x1038
     - ``HODO_PERSIST``
     - RW, shadow
     - 0
     - [2:0], persistence in frames minus 1
   * - 0x1040
     - ``MULT_CTRL``
     - RW, shadow
     - 0
     - [0] ``EN``
   * - 0x1044
     - ``MULT_EMIN``
     - RW, shadow
     - 0
     - [16:0], MeV
   * - 0x1048
     - ``MULT_EMAX``
     - RW, shadow
     - 0x1FFFF
     - [16:0], MeV
   * - 0x104C
     - ``MULT_NMIN``
     - RW, shadow
     - 0
     - [3:0]
   * - 0x1050
     - ``MULT_WINDOW``
     - RW, shadow
     - 1
     - [4:0], frames (1 to 16)
   * - 0x1054
     - ``MULT_MIN``
     - RW, shadow
     - 0
     - [6:0] ``TOP``, [14:8] ``BOTTOM``, [23:16] ``TOTAL``
   * - 0x1060
     - ``CALIB_CTRL``
     - RW, shadow
     - 0
     - [0] ``LED_EN``, [1] ``COSMIC_TOP_EN``, [2] ``COSMIC_BOT_EN``, [3] ``HODO_TOP_EN``, [4] ``HODO_BOT_EN``, [5] ``PULSER_EN``, [6] ``PULSER_RANDOM``
   * - 0x1064
     - ``LED_THRESHOLD``
     - RW, shadow
     - 0
     - [15:0], raw amplitude
   * - 0x1068
     - ``COSMIC_THRESHOLD``
     - RW, shadow
     - 0
     - [15:0], raw amplitude
   * - 0x106C
     - ``COSMIC_WINDOW``
     - RW, shadow
     - 0
     - [8:0], frames (0 to 256)
   * - 0x1070
     - ``PULSER_STEP``
     - RW, shadow
     - 0
     - [31:0], phase step or random threshold
   * - 0x1080
     - ``HIST_CTRL``
     - RW, shadow
     - 0x5
     - [3:0] ``ENERGY_SHIFT``, [4] ``FILTER_EN``, [25:16] ``FILTER_CRYSTAL``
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
   * - 0x1200 + 0x40i
     - ``PAIR_CTRL``
     - RW, shadow
     - 0
     - [0] ``EN``, [1] ``SUM_EN``, [2] ``DIFF_EN``, [3] ``EDIST_EN``, [4] ``COPLANAR_EN``
   * - 0x1204 + 0x40i
     - ``PAIR_EMIN``
     - RW, shadow
     - 0
     - [16:0], MeV
   * - 0x1208 + 0x40i
     - ``PAIR_EMAX``
     - RW, shadow
     - 0x1FFFF
     - [16:0], MeV
   * - 0x120C + 0x40i
     - ``PAIR_NMIN``
     - RW, shadow
     - 0
     - [3:0]
   * - 0x1210 + 0x40i
     - ``PAIR_SUM_MIN``
     - RW, shadow
     - 0
     - [17:0], MeV
   * - 0x1214 + 0x40i
     - ``PAIR_SUM_MAX``
     - RW, shadow
     - 0x3FFFF
     - [17:0], MeV
   * - 0x1218 + 0x40i
     - ``PAIR_DIFF_MAX``
     - RW, shadow
     - 0x1FFFF
     - [16:0], MeV
   * - 0x121C + 0x40i
     - ``PAIR_EDIST_F``
     - RW, shadow
     - 0
     - [15:0], MeV per mm (8 fractional bits)
   * - 0x1220 + 0x40i
     - ``PAIR_EDIST_THRESHOLD``
     - RW, shadow
     - 0
     - [16:0], MeV
   * - 0x1224 + 0x40i
     - ``PAIR_COPLANAR_MAX``
     - RW, shadow
     - 0xFFFF
     - [15:0], degrees (8 fractional bits)
   * - 0x1228 + 0x40i
     - ``PAIR_WINDOW``
     - RW, shadow
     - 4
     - [2:0], frames (0 to 4)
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
   * - 0x6000 + 4c
     - ``GEO_COL``
     - RW, shadow
     - build
     - Column ``c`` position, 0 to ``COLS``-1, see Geometry tables
   * - 0x6200 + 4r
     - ``GEO_ROW``
     - RW, shadow
     - build
     - Row ``r`` position, 0 to ``ROWS``-1, see Geometry tables
   * - 0x6400 + 4e
     - ``HODO_MATCH``
     - RW, shadow
     - 0
     - Match entry ``e``, 0 to ``2*TILES``-1, see Hodoscope
   * - 0x6600 + 4e
     - ``HODO_RANGE``
     - RW, shadow
     - 0
     - Range entry ``e``, 0 to ``4*TILES``-1, see Hodoscope
   * - 0x8000 + 0x20l + 4k
     - ``LINK_COUNT``
     - RO
     - 0
     - Counter ``k`` of link ``l``: 0 late, 1 missing, 2 duplicate, 3 incomplete, 4 protocol, 5 overflow, 6 unlocked, 7 flushed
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
     - Events, counted when the reader issues the trailer, which on a stalled
       stream is before it leaves
   * - 0x9304
     - ``L1A_DROP_COUNT``
     - RO
     - 0
     - Accepts dropped at a full queue
   * - 0x9308
     - ``TRUNC_COUNT``
     - RO
     - 0
     - Events with ``TRUNC_LIMIT`` or ``DATA_LOST``, counted with ``EVENT_COUNT``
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
   * - 0x9500 + 4s
     - ``SOURCE_COUNT``
     - RO
     - 0
     - Frames with trigger source ``s`` set before the prescaler, ``s`` 0 to 16
   * - 0xA000 + 4c
     - ``HIST_RATE``
     - RO
     - 0
     - Clusters seeded at crystal ``c``, read with three wait states, see
       Histograms
   * - 0xB000 + 4b
     - ``HIST_ENERGY``
     - RO
     - 0
     - Clusters in energy bin ``b``, read with three wait states, see
       Histograms

Out-of-range values are stored as written. ``HIT_WINDOW`` above 4 acts as 4.
``SINGLE_XMIN`` resets to -32, so cut 2 passes every cluster until it is set.
``HIST_CTRL.FILTER_CRYSTAL`` holds only the bits that a crystal index needs (10
in the large build, 8 in the small and 4 in the formal build), and the others
read 0.

The table window runs from 0x4000 to 0x7FFC. The word at address ``A`` is entry
``(A - 0x4000) / 4`` of the table bus, and only the entries of the tables listed
above are in the map. The singles registers are in the map for instances ``i``
below ``NUM_SINGLES``, and the pair registers for ``i`` below ``NUM_PAIRS``.

Interrupt status bits: [0] commit done, [1] commit refused, [2] sync mismatch,
[3] frame released with alignment error, [4] compact overflow, [5] late trigger
word, [6] L1 accept dropped, [7] event truncated. Bit 7 is set when the reader
issues the trailer of an event counted in ``TRUNC_COUNT``. ``o_irq`` is the OR
of ``IRQ_STATUS & IRQ_MASK``.

APB transfers
~~~~~~~~~~~~~

Every transfer completes in its first access cycle, without wait states, except
a read of a histogram bin (``HIST_RATE`` or ``HIST_ENERGY``), which takes three
wait states, and a read of a readout counter (``EVENT_COUNT``,
``L1A_DROP_COUNT`` or ``TRUNC_COUNT``), which takes one. ``PREADY`` is low in the
access cycles of the wait states and high in the next, which carries the data. A read returns the value that the register, counter or
bin held in the setup cycle. A write takes effect at the end of the access
cycle, and its checks use the state of that cycle. A transfer completes with
``PSLVERR`` and changes nothing in these cases:

- an access to an address not in the map, or not word-aligned,
- a write to a read-only register,
- a write with ``PSTRB`` other than 0xF,
- a write to a shadow register or table entry while a commit is pending,
- a write of 1 to ``COMMIT`` while a commit is pending.

Reads of write-only registers return 0 without error. Table reads return the
shadow copy.

A transfer that is in progress when reset begins, or whose setup phase falls in a
cycle in reset, is held with ``PREADY`` low while the master keeps ``PSEL`` and
``PENABLE`` high. It then completes as a transfer whose setup phase is the first
cycle after reset, in the second cycle after reset, in the third for a readout
counter read, or in the fifth for a histogram read. It completes once, so a write held over reset takes effect at
the end of that access cycle with the checks of that cycle, and never before
reset. A read returns the state of the first cycle after reset.

Commit
~~~~~~

Shadow registers and tables hold what software writes. The logic uses active
copies. Writing 1 to ``COMMIT`` picks the commit frame ``C = R + 72`` and sets
``PENDING``. Every unit copies the shadow to its active configuration at the
start of its own processing of frame ``C``, so every frame is processed entirely
under one configuration. When a lowered ``ALIGN_DELAY`` skips frame ``C``, a unit
switches at the first frame after ``C`` that it processes.

A link switches to the new calibration table and sample count at the first
record of frame ``C`` or later that arrives in time (reaches check 8 of
"Classification"), or in the cycle in which frame ``C`` or a later frame is
released, whichever comes first. The hit that causes the switch and every hit checked after it use the new
table, and every hit checked before it the old one. Records are checked in frame
order, and the lead of 72 frames exceeds the early limit of 64 frames plus the
check pipeline, so no record of frame ``C`` is checked before the commit is
requested. Every hit of frame ``C`` and later therefore uses the new table and
every earlier hit the old one, unless a relock takes the link back to a frame
before ``C``.
``PENDING`` clears at the 32nd release after the first release of frame ``C``
or later, which is the release of frame ``C + 32`` unless a lowered
``ALIGN_DELAY`` skipped frames, and the commit-done interrupt bit is set.

``ALIGN_DELAY`` and ``LATENCY`` are run constants. A commit request while
``CTRL.TRIG_OUT_EN`` is 1, whose shadow value of either differs from its active
value, is refused. A commit request before the block has taken its frame sync is
refused too. ``REFUSED`` and the commit-refused interrupt bit are set, and
nothing changes. A new ``ALIGN_DELAY`` takes effect from the release after
frame ``C``, and a new ``LATENCY`` for the words of frames ``C`` and later.
Only the request is checked, so software can set ``TRIG_OUT_EN`` again in the
next transfer. "Trigger word" gives the words that leave around the change.

Monitoring
~~~~~~~~~~

Every counter is 32 bits, wraps, and counts every event, several in one cycle
where they coincide. Counter reads return the snapshot copy. Writing
``MON_CTRL.SNAPSHOT`` copies every counter at the next phase 0, and
``MON_CTRL.CLEAR`` clears every counter then. With both bits set, the snapshot
takes the values before the clear. Events of the cycle in which the clear takes
effect are counted after it. The readout counters take the snapshot and the
clear one cycle later, because the readout unit registers them with the
accepts and the stream that it counts. A read of a readout counter set up in the
cycle of their snapshot returns the new copy. The histograms are cleared by the
same write in the same cycle, but they have no snapshot copy (see Histograms).

``SOURCE_COUNT`` ``s`` counts the released frames in which trigger source ``s``
of the table in "Trigger sources" is set, before the source map and the
prescalers, whether or not the frame's word leaves. A frame is counted in the
cycle in which ``TRIG_RAW_COUNT`` counts it, so a snapshot or clear divides the
frames at the same point for both.

Histograms
~~~~~~~~~~

Two histograms count the clusters that leave cluster finding. ``HIST_RATE``
``c`` counts the clusters whose seed is crystal ``c``. ``HIST_ENERGY`` ``b``
counts the clusters with ``b = min(E >> ENERGY_SHIFT, HIST_BINS - 1)``, where
``E`` is the 17-bit cluster energy (before the record field saturates) and
``HIST_BINS`` is 256 in the large and small builds and 16 in the formal build.
With ``HIST_CTRL.FILTER_EN`` set, only clusters whose seed is crystal
``FILTER_CRYSTAL`` enter the energy histogram, and the rate histogram still
counts every cluster. A cluster of frame ``F`` is binned with the ``HIST_CTRL``
value in force for frame ``F``, so a commit changes the binning from the
clusters of frame ``C`` on. Every bin is 32 bits and wraps.

Both histograms take every cluster, up to four in each cycle and eight in each
frame, in every frame, and lose none. The bins are held as the sum of a word in
a one-port RAM and a small pending counter per bin. Every cluster is added to
the pending counter of its bin at once. A sweeper visits the RAM rows in turn,
eight bins a row, and moves their pending counts into the RAM. Histogram reads
take the RAM port before the sweeper, but an APB setup cycle never follows
another, so the sweeper needs at most seven cycles for a row (the read, three
cycles for the RAM data, the write and one cycle lost to a read before each of
its two accesses). A pending counter
is wide enough for every cluster that its bin can take in one full sweep (four a
cycle in an energy bin, one every other cycle in a crystal), so no count is ever
lost.

A read returns the exact count at its setup cycle: the RAM word, the pending
count and any count that the sweeper is moving at that moment. The RAM returns
the row in the third cycle after the setup cycle, and the sum is ready in the
fourth, which is why the read takes three wait states. A sweeper write or a
clear that falls in those wait states does not change the count that the read
returns. A cluster counts
in every read whose setup cycle is at least two cycles after the cycle in which
it leaves cluster finding, and in no earlier read. The clusters of frame ``F``
leave cluster finding in cycle ``T_(F+4) + 12`` for the top half and
``T_(F+4) + 13`` for the bottom half, so reads count them from setup cycle
``T_(F+4) + 14`` and ``T_(F+4) + 15`` on.

``MON_CTRL.CLEAR`` clears both histograms in the cycle in which it clears the
counters. Clusters that leave cluster finding in the cycle before the clear or
later count after it, and earlier clusters are dropped. A read whose setup cycle
is the clear cycle returns the count before the clear. ``MON_CTRL.SNAPSHOT`` has
no effect on the histograms, and a histogram read always returns the live count,
so bins read one after another while clusters arrive come from different
instants. Reset clears both histograms, and clusters are not counted while the
block is in reset.

Reset
-----

``i_rst_n`` passes a two-stage synchronizer and a two-level registered
distribution before it reaches the logic, so the block follows the pin
``RESET_PIN_DELAY`` (4) cycles late. The block is in reset in cycle ``t`` when
``i_rst_n`` was low in cycle ``t - 4``. The first cycle after reset is the first
cycle that is not in reset. In the four cycles after the pin falls the block
still runs normally. A pulse of ``n`` cycles puts the block in reset for ``n``
cycles, starting four cycles after the pin falls, so with a pulse of four cycles
or more the block is still in reset in the four cycles after the pin rises. A
pulse of one cycle is a full reset. After power-up the state of the
block is unknown until its first cycle in reset. Outputs depend on ``i_rst_n``
only through registers, and each output takes its reset value in the first cycle
in reset. The control outputs ``o_trig_valid``, ``o_busy``, ``o_axis_tvalid``,
``o_pready``, ``o_pslverr`` and ``o_irq`` have the reset value 0. The data
outputs have no reset value and are only defined with their valid or ready.

``i_sync_valid`` and ``i_sync_frame`` are registered at the port. The timing
above is at the pins, so the cycle in which ``i_sync_valid`` is high is still
phase 0 of frame ``i_sync_frame``. A pulse in a cycle in reset is ignored.

The table gives what each port does in cycles in reset and in the first cycle
after reset.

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

An event that is being sent when reset begins is cut off. ``o_axis_tvalid``
falls in the first cycle in reset without a handshake of the word it held, and
the event has no trailer and no ``o_axis_tlast``. A receiver that is not reset
with the block must drop the words since the last ``o_axis_tlast`` when a header
follows them. Accepts waiting in the queue are lost and not counted as dropped,
and the event number restarts at 0 with the first event after reset.

Reset clears the frame counter, the sync, the link locks, the link buffers and
frame states, every counter, the histograms, the queues, the ring pointers, and
the shadow and active configuration, which take the reset values of the register
table. The geometry tables return to their defaults and the hodoscope tables to
0. Calibration table data other than the enable bits is not reset. The ring
contents are not reset, but nothing written before a reset is ever sent after
it.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A link record of frame ``F`` in cycle ``T_F - 11``, or in ``T_F - 10``
     - In time, or late
   * - A link record, sync records included, in the cycle of the frame sync pulse
     - Dropped and counted as ``UNLOCKED``
   * - A hit checked while the release of an earlier frame frees entries
     - Entries of frames released in the arrival cycle or before are free for it
   * - The first record of frame ``C`` or later on a link and the release of frame ``C`` in one cycle
     - The link switches once, and the record uses the new table
   * - A commit that changes ``ALIGN_DELAY`` and records in flight
     - Records that arrived in cycle ``T_C - 9`` or before are flushed for frames after ``C``, later ones are kept
   * - ``COMMIT`` written in the cycle in which ``PENDING`` clears
     - Refused with ``PSLVERR``, because the write sees ``PENDING`` of its own cycle
   * - ``MON_CTRL.CLEAR`` and counter events in the same cycle
     - The events of that cycle count after the clear
   * - A histogram read and a cluster of the same bin
     - The read counts the cluster when its setup cycle is at least two cycles after the cluster leaves cluster finding
   * - A histogram read whose setup cycle is the cycle of ``MON_CTRL.CLEAR``
     - The read returns the count before the clear
   * - A histogram read and the sweeper on the same row
     - The read returns the exact count, whichever part of it the RAM holds
   * - A sweeper write of the row of a histogram read in one of its wait states
     - The read returns the count at its setup cycle
   * - ``MON_CTRL.CLEAR`` in one of the wait states of a histogram read
     - The read returns the count at its setup cycle, before the clear
   * - ``IRQ_STATUS`` write of 1 and a new event on the same bit in one cycle
     - The bit stays set
   * - L1 accept at a full queue in the cycle an entry leaves
     - Dropped
   * - Sync pulse in a cycle ``t`` with ``i_rst_n`` low in cycle ``t - 4``
     - Ignored
   * - Sync pulse in a cycle not in reset, with a cycle in reset among the next four
     - Taken, and then cleared by the reset
   * - Read of ``FRAME`` or ``SYNC_STATUS`` set up in the cycle of the first sync pulse, or in the next cycle
     - The state before the sync, or the synchronized state with the counter at ``S``
   * - ``COMMIT`` write set up in the cycle before the first sync pulse, or in the pulse cycle
     - Refused as before sync, or taken with ``C = S + 72``
   * - APB transfer in progress when reset begins, or whose setup phase is in a cycle in reset
     - Held with ``o_pready`` low, and completed as if its setup phase were the first cycle after reset, a histogram read with its three wait states
   * - Event on the stream when reset begins
     - Cut off without trailer or ``o_axis_tlast``, and the event number restarts at 0
   * - Table write and calibration of a hit on the same entry
     - The hit uses the active copy, and the write goes to the shadow copy
   * - ``CTRL.TRIG_OUT_EN`` cleared in the cycle a word leaves
     - The word follows ``TRIG_OUT_EN`` of its own cycle
