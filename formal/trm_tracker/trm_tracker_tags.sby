# Tracker free list, unbounded with 4 tags and bounded to 16 cycles with 8
#
# The unbounded engine did not converge on 8 tags within five minutes,
# because the invariant it needs relates every entry of the return queue.

[tasks]
prove_4 prove
bmc_8 bmc
cover_4 cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc boolector

[script]
prove_4: read_slang --top fv_trm_tracker_tags -G Tags=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo_ram.sv trm_tracker_tags.sv fv_trm_tracker_tags.sv
bmc_8: read_slang --top fv_trm_tracker_tags -G Tags=8 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo_ram.sv trm_tracker_tags.sv fv_trm_tracker_tags.sv
cover_4: read_slang --top fv_trm_tracker_tags -G Tags=4 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo_ram.sv trm_tracker_tags.sv fv_trm_tracker_tags.sv
prep -top fv_trm_tracker_tags

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_fifo_ram.sv
rtl/units/trm_tracker/trm_tracker_tags.sv
formal/trm_tracker/fv_trm_tracker_tags.sv
