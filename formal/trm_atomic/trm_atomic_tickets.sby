# Write ticket counts with 4 buckets of 3 bits, two waiting fills and both writers

[tasks]
prove_4 prove
cover_4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang --top fv_trm_atomic_tickets -G Buckets=4 -G CountW=3 -G NumWaits=2 -U SYNTHESIS -D TRM_FORMAL -D TRM_SMALL -I . trm_pkg.sv trm_atomic_pkg.sv trm_atomic_tickets.sv fv_trm_atomic_tickets.sv
prep -top fv_trm_atomic_tickets

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/units/trm_atomic/trm_atomic_pkg.sv
rtl/units/trm_atomic/trm_atomic_tickets.sv
formal/trm_atomic/fv_trm_atomic_tickets.sv
