# Trigger word proof, unbounded by k-induction (induction depth 2 cycles)
#
# Every frame from the sync frame S on has exactly one trigger word, which leaves in
# phase 0 of counter frame F + LATENCY, or flagged late in phase 1 of counter frame
# F + ALIGN_DELAY + 31 when LATENCY < ALIGN_DELAY + 31, and no other word leaves.
#
# The unit's inputs are free except for these assumptions, each one an assertion that
# a feeding unit or the unit itself makes about these inputs:
# - Timebase a_release_phase, a_release_time, a_release_after, a_release_spacing,
#   a_phase_toggle and a_sync_once, with ALIGN_DELAY held. The harness models them:
#   after sync at frame S the phase toggles, the counter steps once a frame, and frame
#   R is released in phase 0 of counter frame R + ALIGN_DELAY, from S on.
# - The unit's a_first_release_is_sync, a_release_phase and a_release_in_order, which
#   the model meets, and a_single_slot_open, a_single_before_finalize and the pair and
#   multiplicity forms of both, assumed on free source inputs. The clause of the
#   latter for a realignment jump is left out, because ALIGN_DELAY does not change.
# - Register block a_shadow_stable and a_commit_frame_stable. The configuration is
#   committed from reset for C = S and stays pending until the release of S + 32. The
#   register block would place C 72 frames after the oldest unreleased frame
#   (a_commit_frame), so this start is earlier than it allows. Frames before C would
#   run at the reset LATENCY of 256, which the formal build's eight-frame ring cannot
#   hold.
# - ALIGN_DELAY 8 to 88 and LATENCY from 4 up to ALIGN_DELAY + 38, the most that the
#   eight-frame ring serves. This goes past the formal build's LATENCY range of 4 to 8
#   so that on-time words pass through the ring.
#
# Not covered: a change of LATENCY or ALIGN_DELAY after the first frame. The same
# property runs as concurrent assertions (tct_trig_out_sva.sv) in every top-level test,
# realignment and latency commits included.
#
# The word contents (next_fire_r, fin_word_r) are cut to free values, because no
# assertion here depends on them. tct_ring_words.sv names the eight ring entries,
# because the formal front end cannot reach into the RAM array.
#
# The tasks run in order, and each takes as assumptions only what an earlier one
# proved. window proves the gather slot rule for a free slot, so for every slot.
# lemma takes that rule at the two slots that the unit reads next and proves that they
# hold their frames. word takes that and proves the property with the invariants of
# the finalize path, the ring, the read schedule and the LATENCY generations. Every task also
# proves the invariants of the timebase model, the pointer and the commit switch.
#
# The cover task (depth 84) reaches a word leaving on time, a late word, a delivery from each
# source and the end of the commit for the sync frame. It checks only its last two steps, one in
# each phase, because the first words leave from step 80 on and checking the steps before costs
# minutes each.

[tasks]
window
lemma
word
cover

[options]
~cover: mode prove
~cover: depth 2
cover: mode cover
cover: depth 84
cover: skip 82
~cover: timeout 300
cover: timeout 600

[engines]
window: smtbmc yices
lemma: smtbmc yices
word: smtbmc bitwuzla
cover: smtbmc yices

[script]
window: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_WINDOW tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_trig_ring.sv tct_trig_out.sv tct_trig_out_check.sv tct_ring_words.sv --top tct_trig_out_check
lemma: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_LEMMA tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_trig_ring.sv tct_trig_out.sv tct_trig_out_check.sv tct_ring_words.sv --top tct_trig_out_check
word: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_WORD tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_trig_ring.sv tct_trig_out.sv tct_trig_out_check.sv tct_ring_words.sv --top tct_trig_out_check
cover: read_slang -DTCT_BUILD_FORMAL -DTCT_PROOF_WORD tct_pkg.sv tct_ram_1p.sv tct_trig_scaler.sv tct_trig_ring.sv tct_trig_out.sv tct_trig_out_check.sv tct_ring_words.sv tct_trig_out_cover.sv --top tct_trig_out_check
prep -top tct_trig_out_check
memory_map
opt -fast
cutpoint w:u_dut.next_fire_r w:u_dut.fin_word_r
opt_clean -purge

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_ram_1p.sv
../../../rtl/tct_trig_scaler.sv
../../../rtl/tct_trig_ring.sv
../../../rtl/tct_trig_out.sv
tct_trig_out_check.sv
tct_ring_words.sv
tct_trig_out_cover.sv
