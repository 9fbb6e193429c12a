# FIFO and skid buffer proofs, unbounded, with a cover run that fills the RAM FIFO

[tasks]
flop_d3 prove
flop_d4 prove
ram_d4 prove
skid prove
cover_ram_d4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
flop_d3: read_slang --top fv_trm_fifo -G Kind=0 -G Depth=3 -U SYNTHESIS -D TRM_FORMAL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_skid.sv fv_trm_fifo.sv
flop_d4: read_slang --top fv_trm_fifo -G Kind=0 -G Depth=4 -U SYNTHESIS -D TRM_FORMAL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_skid.sv fv_trm_fifo.sv
ram_d4: read_slang --top fv_trm_fifo -G Kind=1 -G Depth=4 -U SYNTHESIS -D TRM_FORMAL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_skid.sv fv_trm_fifo.sv
cover_ram_d4: read_slang --top fv_trm_fifo -G Kind=1 -G Depth=4 -U SYNTHESIS -D TRM_FORMAL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_skid.sv fv_trm_fifo.sv
skid: read_slang --top fv_trm_fifo -G Kind=2 -U SYNTHESIS -D TRM_FORMAL -I . trm_pkg.sv trm_ram_1r1w.sv trm_fifo.sv trm_fifo_ram.sv trm_skid.sv fv_trm_fifo.sv
prep -top fv_trm_fifo

[files]
rtl/common/trm_assert.svh
rtl/pkg/trm_pkg.sv
rtl/common/trm_ram_1r1w.sv
rtl/common/trm_fifo.sv
rtl/common/trm_fifo_ram.sv
rtl/common/trm_skid.sv
formal/common/fv_trm_fifo.sv
