Design review
=============

The architecture was reviewed before design work by readers who took no part in
it and had only the requirements and the architecture. They worked concrete
cases through it and reported only faults they could show with a failing case.
A second reading of the same kind followed. Every fault below was fixed in the
architecture or the specification before the affected RTL was written, except
where the table says otherwise. Rows 15 to 19 come from a review of the same kind
of the later change to the link buffer, the commit lead and the memory mapping.
Rows 20 to 28 come from a review of the same kind of the change to the reset
distribution, the position records and the pair arithmetic. Rows 29 to 33 come
from a review of the same kind of the registered memory ports and the ``o_busy``
window term. That reader had the requirements, the architecture and the changed
specification, and no RTL. Rows 34 to 49 come from no review. Row 34 was listed
among the known issues of the README until it was specified, rows 35 and 36
were found while the model of the busy rule was written, row 37 comes from the
layout of the readout unit, row 38 from a top-level test of the busy rule and
row 39 from the references that the equivalence proofs read. Rows 40 to 49
come from top-level runs of legal input against the specification after
release 1.0, from the tests written for them and from a reading of the layout
flow, and were fixed in the RTL, the specification or the flow.

The last column names the make target of the test that covers the case. A
unit test runs as ``make test-NAME`` and a top-level scenario as
``make test-top-NAME``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - 1
     - Candidate ``t`` evaluated at the release of ``t+K``. A commit lowering
       ``K`` from 4 to 1 needs two candidate frames at each of three releases, so
       three frames of seeds are lost, and unit offsets depend on ``K``.
     - High
     - Candidate ``t`` is always evaluated at the release of ``t+4``, and ``K``
       only masks the window. Every unit offset is constant.
     - ``test-top-commit_burst`` and ``test-seed`` (commits changing K), ``test-top-late_words_k0`` (latency at K = 0)
   * - 2
     - A staging window of 8 frames gives a frame 16 read cycles, so 16 hits, or
       16 tiles and 3 aux records, read one per cycle miss the release.
     - Medium
     - Staging window of 12 frames (24 cycles). It became 14 frames (28 cycles)
       when the calibration pipeline was deepened to meet the clock.
     - ``test-link_rx`` (bursts at the latest arrival)
   * - 3
     - With ``ALIGN_DELAY`` 88 and a link two frames behind at two records per
       frame, 158 records wait against 128 slots, and an overflow drop marked no
       frame.
     - High
     - Link latency bounded so that at most 64 frames wait in the buffer. An
       overflow drop marks its frame.
     - ``test-link_rx`` (both latency bounds, overflow beyond the bound)
   * - 4
     - Frame index and ring reached back only 1,024 frames. At ``LATENCY`` 1,024
       with a long window every event lost its window, and without a frame tag
       the index returned newer frames as older ones.
     - High
     - Frame index of 2,048 entries with 16-bit frame tags, turnaround bounded,
       data beyond the ring's reach flagged.
     - ``test-top-latency_max``
   * - 5
     - With the stream stalled for 1,100 frames in mid-event, the writer laps the
       ring and newer records with the same 10-bit time fields follow a header
       that said "not truncated".
     - High
     - Every word is checked against the writer's position as it is read, and
       the event ends with a trailer that holds the word count and flags.
     - ``test-readout`` (stall of more than the ring in mid-event)
   * - 6
     - After a reset in mid-traffic the trigger ring and frame index return words
       and entries written before the reset.
     - High
     - Words exist only for frames released since reset, and index entries are
       checked by frame tag and a reset-cleared count.
     - ``test-top-reset_mid``, ``test-trig_out`` and ``test-readout`` (reset with words and records in flight)
   * - 7
     - Energy-distance decided from the CORDIC radius fails a cluster exactly on
       the boundary (R = 50 mm, F = 4, E = 100, threshold 300).
     - High
     - Decided in integers from the exact centroid, with
       ``F^2 * (SX^2 + SY^2) >= 2^24 * D^2 * E^2``.
     - ``test-pair`` (the boundary case with the threshold and the factor one
       step either side, and random clusters against a floating-point
       evaluation away from the boundary)
   * - 8
     - Buffered clusters carried values formed under the old energy-distance
       factor, so a pair straddling a commit mixed two configurations.
     - Medium
     - A pair is judged entirely under its own frame's configuration. Every
       cluster carries its decisions under the pending parameters too, and a
       pair takes those of a cluster from before the switch.
     - ``test-pair`` (a commit changing the factor, the threshold and the energy
       cuts with buffered clusters on both sides of ``C``)
   * - 9
     - The threshold-table rebuild needs about 66 cycles against a commit lead of
       64 cycles.
     - Medium
     - Commit lead of 48 frames (96 cycles), since raised to 72 frames (row 17).
     - ``test-single`` (new coefficients in mid-traffic)
   * - 10
     - After a reset of the block alone, its frame counter restarts at 0 while the
       front ends run on. Every record then looks late or early for ever, and
       trigger-word tags and L1 accepts disagree with the system's numbering.
     - High
     - Frame sync input. After reset the counter waits for the system frame
       number, and link records are dropped and counted as unlocked until then.
     - ``test-top-reset_mid``, ``test-link_rx`` (reset in mid-traffic)
   * - 11
     - An L1 accept held in the queue by about 65,536 frames of backpressure
       matches a 16-bit frame tag of a newer frame and returns its records,
       unflagged.
     - High
     - Every queued accept tracks whether its window is written and whether it
       has left the index, frame by frame. An expired accept is sent as a flagged
       event without records.
     - ``test-readout`` (accept held until its window leaves the index)
   * - 12
     - At full load (22 words per frame) a ring of 16,384 words holds 744 frames,
       so at ``LATENCY`` 1,024 every event has lost its triggered frame.
     - High
     - One ring row per frame of the index, which covers the frame index at the
       worst-case load. The ring is 81,920 words in the large build and 65,536 in
       the small build.
     - ``test-top-full_load_latency_max``
   * - 13
     - Records are read from the link buffer in order and only for frames in the
       staging window. With a 12-frame window, two consecutive
       frames of 16 hits on one link leave the second frame's last ten hits late,
       so the buffer absorbs only about 20 records of backlog.
     - Medium
     - Hits are checked and calibrated as they arrive and stored in the link
       buffer, which is read whole at the release of each frame. There is no
       staging window, so a burst that fills all 128 entries is absorbed.
     - ``test-link_rx`` (eight frames of 16 hits at the latest arrival),
       ``test-top-link_burst``, ``test-top-link_burst_all``
   * - 14
     - A link about 200 frames behind is compared modulo 256 with the release
       pointer, looks 56 frames early, and is merged into frames 256 later
       without any flag.
     - High
     - Each link extends its frame numbers to 16 bits from its own sequence, a
       record more than 128 frames behind unlocks the link, and only a sync
       record relocks it.
     - ``test-link_rx`` (links 100 and 200 frames behind)
   * - 15
     - A commit lowers ``ALIGN_DELAY`` from 88 to 40. Frames ``C+1`` to ``C+48``
       are never released, their entries stay at every buffer head and every
       buffer overflows for good. Raising it releases ``C-47`` to ``C`` a second
       time, empty and unflagged.
     - High
     - A change of ``ALIGN_DELAY`` is a realignment. Buffers and checkers are
       flushed and the dropped entries counted, a lowered value skips frames, a
       raised value pauses release, and no frame is released twice.
     - ``test-top-realign_lower``, ``test-top-realign_raise``, ``test-link_rx``
       (realignment)
   * - 16
     - At full load a ring banked so that the writer fills every port cycle of
       every bank leaves the reader no cycle, so every event is truncated.
     - High
     - One ring row per frame, written whole in phase 0 on one-port macros.
       Phase 1 belongs to the reader. The index holds the frame number and the
       word count.
     - ``test-top-full_load``, ``test-top-full_load_latency_max``,
       ``test-readout`` (row overwrite and full-rate reads)
   * - 17
     - A link runs 66 frames early. Its one-hit frame is dropped as early, but
       the checker has seen its last record, so the frame is released complete
       and unflagged. A last hit that arrives two cycles before the release
       passes the checker and is dropped late at the write.
     - Medium
     - Every drop is decided at the checker against the release pointer as it
       will stand at the write, and a frame is complete only when its last
       record is stored. The commit lead is 72 frames, beyond the early limit of
       64 frames and the checker pipeline.
     - ``test-top-link_limits``, ``test-link_rx`` (early and late limits)
   * - 18
     - After a reset of the block alone the counter restarts at 0 while the
       front ends run on, so every record is early or late for good.
     - High
     - The frame sync input of row 10.
     - ``test-top-reset_mid``, ``test-top-reset_burst``
   * - 19
     - One aux register per line on a hodoscope link that runs 10 frames early
       keeps only the latest LED record, so the LED trigger of an earlier frame
       is lost.
     - Low
     - Aux entries stay in the buffer with their frame, and the read of a
       hodoscope link covers 16 tiles and 3 aux entries.
     - ``test-top-link_burst_all`` (hodoscope link 10 frames early with aux
       records in every frame)
   * - 20
     - At ``LATENCY`` 1,024 with ``BEFORE = AFTER = 31``, ``ALIGN_DELAY`` 8,
       full load and ``o_axis_tready`` high, an accept for ``F`` that finds the
       queue empty loses frames ``F+26`` to ``F+31``. A frame of 38 words takes
       38 stream cycles while the writer rewrites a row every two cycles. With
       rows of 30 words nothing was lost.
     - Medium
     - No RTL change. A wider stream or a deeper ring would change the port or
       the macro count. The specification gives the bound within which a window
       is complete at full load, and frames beyond it are left out with
       ``DATA_LOST`` and never replaced by newer words.
     - ``test-top-full_load_window_loss`` (the bound in the small build, where a
       63-frame window at ``LATENCY`` 1,024 loses frames only behind an event
       in progress)
   * - 21
     - A full-load event of five frames is 213 words in the large build (166 in
       the small build), so the stream sustains one accept per about 106 frames.
       ``o_busy`` rises at 12 waiting accepts, yet at ``LATENCY`` 1,024 the window
       of an accept that finds nine waiting can already be overwritten.
     - Medium
     - At first no RTL change, with the rate and the bound specified. Later
       ``o_busy`` gained the window term of "Busy", a drain bound of the
       accepted events against the rewrite of the oldest window an accept may
       name (rows 29 to 31).
     - ``test-top-full_load_accepts`` and
       ``test-top-full_load_accepts_latency_max`` (accepts within the rate, every
       event complete), ``test-top-full_load_window_loss`` (the bound)
   * - 22
     - An APB transfer set up in cycle ``p+3`` has its access phase in ``p+4``,
       the first cycle in reset, and the master holds ``PSEL`` and ``PENABLE``.
       Whether it completes after reset, as what, and whether a write takes
       effect was not specified.
     - Medium
     - No RTL change. Reset clears the access register, so the held access phase
       is decoded as a setup in the first cycle after reset, and ``PREADY`` is
       gated low in reset at the port. The transfer completes once, after reset,
       with the state after reset. This is now specified.
     - ``test-top-reset_held_apb`` (a read and a write set up in the last cycle in
       reset), ``test-top-reset_held_before`` (a write set up in the cycle before
       reset, read back after it)
   * - 23
     - A histogram read held over reset completed in one cycle by "APB
       transfers" and in another by "Concurrent requests".
     - Low
     - Both sections now give the RTL's cycle: ``PREADY`` rises in the fifth
       cycle after reset, after the read's three wait states.
     - ``test-top-reset_held_before`` (a histogram read set up in the cycle
       before reset)
   * - 24
     - The sync pulse at the pin in cycle ``s`` reaches the logic in ``s+1``. A
       ``COMMIT`` write or a ``FRAME`` or ``SYNC_STATUS`` read set up in ``s`` or
       ``s+1`` was not specified.
     - Low
     - Specified from the RTL. A read set up in ``s`` returns the state before
       the sync and one set up in ``s+1`` the synchronized state. A ``COMMIT``
       write with its access phase in ``s`` is refused, and one set up in ``s``
       or later is taken with ``C = S + 72``.
     - ``test-top-sync_apb_edges``
   * - 25
     - A reset in mid-event drops ``o_axis_tvalid`` without a handshake, the event
       ends without trailer or ``o_axis_tlast``, and event numbers restart. None
       of this was specified.
     - Low
     - Specified as the RTL does it, with the rule for a receiver that is not
       reset with the block. Finishing the event during reset would break the
       rule that no port is active in reset.
     - ``test-readout`` (reset in mid-event)
   * - 26
     - The specification gave the word-ready cycle as both "60 cycles after
       release" and "end of counter frame ``F + ALIGN_DELAY + 30``", which differ
       by a cycle, and did not relate it to the restaged pair latency.
     - Medium
     - Reconciled from the RTL. Sources of frame ``F`` must arrive by
       ``T_(F+29)`` and the word is formed in ``T_(F+30)``, which is ``T_F + 60``.
       "Pair" gives the latency of 8 cycles, so pairs of frame ``t`` are decided
       in ``T_t + 55``, three cycles before the deadline.
     - ``test-top-pair_latency_edge``, ``test-top-late_words_k0``, and the
       source deadline assertions of every top-level test
   * - 27
     - The "Concurrent requests" row on sync pulses in the four cycles after the
       pin rises is wrong for pulses shorter than four cycles, which put the
       block in reset for fewer cycles.
     - Low
     - The rows now name a cycle ``t`` with the pin low in cycle ``t-4``, and the
       reset section gives the length of reset for a pulse of ``n`` cycles.
     - ``test-top-reset_pulse`` (sync pulses in the four cycles after each edge
       of a one-cycle pulse), ``test-top-reset_edges``
   * - 28
     - Row 12 still gave a ring of 65,536 words, and the build table lacked the
       number of pair instances.
     - Low
     - Row 12 gives both ring sizes, and the build table lists ``NUM_PAIRS``.
     - Not covered, as these are document figures.
   * - 29
     - A commit raises ``BEFORE`` and ``AFTER`` from 2 to 12 at ``LATENCY``
       1,024 and ``ALIGN_DELAY`` 8 while four accepts wait. The drain bound
       counted them at the old event bound (234 cycles each) but they are sent
       at the new one (about 978), so ``o_busy`` falls while the queue still
       holds about 2,200 cycles of words, and the next accept for the oldest
       frame loses its whole window. Raising ``WORD_LIMIT`` does the same.
     - High
     - ``o_busy`` is held from a readout switch until every event accepted
       before it has sent its trailer (the switch hold ``H`` of "Busy").
     - ``test-readout`` (switch from 2 and 2 to 12 and 12, and ``WORD_LIMIT``
       from 100 to 4,095, each followed by an accept for the oldest frame)
   * - 30
     - An accept names a frame 600 frames ahead of the counter. The wait bound
       assumed an accept no newer than ``F + LATENCY``, so the drain bound grew by
       one event while that event waits about 1,288 cycles for its window, and
       an accept for the oldest frame taken behind it loses every frame.
     - Medium
     - The wait bound is worked out for each accept from its own frame,
       ``R_F`` in "Busy", as a signed 16-bit difference.
     - ``test-readout`` (an accept 600 frames ahead, then an accept for the
       oldest frame)
   * - 31
     - At ``LATENCY`` 1,024, ``ALIGN_DELAY`` 8 and ``BEFORE = AFTER = 13`` the event
       bound exceeds the deadline, so ``o_busy`` never falls, although a lone
       accept for the oldest frame is complete with 99 cycles to spare. The rule
       compares the trailer with the rewrite of the first window frame, while the
       last record word only has to beat the rewrite of the last frame.
     - Medium
     - The window term compares the drain bound plus the frame bound ``P`` of
       "Busy" with the deadline, that is the last record of the binding window
       frame with that frame's own rewrite, and is low on an idle readout at
       every setting. Where even a lone event cannot meet ``P <= D``, accepts
       that obey ``o_busy`` are sent one at a time and the lost end of each is
       flagged with ``DATA_LOST``.
     - ``test-readout`` (``LATENCY`` 1,024, ``ALIGN_DELAY`` 8 and
       ``BEFORE = AFTER`` of 13, 20 and 31, six accepts for the oldest frame
       each, and an idle readout), assertion ``a_idle_window_low``
   * - 32
     - The trigger ring is read two frames ahead of the word's exit. At
       ``LATENCY = ALIGN_DELAY + 31`` the read is requested one cycle before
       the word of that frame is formed, so the slot still holds the word of
       frame ``F - 1,024``.
     - Medium
     - No change. The ring checks the frame tag of the slot and takes a word
       formed in the cycle of its data from the finalize register, so the word
       leaves on time as specified.
     - ``test-top-latency_edge_wrap`` (``ALIGN_DELAY`` 8, ``LATENCY`` 39, 1,150
       frames so that every slot holds an older word), ``test-trig_out`` (one
       step either side of ``ALIGN_DELAY + 31``)
   * - 33
     - "Full load" said that an event at ``LATENCY`` 1,024 and a five-frame
       window is complete behind nine events, and that the stream sustains one
       accept per 107 frames (83 in the small build). With the header seven
       cycles after its accept and four or five idle cycles after each header,
       nine events miss the bound by 15 cycles and the rate is about 109 (85).
       The formal build's reason for having no window term was also wrong.
     - Low
     - The figures were recomputed. The formal build has no window term because
       the deadline is negative at every setting.
     - ``test-top-full_load_window_loss`` (the bound),
       ``test-top-busy_full_load_latency_max`` (the accept rate)
   * - 34
     - A commit raises ``ALIGN_DELAY`` from 8 to 48 at ``LATENCY`` 39. Releases
       pause for 40 frame periods, so the words of frames ``C - 29`` to ``C`` are
       formed 80 cycles after ``T_F + 60``. Read with the value under which frame
       ``F`` was released, the specification made these words due in phase 0 of
       counter frame ``F + 39``, before they are formed, so each was lost without
       a count, and the reference model expects no word for them. When the
       output could be enabled again after such a commit was not specified
       either.
     - Medium
     - Specified from the RTL, which was not changed. The value under which
       frame ``F + 30`` is released decides, so these words leave late in phase 1
       of counter frame ``F + 79`` and are counted, and they leave on time at
       ``LATENCY`` 79 or more. ``TRIG_OUT_EN`` can be set again in any cycle
       after the ``COMMIT`` write. Two assertions of the unit check the
       formation cycle and that an on-time word is formed before it is due.
     - ``test-trig_out`` (raises of 1, 8 and 40 frames at ``LATENCY`` of the old
       and the new ``ALIGN_DELAY + 31``, and one that lowers ``LATENCY`` to 16 in
       the same commit, every word of frames ``C - 40`` to ``C + 40`` checked at
       its cycle)
   * - 35
     - "Busy" gave no width for the drain bound ``Q`` and did not say that an
       accept leaves ``Q`` unchanged once it reaches its top bit, so a model
       could not follow the unit after many accepts for frames far ahead of the
       counter.
     - Low
     - ``Q`` is an 18-bit count, and at 2^17 or more an accept leaves it as the
       count-down step made it.
     - Not covered, no test drives ``Q`` to 2^17
   * - 36
     - "Full load" said that frames ``F + 26`` to ``F + 31`` are lost at
       ``LATENCY`` 1,024 and ``BEFORE = AFTER = 31`` without saying that the
       accept arrives in counter frame ``F + LATENCY``. An accept for the oldest
       frame allowed loses frames ``F - 3`` to ``F + 31``.
     - Low
     - Both cases are stated, the second under "Busy guarantee".
     - ``test-readout`` (the 31 and 31 case expects ``DATA_LOST`` on every
       event)
   * - 37
     - An input pin of the readout unit that reaches a register directly and
       also starts a long path gets its hold buffers on the net that the long
       path shares. In ``readout_macros`` the path from ``i_rel_frame[1]``
       through the comparison with ``i_commit_frame`` to the enable of
       ``staged_frame_r[7]`` passed 32 hold buffers (1,113 ps) and missed
       setup by 46.2 ps at WC. Registering five of the inputs moved the miss
       to ``i_mon_clear``.
     - High
     - Every input of ``tct_readout`` but the clock and reset enters a
       register in ``tct_readout_input`` before any logic, and the stream
       pins leave from a register slice in ``tct_readout_output``. The ready
       pin selects the loads of that slice and is the one input that drives
       more than flop D pins. Hold repair may use the kit's hold buffers, so
       that the 2,904 input bits fit within its buffer limit. The latencies
       at the ports moved by one or two cycles, and the busy guarantee now
       asks for at most one accept in two consecutive cycles.
     - ``make pnr`` (``readout_macros`` +269.4 ps setup at WC and +9.8 ps
       hold at BC on commit ``f4d9a1c``, with 8 pins past the slew limit
       and none past the capacitance limit), ``make pnr-readout``,
       ``test-readout``,
       ``test-top-busy_full_load``, ``test-top-full_load_window_loss``
   * - 38
     - A commit at ``C`` = 1,408 lowers ``ALIGN_DELAY`` from 48 to 8, so
       the releases jump past ``C`` and ``PENDING`` stays set while frames
       after ``C`` are read. The readout took the shadow again after each
       switch and switched every five frames, and the busy switch hold held
       ``o_busy`` for four cycles in every ten. The gather also marked the
       frame read at the release that skips it as released, because the
       skipped bits clear only at that edge, so that frame was written.
     - Medium
     - The readout takes the shadow once per commit and switches at the
       first frame written at or after ``C``, and the gather leaves out a
       frame that the release of the same cycle skips. An assertion in
       ``tct_readout`` checks that no commit switches the readout twice.
     - ``test-top-busy_window_20``, ``test-top-realign_lower``
   * - 39
     - The equivalence reference of ten layouts holds an open value. A
       switch flag set by ``if (!pending) ... else if (switch) ...`` in a
       clocked block becomes a multiplexer with an x default, and the pair
       judge selects a candidate by a 5-bit index into 20-entry vectors. The
       RAM wrappers' flop arrays are indexed by an unreset address register,
       which past the last entry of an array of other than a power-of-two
       depth reads an x. The proofs then let those values take any value.
     - Low
     - Every such flag takes its next value in a plain ``else`` branch, the
       reader's scan frame takes a next-state value with a default, the pair
       candidate is selected by compare over its entries, and the flop arrays
       decode their addresses over their entries, so an address past the end
       reads zero and writes nothing. No reference holds an open value, and
       every proof runs without free values in the source.
     - ``make pnr`` (all 16 equivalence proofs), ``test-ram``, ``test-pair``
   * - 40
     - A commit lowers ``LATENCY`` from 256 to 200 at ``C`` = 893, and a
       second commit that changes only a threshold follows at ``C`` = 1,000.
       While it is pending, the ring schedules every frame before it with the
       active ``LATENCY``, so the word of frame 885 leaves at 1,085 in place
       of that of frame 829. With ``LATENCY`` raised and then lowered 190
       frames later, 35 words due at ``F + 256`` never leave. The unit kept
       only two ``LATENCY`` values.
     - High
     - The trigger ring keeps a queue of ``LATENCY`` generations, one per
       commit, sized for the closest commits that the commit rules allow. The
       oldest waiting generation takes over at its ``C + LATENCY``, and a
       frame is read only under the generation it belongs to.
     - ``test-trig_out``, ``test-top-latency_lower_then_commit``,
       ``test-top-latency_raise_then_lower``
   * - 41
     - ``ALIGN_DELAY`` lowered from 48 to 36 at ``C`` releases frames
       ``C - 17`` to ``C`` and their ``F + 30`` up to 24 cycles before
       ``T_F + 60``. The gather read each frame at the release of ``F + 30``,
       before its calibration and trigger records had arrived, and wrote the
       row empty without ``DATA_LOST``.
     - High
     - The records of such a frame are written at ``T_F + 69``, nine cycles
       after its trigger word is formed, as "Readout" now states. The readout
       keeps each release for 30 frames to find these frames, and the gather
       holds 64 frames, because records of frames up to 55 later can arrive
       before such a frame is read.
     - ``test-readout``, ``test-top-readout_lower_led``
   * - 42
     - A link stores nothing for 32,768 frames or more, sending an empty
       record in every frame, and then sends hits again. The last frame
       stored, compared in 16 bits, then looks ahead of every new frame, and
       every hit is dropped as ``DUPLICATE`` until 65,536 frames have passed.
       A record exactly 65,536 frames after the last in-time frame was taken
       for that frame.
     - High
     - The checker forgets each remembered frame once the release pointer has
       passed it, so every comparison lies within the release window. A link
       whose ``cur`` falls 24,576 frames behind counts as stale, as "Link
       lock" states. Assertions check that remembered frames stay near the
       release pointer.
     - ``test-link_rx``, ``test-top-link_quiet_spell``,
       ``test-top-link_late_wrap``
   * - 43
     - A link stores a hit of ``F + 5`` on channel ``c``, a sync record
       relocks it to ``F``, and frames ``F`` to ``F + 5`` each bring a hit on
       ``c``. The second hit of ``F + 5`` is stored too, and the reader ORs
       both energies into the channel.
     - High
     - Check 10 drops every hit and aux record of a revisited frame and marks
       the frame, and check 9 counts the entries stored in the current visit,
       as "Classification" now states. An assertion in the link buffer checks
       that no frame holds two entries of one channel or aux line. Both link
       protocol models check the new rule.
     - ``test-link_rx``, ``test-top-link_relock_revisit``, ``make model``
   * - 44
     - ``ALIGN_DELAY`` lowered from 81 to 47 in the formal build, and an
       accept for frame ``C - 37`` whose window was written before the jump.
       The reader judged each group read by the distance of its frame to the
       writer's frame, which the jump moved past rows that were never
       written again, so intact frames were left out with ``DATA_LOST``.
     - Medium
     - The reader marks the rows that the writer writes while an event is
       read, and judges every index check and group read by the index rule
       and those marks.
     - ``test-readout``, ``test-top-readout_lower_index``
   * - 45
     - The same jump while an accept waits in the queue behind a stalled
       stream. The queue expired the accept by the writer's frame number and
       sent it without records, although every row of its window was intact.
     - Medium
     - An accept expires when the writer is past its window and the last
       ``INDEX_FRAMES`` frames were written without a gap, or when it has
       waited 24,576 frames, which keeps a row from being read for a frame
       65,536 later.
     - ``test-readout_formal``
   * - 46
     - A read of ``GEO_COL`` entry 0 set up in the cycle after the write of
       0xFFFFFFFF returned 0xFFFFFFFF, because the register block bypassed
       the unit with the whole write data. The same held for ``GEO_ROW``,
       ``HODO_MATCH`` and ``HODO_RANGE``.
     - Low
     - The bypass keeps only the bits that the table holds.
     - ``test-hist``, ``test-top-table_read_after_write``
   * - 47
     - Three assertions stopped simulations on legal input:
       ``a_record_in_window`` compared a record still in the group read
       pipeline with the window of the next event, ``a_covered_complete``
       counted frames that the writer stepped over without writing, and
       ``a_active_only_at_switch`` took the reload of the defaults by a reset
       for a switch.
     - Low
     - Each record carries its event's window through the pipeline, the
       writer's position steps only on rows written, and the geometry check
       skips the first cycle after reset.
     - ``test-top-readout_queue_stall``,
       ``test-top-busy_covered_passed_over``,
       ``test-top-busy_covered_before_sync``,
       ``test-top-reset_after_geometry_commit``
   * - 48
     - In the formal build every word is late, so after a commit the ring
       keeps its last on-time words. 65,536 frames later their slots match
       the counter's frames again, and eight words left on time before their
       frames were released.
     - Medium
     - A late word clears the written mark of its ring slot.
     - ``test-top-latency_commit_wrap``
   * - 49
     - The equivalence step of ``make pnr`` switched its proof to let the
       reference's open values take any value whenever the reference held
       one, and still reported the netlist as equivalent.
     - Low
     - The step fails when the reference leaves values open, and the result
       names the mode of the proof.
     - ``make pnr``
