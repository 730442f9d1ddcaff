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
# unbounded by k-induction of depth 2. Half-frames arrive 4 to 28 frames after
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
# reader: the writer, ring, accept queue and reader, bounded at 41 cycles,
# the depth at which the cover task carries two events with records through
# the reader. The gather is replaced by its guarantee. Which records a frame
# holds, whether it is present, and the release from which frames are written
# are free, as are accepts of any frame up to 63 frames old, backpressure and
# pauses of the release. A tracked record chosen freely by the solver must
# leave exactly once in every complete event whose window holds it.
#
# cover: the reader harness, started at frame 0xFFF8 with every frame released
# and every word taken, reaches an event that leaves with records (step 28),
# a complete event that carries the tracked record (step 36) and two events
# with records one after the other (step 40, so depth 41).
#
# Yosys treats memory bits that are only ever written with a constant as that
# constant, so the garbage of never-written entries is not modelled in those
# bits. The design reads entries only behind their written marks.

[tasks]
gather_frames
gather_clusters
gather_singles
reader
cover

[options]
gather_frames: mode prove
gather_frames: depth 2
gather_frames: timeout 240
gather_clusters: mode prove
gather_clusters: depth 2
gather_clusters: timeout 240
gather_singles: mode prove
gather_singles: depth 2
gather_singles: timeout 180
reader: mode bmc
reader: depth 41
reader: timeout 120
cover: mode cover
cover: depth 41
cover: timeout 420

[engines]
gather_frames: smtbmc yices
gather_clusters: smtbmc yices
gather_singles: smtbmc yices
reader: abc bmc3
cover: smtbmc yices

[script]
gather_frames: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_FRAMES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
gather_clusters: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_CLUSTERS tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
gather_singles: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_SINGLES tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1r1w.sv tct_readout_gather.sv tct_readout_gather_check.sv --top tct_readout_gather_check
reader: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo.sv tct_readout_writer.sv tct_readout_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
cover: read_slang -DTCT_BUILD_FORMAL -DTCT_COVER_DIRECT tct_pkg.sv tct_readout_pkg.sv tct_readout_check_pkg.sv fakeregfile_64x64.sv fakeregfile_128x64.sv tct_ram_1p.sv tct_ram_1r1w.sv tct_fifo.sv tct_readout_writer.sv tct_readout_ring.sv tct_readout_queue.sv tct_readout_mask.sv tct_readout_reader.sv tct_readout_check.sv --top tct_readout_check
gather_frames: prep -top tct_readout_gather_check
gather_clusters: prep -top tct_readout_gather_check
gather_singles: prep -top tct_readout_gather_check
reader: prep -top tct_readout_check
cover: prep -top tct_readout_check
flatten
memory_map
opt -full
opt_dff -sat
opt_clean

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_readout_pkg.sv
../../../rtl/macro_models/fakeregfile_64x64.sv
../../../rtl/macro_models/fakeregfile_128x64.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_fifo.sv
../../../rtl/tct_readout_gather.sv
../../../rtl/tct_readout_writer.sv
../../../rtl/tct_readout_ring.sv
../../../rtl/tct_readout_queue.sv
../../../rtl/tct_readout_mask.sv
../../../rtl/tct_readout_reader.sv
tct_readout_check_pkg.sv
tct_readout_gather_check.sv
tct_readout_check.sv
