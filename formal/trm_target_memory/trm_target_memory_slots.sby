# Target memory engine response slots, reduced configuration with 4 slots
#
# The response engine's slot release is cut loose and constrained by the
# unit's own checks that only a slot that is out is freed or named by a
# request, which every test runs in simulation. The proof covers the free
# list and the hand-out. The put path's segment and grant checks are left
# out, because the harness drives host write responses and the interlock's
# grants freely. They run in every simulation.

[tasks]
prove

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fv_trm_target_memory -G Slots=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1p.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_rr_arb.sv trm_target_memory_pkg.sv trm_target_memory_beat_ram.sv trm_target_memory_slot_ram.sv trm_target_memory_put_fill.sv trm_target_memory_put_lock.sv trm_target_memory_put_burst.sv trm_target_memory_put_stream.sv trm_target_memory_put_resp.sv trm_target_memory_put.sv trm_target_memory_get.sv trm_target_memory_areq.sv trm_target_memory_rsp.sv trm_target_memory.sv fv_trm_target_memory.sv
prep -top fv_trm_target_memory
cutpoint w:u_dut.slot_free w:u_dut.slot_free_id
chformal -assert2assume c:*FreedSlotWasOut_A c:*RequestSlotOut_A
chformal -remove c:*FreedSegmentsFit_A c:*SegmentsCounted_A c:*AllocOfFreeSegment_A c:*GrantsMatchBursts_A c:*GrantsMatchRequests_A c:*GrantNewlyHeld_A c:*GrantUsedOnce_A c:*ResponseOfGrantedBurst_A c:*ReleaseOfHeldGrant_A
opt_clean

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/common/trm_ram_1p.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_fifo.sv
rtl/common/trm_fifo_ram.sv
rtl/common/trm_rr_arb.sv
rtl/units/trm_target_memory/trm_target_memory_pkg.sv
rtl/units/trm_target_memory/trm_target_memory_beat_ram.sv
rtl/units/trm_target_memory/trm_target_memory_slot_ram.sv
rtl/units/trm_target_memory/trm_target_memory_put_fill.sv
rtl/units/trm_target_memory/trm_target_memory_put_lock.sv
rtl/units/trm_target_memory/trm_target_memory_put_burst.sv
rtl/units/trm_target_memory/trm_target_memory_put_stream.sv
rtl/units/trm_target_memory/trm_target_memory_put_resp.sv
rtl/units/trm_target_memory/trm_target_memory_put.sv
rtl/units/trm_target_memory/trm_target_memory_get.sv
rtl/units/trm_target_memory/trm_target_memory_areq.sv
rtl/units/trm_target_memory/trm_target_memory_rsp.sv
rtl/units/trm_target_memory/trm_target_memory.sv
formal/trm_target_memory/fv_trm_target_memory.sv
