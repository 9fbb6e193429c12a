# Ordering unit at its ports, reduced configuration, queues 0 and 1
#
# The harness plays the front end, the counter unit's release output and the
# tracker, and keeps a reference of each operation from its offer to its
# completion. Its tracker retires issued operations in any order and sends
# their records in the same order, at most three behind. The unit's own
# shadow counts are left out with SYNTHESIS defined, because the proof reader
# takes no increment of an array element.
#
# Every task is bounded. The fence task checks NothingPassesFence_A at the
# ports with puts, inline puts and fences to three nodes, and the retire task
# checks RetireOnlyIssued_A and CountMatchesIssued_A at the ports with every
# modelled command. Each cycle past these depths roughly doubles the time,
# and at depth 10 each took about four minutes.
# The progress task holds the tracker and the completion outputs ready, offers
# every owed record, and checks the bounds of OfferTaken_A,
# IssueAfterEarlier_A and QuietAfterDrain_A. A ring command may wait three cycles at the input,
# because a parked list release whose wait ended is decided again ahead of
# it, a release from the counter unit goes next, and the retried release's
# issue can meet one from the parking slots, which holds the stage a cycle. The quiet_order task checks that a quiet completion
# never overtakes an earlier failed command of its queue. The overflow task checks
# the fence order on one queue with five nodes, eight identifiers and the
# tracker always ready, so that the destination table overflows within reach,
# and writes no waveform because that takes minutes at this size.

[tasks]
fence
retire
progress
quiet_order
overflow

[options]
mode bmc
fence: depth 9
retire: depth 9
progress: depth 14
quiet_order: depth 9
overflow: depth 11
overflow: vcd off

[engines]
smtbmc bitwuzla

[script]
fence: read_slang --top fv_trm_ordering -G Nodes=3 -G Failures=0 -G PutsAndFences=1 -D SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_skid.sv trm_ordering_pkg.sv trm_ordering_park.sv trm_ordering_merge.sv trm_ordering_blocked.sv trm_rr_arb.sv trm_ordering_pick.sv trm_ordering_posts.sv trm_ordering_sweep.sv trm_ordering_decide.sv trm_ordering_issue.sv trm_ordering_counts.sv trm_ordering_fenced.sv trm_ordering_regs.sv trm_ordering.sv fv_trm_ordering.sv
retire: read_slang --top fv_trm_ordering -G Nodes=3 -D SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_skid.sv trm_ordering_pkg.sv trm_ordering_park.sv trm_ordering_merge.sv trm_ordering_blocked.sv trm_rr_arb.sv trm_ordering_pick.sv trm_ordering_posts.sv trm_ordering_sweep.sv trm_ordering_decide.sv trm_ordering_issue.sv trm_ordering_counts.sv trm_ordering_fenced.sv trm_ordering_regs.sv trm_ordering.sv fv_trm_ordering.sv
progress: read_slang --top fv_trm_ordering -G Fair=1 -G OfferBound=3 -G Nodes=3 -D SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_skid.sv trm_ordering_pkg.sv trm_ordering_park.sv trm_ordering_merge.sv trm_ordering_blocked.sv trm_rr_arb.sv trm_ordering_pick.sv trm_ordering_posts.sv trm_ordering_sweep.sv trm_ordering_decide.sv trm_ordering_issue.sv trm_ordering_counts.sv trm_ordering_fenced.sv trm_ordering_regs.sv trm_ordering.sv fv_trm_ordering.sv
quiet_order: read_slang --top fv_trm_ordering -G Nodes=3 -D SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_skid.sv trm_ordering_pkg.sv trm_ordering_park.sv trm_ordering_merge.sv trm_ordering_blocked.sv trm_rr_arb.sv trm_ordering_pick.sv trm_ordering_posts.sv trm_ordering_sweep.sv trm_ordering_decide.sv trm_ordering_issue.sv trm_ordering_counts.sv trm_ordering_fenced.sv trm_ordering_regs.sv trm_ordering.sv fv_trm_ordering.sv
overflow: read_slang --top fv_trm_ordering -G Nodes=5 -G Failures=0 -G PutsAndFences=1 -G OneQueue=1 -G AlwaysReady=1 -G IdW=3 -D SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_skid.sv trm_ordering_pkg.sv trm_ordering_park.sv trm_ordering_merge.sv trm_ordering_blocked.sv trm_rr_arb.sv trm_ordering_pick.sv trm_ordering_posts.sv trm_ordering_sweep.sv trm_ordering_decide.sv trm_ordering_issue.sv trm_ordering_counts.sv trm_ordering_fenced.sv trm_ordering_regs.sv trm_ordering.sv fv_trm_ordering.sv
prep -top fv_trm_ordering
fence: chformal -remove c:*IssueMatches_A c:*CompletionOnce_A c:*CompletionMatches_A c:*QuietAfterEarlier_A c:*QuietAfterFailed_A
retire: chformal -remove c:*FenceHolds_A c:*QuietAfterFailed_A
overflow: chformal -remove c:*ReportOfSent_A c:*IssueOfTaken_A c:*IssueMatches_A c:*CompletionOnce_A c:*CompletionMatches_A c:*QuietAfterEarlier_A c:*QuietAfterFailed_A
quiet_order: chformal -remove c:*ReportOfSent_A c:*FenceHolds_A c:*IssueOfTaken_A c:*IssueMatches_A c:*CompletionOnce_A c:*CompletionMatches_A c:*QuietAfterEarlier_A

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_fifo.sv
rtl/common/trm_skid.sv
rtl/units/trm_ordering/trm_ordering_pkg.sv
rtl/units/trm_ordering/trm_ordering_park.sv
rtl/units/trm_ordering/trm_ordering_merge.sv
rtl/units/trm_ordering/trm_ordering_blocked.sv
rtl/common/trm_rr_arb.sv
rtl/units/trm_ordering/trm_ordering_pick.sv
rtl/units/trm_ordering/trm_ordering_posts.sv
rtl/units/trm_ordering/trm_ordering_sweep.sv
rtl/units/trm_ordering/trm_ordering_decide.sv
rtl/units/trm_ordering/trm_ordering_issue.sv
rtl/units/trm_ordering/trm_ordering_counts.sv
rtl/units/trm_ordering/trm_ordering_fenced.sv
rtl/units/trm_ordering/trm_ordering_regs.sv
rtl/units/trm_ordering/trm_ordering.sv
formal/trm_ordering/fv_trm_ordering.sv
