# Readout order proof, split at the gather output and the output buffer
#
# The property is that readout returns each record in its window once and in
# order. It is proved in parts that meet at the gather's output, with the same
# record encoding on both sides (tct_readout_check_pkg.sv), and at the input of
# the reader's output buffer. Each record word is built from its frame, half
# and slot, so that every record can be told apart.
# No commit is made, so the reset window (2 frames before, 2 after, 4095
# records) holds. Pair, multiplicity and calibration records are not fed, and
# frames are released in order, with pauses but without the skips of a lowered
# ALIGN_DELAY.
#
# gather_frames, gather_clusters, gather_singles: tct_readout_gather alone,
# unbounded by k-induction of depth 2 (gather_clusters with bitwuzla, which
# decides it where yices did not). Half-frames arrive 4 to 28 frames after
# their release, in any order and possibly more than once. The guarantee is
# what the reader harness assumes: frame F leaves RAM_READ_LATENCY + 2 cycles
# after its request at the release of F + 30, marked released exactly when F
# was released, every valid word is the record of F at its place, clusters come
# whole and packed, pair, multiplicity and calibration places stay empty, and
# every record fed to F leaves valid. The record checks are stated for a
# tracked frame and cluster slot chosen freely by the solver. gather_frames
# proves the timing, the release marks and the read pipeline, which the other
# two tasks assume. Their invariants follow the two entries of the tracked
# frame in each memory, the write on its way to them and their reads.
#
# ring: tct_readout_ring against tct_readout_check_ring, the ring that the
# reader harness uses, unbounded by k-induction of depth 2. The model keeps
# the index entry and the words of one row, chosen freely by the solver, and
# only the identity bits of each word (type, half, slot and the two frame
# fields, identity_bits() in tct_readout_check_pkg.sv). Every other row, and
# its index entry, reads as a free value. The model writes its row at the
# request and takes a read at the request, which matches the ring's RAM timing
# because writes come in phase 0 and reads in phase 1. The task proves that
# every group read of the chosen row and every index read of its entry return
# on the real ring what the model returns. One identity bit of one word of one
# group, each chosen freely, is compared, which covers every bit. The model
# starts from the unknown contents of the real row. The ring is used as its
# writer and reader must: writes in phase 0 only, reads in phase 1 only, group
# writes only with the row write, and group indices within the row. The rules
# task proves these for the real writer and reader.
#
# reader, rules, cover and the checks below read both FIFOs of the reader,
# the span queue (DEPTH 12) and the output buffer (DEPTH 8), as the ideal FIFO
# (tct_fifo_as_ideal.sv in place of tct_fifo.sv). The FIFO proof shows that
# tct_fifo equals tct_fifo_ideal at its ports in every cycle, unbounded, for
# both depths, so the reader behaves the same with either. The checks are made
# on the words as they enter the output buffer (its push side, reached by
# hierarchical reference into the reader), which the ideal FIFO returns in
# order, once each, on the stream.
#
# rules: the writer, the model ring, the accept queue and the reader, with the
# gather replaced by its guarantee, unbounded by abc pdr. It proves the ring
# rules above and that no word is offered to a full output buffer. The other
# tasks assume these.
#
# The harness follows a record chosen freely by the solver, and the record's
# frame picks the ring row that the model keeps. Which records a frame holds,
# whether it is present, and the release from which frames are written are
# free, as are accepts of any frame up to 63 frames old, backpressure and
# pauses of the release. Headers, masks and trailers must carry their types
# (a_word_kind). Every ring word must come from a frame of its event's window
# (a_in_window), frames in order (a_frame_order). Every word of the followed
# row must be a record of the frame read (a_row_frame), its records must leave
# in ring order (a_in_order), and the followed record must leave exactly once
# in every complete event whose window holds it (a_complete). Because the
# followed frame is free, every row is covered, and a record can only come
# from the row of its own frame, so the checks on the followed row cover every
# record.
#
# reader: a_word_kind, a_in_window, a_frame_order and a_row_frame, unbounded
# by k-induction of depth 3. The a_hold invariants walk the reader's item
# pipeline from its oldest item as the harness will take it, tie the
# harness's event to the reader's, and order the frames still to be read
# (index reads in flight, the second frame of a read, the span queue and the
# span being read) behind the last record walked and within the window. For
# the followed row they follow each frame through the gather, rank and write
# stages, keep the rank stage and the row written to hold records of their
# own frame only, tie every index entry and span of the followed row to the
# model's entry until the reader marks the row written again, and follow
# every group read in flight with the frame, first word and word count it was
# read for.
#
# in_order, complete: a_in_order and a_complete, each alone, bounded at 37
# cycles, which fits the proof's time in CI. Two events with records need 40
# cycles (the cover below), and make formal-readout-full runs the same checks
# to that depth in full_in_order and full_complete, outside CI, where both
# pass in about 15 minutes at two jobs. All six checks in one
# bitwuzla run reached only 35 cycles in 12 minutes, and abc pdr decided
# nothing in 10 minutes. An unbounded proof of these two needs invariants over
# the order of the records in the followed row and over the lost and truncated
# marks of an event as well.
#
# cover: the reader harness, started at frame 0xFFF8 with every frame released
# and every word taken, reaches an event that enters the output buffer with
# records (step 27), a complete event that carries the followed record (step
# 35) and two events with records one after the other (step 39, so depth 40).
# A trace of this harness is also one of the general harness.
#
# Yosys treats memory bits that are only ever written with a constant as that
# constant, so the garbage of never-written entries is not modelled in those
# bits. The design reads entries only behind their written marks. The abc
# tasks replace every undefined constant by a free value.

[tasks]
reader gather_frames gather_clusters gather_singles ring rules cover : default
in_order complete : default bounded
full_in_order full_complete : full
in_order full_in_order : keep_in_order
complete full_complete : keep_complete

[options]
gather_frames: mode prove
gather_frames: depth 2
gather_frames: timeout 720
gather_clusters: mode prove
gather_clusters: depth 2
gather_clusters: timeout 720
gather_singles: mode prove
gather_singles: depth 2
gather_singles: timeout 720
ring: mode prove
ring: depth 2
ring: timeout 720
rules: mode prove
rules: timeout 720
reader: mode prove
reader: depth 3
reader: timeout 720
bounded: mode bmc
bounded: depth 37
bounded: timeout 720
full: mode bmc
full: depth 40
full: timeout 5400
cover: mode cover
cover: depth 40
cover: timeout 720

[engines]
gather_frames: smtbmc yices
gather_clusters: smtbmc bitwuzla
gather_singles: smtbmc yices
ring: smtbmc bitwuzla
rules: abc pdr
reader: smtbmc bitwuzla
bounded: smtbmc bitwuzla
full: smtbmc bitwuzla
cover: smtbmc yices

[script]
gather_frames: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_FRAMES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
gather_clusters: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_CLUSTERS tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
gather_singles: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_SINGLES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
ring: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv tct_ram_1p.sv tct_readout_ring.sv tct_readout_check_ring.sv tct_readout_ring_check.sv --top tct_readout_ring_check
rules: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_RULES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
reader: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
bounded: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
full: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
cover: read_slang -DTCT_BUILD_FORMAL -DTCT_COVER_DIRECT tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
gather_frames: prep -top tct_readout_gather_check
gather_clusters: prep -top tct_readout_gather_check
gather_singles: prep -top tct_readout_gather_check
ring: prep -top tct_readout_ring_check
rules: prep -top tct_readout_check
reader: prep -top tct_readout_check
bounded: prep -top tct_readout_check
full: prep -top tct_readout_check
cover: prep -top tct_readout_check
reader: chformal -assert -remove c:a_in_order c:a_complete
keep_in_order: chformal -assert -remove t:$check c:a_in_order %d
keep_complete: chformal -assert -remove t:$check c:a_complete %d
flatten
memory_map
opt -full
opt_dff -sat
opt_clean
rules: techmap
rules: opt -fast
rules: setundef -undriven -anyseq
rules: setundef -anyseq

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_readout_pkg.sv
../../../rtl/macro_models/fakeregfile_64x64.sv
../../../rtl/macro_models/fakeregfile_128x64.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
../fifo/tct_fifo_ideal.sv
../../../rtl/tct_readout_gather.sv
../../../rtl/tct_readout_writer.sv
../../../rtl/tct_readout_ring.sv
../../../rtl/tct_readout_queue.sv
../../../rtl/tct_readout_mask.sv
../../../rtl/tct_readout_reader.sv
tct_readout_check_pkg.sv
tct_readout_gather_check.sv
tct_readout_check.sv
tct_fifo_as_ideal.sv
tct_readout_check_ring.sv
tct_readout_ring_check.sv
