# Readout order proof, split at the gather output
#
# The property is that readout returns each record in its window once and in
# order. It is proved in parts that meet at the gather's output, with the same
# record encoding on both sides (tct_readout_check_pkg.sv): each record word is
# built from its frame, half and slot, so that every record can be told apart.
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
# rules: the writer, the model ring, the accept queue and the reader, with the
# gather replaced by its guarantee, unbounded by abc pdr. It proves the ring
# rules above, that no word is offered to a full output buffer, and that the
# harness's shadow of the output buffer holds as many words as the buffer. The
# reader and cover tasks assume these.
#
# reader: the same harness, bounded at 30 cycles. That covers the first event
# with records, which the cover task reaches at step 28, but not the 41 cycles
# that two events need, because each cycle past 28 adds a minute or more to
# bitwuzla's run. Splitting the checks does not close the gap. abc pdr, run on
# all checks and on a_word_kind, a_in_order and a_complete alone for four to
# six minutes each, decided none of them. Alone, a_word_kind took bitwuzla 31
# minutes to pass 41 cycles, while a_complete and a_in_order reached only 38
# and 36 cycles in about 25 minutes, and boolector was slower. Induction fails
# at once on the output buffer, because nothing ties the words in its head
# slots and RAM to the harness's shadow, so an unbounded proof needs
# invariants over the buffer first. Which records a frame holds, whether it is
# present, and the release from which frames are written are free, as are
# accepts of any frame up to 63 frames old, backpressure and pauses of the
# release. The harness follows a record chosen freely by the solver, and the
# record's frame picks the ring row that the model keeps. A shadow of the
# output buffer carries each word's kind, whether it came from the followed
# row and the frame that the reader read for it, so the checks are made on the
# stream. Headers, masks and trailers must carry their types. Every ring word
# must come from a frame of its event's window, frames in order. Every word of
# the followed row must be a record of the frame read, its records must leave
# in ring order, and the followed record must leave exactly once in every
# complete event whose window holds it. Because the followed frame is free,
# every row is covered, and a record can only come from the row of its own
# frame, so the checks on the followed row cover every record.
#
# cover: the reader harness, started at frame 0xFFF8 with every frame released
# and every word taken, reaches an event that leaves with records (step 28),
# a complete event that carries the followed record (step 36) and two events
# with records one after the other (step 40, so depth 41).
#
# Yosys treats memory bits that are only ever written with a constant as that
# constant, so the garbage of never-written entries is not modelled in those
# bits. The design reads entries only behind their written marks. The abc
# tasks replace every undefined constant by a free value.

[tasks]
reader : default
gather_frames : default
gather_clusters : default
gather_singles : default
ring : default
rules : default
cover : default
full_word_kind full_in_window full_frame_order full_row_frame full_in_order full_complete : full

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
reader: mode bmc
reader: depth 32
reader: timeout 720
cover: mode cover
cover: depth 40
cover: timeout 720
full: mode bmc
full: depth 40
full: timeout 5400

[engines]
gather_frames: smtbmc yices
gather_clusters: smtbmc bitwuzla
gather_singles: smtbmc yices
ring: smtbmc bitwuzla
rules: abc pdr
reader: smtbmc bitwuzla
cover: smtbmc yices
full: smtbmc bitwuzla

[script]
gather_frames: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_FRAMES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
gather_clusters: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_CLUSTERS tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
gather_singles: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_SINGLES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
ring: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv tct_ram_1p.sv tct_readout_ring.sv tct_readout_check_ring.sv tct_readout_ring_check.sv --top tct_readout_ring_check
rules: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_RULES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
reader: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
full: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
cover: read_slang -DTCT_BUILD_FORMAL -DTCT_COVER_DIRECT tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo_ideal.sv tct_fifo_as_ideal.sv tct_readout_writer.sv tct_readout_check_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
gather_frames: prep -top tct_readout_gather_check
gather_clusters: prep -top tct_readout_gather_check
gather_singles: prep -top tct_readout_gather_check
ring: prep -top tct_readout_ring_check
rules: prep -top tct_readout_check
reader: prep -top tct_readout_check
cover: prep -top tct_readout_check
full: prep -top tct_readout_check
full_word_kind: chformal -assert -remove t:$check c:a_word_kind %d
full_in_window: chformal -assert -remove t:$check c:a_in_window %d
full_frame_order: chformal -assert -remove t:$check c:a_frame_order %d
full_row_frame: chformal -assert -remove t:$check c:a_row_frame %d
full_in_order: chformal -assert -remove t:$check c:a_in_order %d
full_complete: chformal -assert -remove t:$check c:a_complete %d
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
