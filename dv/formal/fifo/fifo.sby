# Synchronous FIFO against the ideal FIFO, unbounded by abc pdr
#
# tct_fifo and tct_fifo_ideal take the same inputs in every cycle. The inputs are
# free, apart from a reset in the first cycle, and a reset may come again at any
# time. The proof is that both give the same o_push_ready, o_pop_valid and o_count
# in every cycle after the first, and the same o_pop_data whenever o_pop_valid is
# high. So every word pushed is popped once, in order and as early as the ideal
# FIFO gives it, no word is made up, and a design that holds tct_fifo can be
# checked with tct_fifo_ideal in its place.
#
# span: DEPTH 12, the span queue of the readout reader (four head slots and eight
# RAM entries). out: DEPTH 8, the reader's output buffer (four head slots and four
# RAM entries). head2, head3, head4: DEPTH 2 to 4, which keep every entry in the
# head. abc pdr finds the invariant itself, so no depth applies. Both RAM depths
# are powers of two, so no read or write address can pass the last entry.
#
# Data is one bit wide in every proof task. Neither FIFO looks at the data, so the
# control is the same for any data, and each data bit moves through its own
# copy of the head slots and RAM entries beside the others. A difference on one
# bit of o_pop_data at the real width would therefore show at width 1 with the
# same inputs on that bit. The reader's widths are 22 bits for the span queue
# and 65 for the output buffer in the formal build. The RAM behind the head is
# the flop array at those widths as at width 1, because both stay far below the
# macro size.
#
# The cover tasks (depth 16, real widths) reach a full FIFO, a push and a pop in
# one cycle while the RAM holds entries, and a head slot filled from the RAM.

[tasks]
span
out
head2
head3
head4
cover_span
cover_out

[options]
span: mode prove
out: mode prove
head2: mode prove
head3: mode prove
head4: mode prove
cover_span: mode cover
cover_span: depth 16
cover_out: mode cover
cover_out: depth 16

[engines]
span: abc pdr
out: abc pdr
head2: abc pdr
head3: abc pdr
head4: abc pdr
cover_span: smtbmc yices
cover_out: smtbmc yices

[script]
span: read_slang -G DEPTH=12 -G WIDTH=1 tct_ram_1r1w.sv tct_fifo.sv tct_fifo_ideal.sv tct_fifo_check.sv --top tct_fifo_check
out: read_slang -G DEPTH=8 -G WIDTH=1 tct_ram_1r1w.sv tct_fifo.sv tct_fifo_ideal.sv tct_fifo_check.sv --top tct_fifo_check
head2: read_slang -G DEPTH=2 -G WIDTH=1 tct_ram_1r1w.sv tct_fifo.sv tct_fifo_ideal.sv tct_fifo_check.sv --top tct_fifo_check
head3: read_slang -G DEPTH=3 -G WIDTH=1 tct_ram_1r1w.sv tct_fifo.sv tct_fifo_ideal.sv tct_fifo_check.sv --top tct_fifo_check
head4: read_slang -G DEPTH=4 -G WIDTH=1 tct_ram_1r1w.sv tct_fifo.sv tct_fifo_ideal.sv tct_fifo_check.sv --top tct_fifo_check
cover_span: read_slang -DTCT_FIFO_COVER -G DEPTH=12 -G WIDTH=22 tct_ram_1r1w.sv tct_fifo.sv tct_fifo_ideal.sv tct_fifo_check.sv tct_fifo_cover.sv --top tct_fifo_check
cover_out: read_slang -DTCT_FIFO_COVER -G DEPTH=8 -G WIDTH=65 tct_ram_1r1w.sv tct_fifo.sv tct_fifo_ideal.sv tct_fifo_check.sv tct_fifo_cover.sv --top tct_fifo_check
prep -top tct_fifo_check
flatten
memory_map
opt -full

[files]
../../../rtl/tct_ram_1r1w.sv
../../../rtl/tct_fifo.sv
tct_fifo_ideal.sv
tct_fifo_check.sv
tct_fifo_cover.sv
