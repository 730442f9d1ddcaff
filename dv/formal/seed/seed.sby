# Seed separation, unbounded by k-induction of depth 4 and a one-step check, with bounded checks
#
# Energies take four values (0, 2048, 4096 and 6144 MeV) in every task, so that ties are
# frequent and the solvers are kept small. Threshold and hit window come from commits with
# free values. Releases may skip up to 80 frames at any release, a superset of what a lowered
# alignment delay does.
#
# lead: the harness keeps its own copy of the last nine released frames and ranks each
# evaluation on it, one cycle after the release for the top half and two for the bottom half.
# The ranking takes the best hit of each crystal over the window (the highest energy, then
# the oldest frame) and marks the hits of the candidate frame that beat the best hits of
# their 3x3 neighbours (on an equal key the lower position wins). The unit's history, window,
# evaluation masks and best hits are proved equal to the copy and the ranking, and every seed
# that leaves is proved to be a marked hit (a_seed_leads).
#
# rank: for any nine released frames in order and a window of at most 4, a hit marked by the
# ranking beats every hit of its window (a_key_leads). A hit is beaten when its energy is
# lower, or equal and its frame newer, or equal in the same frame at a higher position. Two
# distinct hits that lie in each other's window never beat each other (a_not_both).
#
# Together these give the separation. Take two seeds of one half whose positions share a 3x3
# window and whose frames are no further apart than either window. The later frame is at
# most 4 frames after the earlier one, so it was released by the time the earlier one was
# evaluated (a skipped frame holds no hit). The earlier frame is among the nine newest
# releases when the later one is evaluated. Each ranking therefore holds the other hit with
# the energy it was released with, so each seed beats the other, which a_not_both rules out.
#
# bounded: the separation and the frame order of each half checked directly on the outputs
# against the last four seeds of each half, depth 14 cycles. order: the frame order alone,
# depth 20 cycles. The frame order is not proved unbounded, because skips at every release
# let the frame counter wrap between two outputs of a half.
#
# The cover task (depth 24) shows that the assumptions leave the traffic in: seeds alone and
# together, a seed one frame after the last seeds of its half and one inside both time
# windows, a seed after a hit window commit, a hit that leads its frame but meets a larger
# hit one frame later, and seeds with a neighbour of equal energy in the same and in the
# next frame.

[tasks]
lead
rank
bounded
order
cover

[options]
lead: mode prove
lead: depth 4
rank: mode bmc
rank: depth 1
bounded: mode bmc
bounded: depth 14
order: mode bmc
order: depth 20
cover: mode cover
cover: depth 24

[engines]
lead: smtbmc bitwuzla
rank: smtbmc bitwuzla
bounded: abc bmc3
order: abc bmc3
cover: smtbmc yices

[script]
lead: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_seed_proof_pkg.sv tct_seed_check.sv tct_seed_rank.sv tct_seed_lead_check.sv --top tct_seed_check
rank: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_proof_pkg.sv tct_seed_rank.sv tct_seed_rank_check.sv --top tct_seed_rank_check
bounded: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_seed_proof_pkg.sv tct_seed_check.sv --top tct_seed_check
order: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_seed_proof_pkg.sv tct_seed_check.sv --top tct_seed_check
cover: read_slang -DTCT_BUILD_FORMAL tct_pkg.sv tct_seed_history.sv tct_seed_time.sv tct_seed_window.sv tct_seed.sv tct_seed_proof_pkg.sv tct_seed_check.sv tct_seed_cover.sv --top tct_seed_check
rank: prep -top tct_seed_rank_check
~rank: prep -top tct_seed_check
lead: chformal -remove c:a_apart c:a_order
order: chformal -remove c:a_apart

[files]
../../../rtl/tct_pkg.sv
../../../rtl/tct_seed_history.sv
../../../rtl/tct_seed_time.sv
../../../rtl/tct_seed_window.sv
../../../rtl/tct_seed.sv
tct_seed_proof_pkg.sv
tct_seed_check.sv
tct_seed_cover.sv
tct_seed_rank.sv
tct_seed_lead_check.sv
tct_seed_rank_check.sv
