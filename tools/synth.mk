# Synthesis commands

SYNTH_COMMAND := gatesyn
SYNTH_SCRIPT := tools/synth.tcl

# Run one synthesis into a folder
# $(1) top module, $(2) output folder, $(3) sources and file lists,
# $(4) defines, $(5) cell libraries, $(6) macro libraries, $(7) barred cells,
# $(8) constraints, $(9) reset input, $(10) threads, $(11) further option pairs
synth_run = $(SYNTH_COMMAND) $(SYNTH_SCRIPT) \
  top $(1) \
  out $(2) \
  sources '$(strip $(3))' \
  defines '$(strip $(4))' \
  libs '$(strip $(5))' \
  macro_libs '$(strip $(6))' \
  dont_use '$(strip $(7))' \
  sdc $(8) \
  reset $(9) \
  threads $(10) \
  $(11)
