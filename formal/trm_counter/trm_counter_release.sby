# Counter trigger slots with 4 and 8 slots

[tasks]
prove_4 prove
prove_8 prove
cover_4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
prove_4: read_slang --top fv_trm_counter_release -G Slots=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_counter_pkg.sv trm_counter_release.sv fv_trm_counter_release.sv
prove_8: read_slang --top fv_trm_counter_release -G Slots=8 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_counter_pkg.sv trm_counter_release.sv fv_trm_counter_release.sv
cover_4: read_slang --top fv_trm_counter_release -G Slots=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_counter_pkg.sv trm_counter_release.sv fv_trm_counter_release.sv
prep -top fv_trm_counter_release
chformal -assert2assume c:*StoreOnlyInUse_A c:*ReleaseOnlyInUse_A c:*OneReleasePush_A

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_fifo.sv
rtl/common/trm_fifo_ram.sv
rtl/units/trm_counter/trm_counter_pkg.sv
rtl/units/trm_counter/trm_counter_release.sv
formal/trm_counter/fv_trm_counter_release.sv
