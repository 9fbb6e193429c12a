# Counter trigger slots, unbounded with 4 slots and bounded to 14 cycles with 8
#
# The unbounded task is a k-induction of depth 3. The invariants bound in
# from fv_trm_counter_release_inv.sv place every slot and every queued release
# exactly once and give each queued release the counted cycles it still needs,
# which makes the properties inductive. Without them, PDR did not end within
# 900 s on 4 slots.

[tasks]
prove_4 prove
bmc_8 bmc
cover_4 cover

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove_4: read_slang --top fv_trm_counter_release -G Slots=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_counter_pkg.sv trm_counter_release.sv fv_trm_counter_release.sv fv_trm_counter_release_inv.sv
bmc_8: read_slang --top fv_trm_counter_release -G Slots=8 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_counter_pkg.sv trm_counter_release.sv fv_trm_counter_release.sv
cover_4: read_slang --top fv_trm_counter_release -G Slots=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_counter_pkg.sv trm_counter_release.sv fv_trm_counter_release.sv
prep -top fv_trm_counter_release
chformal -assert2assume c:*StoreOnlyInUse_A c:*PipelineReleaseInUse_A c:*EngineReleaseInUse_A c:*OneReleasePush_A c:*NoAnswerTwice_A c:*EngineNotAnswered_A

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_fifo.sv
rtl/common/trm_fifo_ram.sv
rtl/units/trm_counter/trm_counter_pkg.sv
rtl/units/trm_counter/trm_counter_release.sv
formal/trm_counter/fv_trm_counter_release.sv
formal/trm_counter/fv_trm_counter_release_inv.sv
