# Gate-level activity and synthesis commands of the power measurement

include tools/synth.mk

# Run one gate-level simulation and write the activity of a window
# $(1) sources and file lists, $(2) top module, $(3) seed, $(4) threads,
# $(5) activity file, $(6) scope of the design, $(7) window start in time steps,
# $(8) plusargs
power_sim = poppy sim $(1) --top $(2) -nospecify -initreg random:$(3) --seed $(3) --threads $(4) \
  --activity $(5) --activity-scope $(6) --activity-from $(7) $(8)
