# Tool commands

# Commands that the build expects on PATH
TOOL_COMMANDS := poppy gatesyn

# Tests in the simulator and in Verilator
RUN_TESTS := python3 tools/run_tests.py --simulator poppy
RUN_TESTS_VERILATOR := python3 tools/run_tests.py --simulator verilator

# Elaboration check with the clock gate kept as a black box
ELAB_CHECK = gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE) +define+SYNTHESIS
