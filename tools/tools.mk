# Team tool commands

# Tool commands
POPPY := poppy
GATESYN := gatesyn
EQCHECK := eqcheck

# Tools that the CI targets call
TEAM_TOOLS := $(POPPY) $(GATESYN)

# Default simulator
SIM ?= poppy

# Zlib for the DPI-C helpers
# Poppy loads shared libraries by path only, so the path is asked of the compiler.
ZLIB_SO := $(abspath $(shell $(CC) -print-file-name=libz.so))

# Simulator commands
# Both take: work folder, top, file lists, parameters (NAME=VALUE), and SIM_RUN plusargs.
# A run keeps to one thread, because CI keeps every core busy with other runs, and
# a 32-port run on its own threads took about a quarter more CPU time for the same wall time.
# Its build and output threads are held to one too (--build-threads 1), because by
# default they take a thread per core beside the run, which added 17% to 107% to the
# CPU time of an 8-port run and did not shorten it.
# The build step only parses and elaborates, so a compile error is reported once per testbench.
ifeq ($(SIM),poppy)
SIM_BUILD = $(POPPY) sim --lint-only --top $2 $(addprefix -f ,$3) $(addprefix -G,$4)
SIM_RUN = $(POPPY) sim --threads 1 --build-threads 1 --top $2 $(addprefix -f ,$3) $(addprefix -G,$4) -sv_lib $(ZLIB_SO) $5
endif

# Marker of an error or fatal line in the simulator's log, for the test summary
ifeq ($(SIM),poppy)
SIM_ERROR_LINE := ^(ERROR|FATAL):
endif

# Run option that ends a run at its first error, for mutant runs
# Verilator already stops at the first $error.
ifeq ($(SIM),poppy)
SIM_FIRST_ERROR := --stop-after-errors 1
endif

# Synthesis lint with the chip rules
# Without --no-latches the chip rules only warn of a latch. Name a clock-gate
# wrapper in ELAB_BLACKBOX, because --no-latches refuses clock gates too.
# Takes: top, file list, parameters, and the macro models, which are read as
# trusted files and not judged by the chip rules.
ELAB_BLACKBOX :=
ELAB_CMD = $(GATESYN) lint --top $1 --rules chip --no-latches $(addprefix --blackbox ,$(ELAB_BLACKBOX)) \
	$(addprefix --ours ,$4) $(addprefix -G,$3) -f $2

# Unit synthesis
# Takes: top, file list, parameters (NAME=VALUE), output folder. The settings
# are the Makefile's SYN_SDC, SYN_LIBS, SYN_LEFS, SYN_RC, SYN_DONT_USE,
# SYN_RESET, SYN_MEMORY_BITS, SYN_KEEP and SYN_THREADS. SYN_STAGES=1 also
# writes the inner stages into stages/ of the output folder, which guide the
# equivalence checker.
SYNTH_UNIT = python3 tools/synth_unit.py --tool $(GATESYN) --top $1 --files $2 --out $4 $(addprefix --param ,$3) \
	--sdc $(SYN_SDC) $(addprefix --lib ,$(SYN_LIBS)) $(addprefix --lef ,$(SYN_LEFS)) \
	$(if $(SYN_RC),--rc $(SYN_RC)) $(foreach pattern,$(SYN_DONT_USE),--dont-use '$(pattern)') \
	$(if $(SYN_RESET),--reset $(SYN_RESET)) $(if $(SYN_MEMORY_BITS),--memory-bits $(SYN_MEMORY_BITS)) $(addprefix --keep ,$(SYN_KEEP)) \
	--threads $(SYN_THREADS) $(if $(filter 1,$(SYN_STAGES)),--stages $4/stages)

# Block layout
# Takes: block name, top, parameters (NAME=VALUE), output folder. The settings
# are the Makefile's PNR_SDC, PNR_CONFIG, PNR_CORES and PNR_TIMEOUT. The
# synthesized netlist must be in the output folder's syn/.
LAYPNR := laypnr
TEAM_TOOLS += $(LAYPNR)
PNR_LAYOUT = python3 tools/layout_block.py --router $(LAYPNR) --flow-home $(FLOW_HOME) --name $1 --top $2 \
	--out $4 $(addprefix --param ,$3) --sdc $(PNR_SDC) --config $(PNR_CONFIG) --cores $(PNR_CORES) \
	--timeout $(PNR_TIMEOUT)

# Equivalence of a netlist and its RTL
# Takes: top, file list, parameters (NAME=VALUE), netlist, work folder, label.
# The settings are the Makefile's EQ_LIBS, EQ_MACRO_LIBS, EQ_IGNORE_CELLS,
# EQ_HINTS, EQ_BUDGET, EQ_MEMORY_GB and EQ_THREADS. The checker refuses paths
# through links and inputs in its own folder, so the script runs it in the
# real work folder with copies of its inputs one folder below.
EQUIV = python3 tools/equiv.py --tool $(EQCHECK) --ref-tool $(GATESYN) --top $1 --files $2 \
	$(addprefix --param ,$3) --netlist $4 --work $5 --label $6 \
	$(addprefix --lib ,$(EQ_LIBS)) $(addprefix --macro-lib ,$(EQ_MACRO_LIBS)) \
	$(foreach pattern,$(EQ_IGNORE_CELLS),--ignore-cell '$(pattern)') \
	$(if $(EQ_HINTS),--stages $(EQ_HINTS)) --budget $(EQ_BUDGET) --threads $(EQ_THREADS) \
	$(if $(EQ_MEMORY_GB),--memory-budget $(EQ_MEMORY_GB))

# Gate-level simulation from unknown values, in the team simulator
# Takes: top, file lists, cell model files, parameters (NAME=VALUE), run options.
# The cell models' specify blocks are left out (-nospecify), so the netlist
# runs at zero delay. Every register starts at x, as the simulator's four
# states give by default.
GATE_SIM_RUN = $(POPPY) sim --threads 1 --build-threads 1 -nospecify --top $1 $(addprefix -f ,$2) \
	$(addprefix -v ,$3) $(addprefix -G,$4) -sv_lib $(ZLIB_SO) $5
