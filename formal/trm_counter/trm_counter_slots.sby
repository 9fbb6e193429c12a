# Counter trigger slots and released lists, bounded to 10 cycles with 4 slots

[tasks]
bmc_4 bmc
cover_4 cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 24

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top fv_trm_counter_slots -G Slots=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_rr_arb.sv trm_counter_pkg.sv trm_counter_flop_queue.sv trm_counter_slots.sv fv_trm_counter_slots.sv
prep -top fv_trm_counter_slots
chformal -assert2assume c:*StoreOnlyPosted_A c:*ListOnlyPosted_A c:*ListAppendPostedOrListed_A c:*RunAppendListed_A c:*ListAppendOwnQueue_A c:*RunAppendOwnQueue_A c:*AppendsDiffer_A c:*ReturnSent_A c:*NextWritersApart_A c:*ListLinksOwnSlots_A c:*WalkLinksOwnSlot_A c:*ListedOrAppended_A c:*StoreBeforePlace_A

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_fifo.sv
rtl/common/trm_rr_arb.sv
rtl/units/trm_counter/trm_counter_pkg.sv
rtl/units/trm_counter/trm_counter_flop_queue.sv
rtl/units/trm_counter/trm_counter_slots.sv
formal/trm_counter/fv_trm_counter_slots.sv
