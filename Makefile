# Iwate-SW build and test

include tools/tools.mk

# Design builds
TOP := iw_switch
BUILDS := default base
FILES_default := rtl/iw_switch.f
FILES_base := rtl/iw_switch_base.f
PARAMS_default :=
PARAMS_base := ADAPTIVE_EN=0 RETRY_EN=0
LINT_WAIVERS := rtl/lint.vlt

# Models of the PDK's memory macros, which simulation and lint read and synthesis does not
MODEL_FILES := rtl/macros/models.f
MODEL_SOURCES := $(shell cat $(MODEL_FILES))

# Tests
UNIT_DIR := dv/unit
UNITS := $(patsubst $(UNIT_DIR)/%/files.f,%,$(wildcard $(UNIT_DIR)/*/files.f))
-include dv/tb/tests.mk
TOP_TB_FILES ?= dv/tb/files.f
KNOWN_FAILING := dv/tests/known_failing.txt
SEED ?= 1
JOBS ?= $(shell nproc)
COVERAGE ?= 0
sim_folder := $(SIM)$(if $(filter 1,$(COVERAGE)),-coverage)
TEST_DIR := build/test/$(sim_folder)
SIM_DIR := build/sim/$(sim_folder)

# Simulators that make test runs: the default and Verilator
# SIM on the command line narrows the run to that one simulator.
ifeq ($(origin SIM),command line)
TEST_SIMS ?= $(SIM)
else
TEST_SIMS ?= $(SIM) $(filter-out $(SIM),verilator)
endif
TIMEOUT ?= 3600
TIMEOUT_32 ?= 2400
# The target measurements run for 45 minutes to over an hour each in the team simulator.
TIMEOUT_TARGET ?= 10800

# A top-level test runs once per build, named <test>.<build>
# Verilator runs the 8-port top-level tests on both builds only with
# TOP_IN_VERILATOR=1, until a run of them has been seen to finish on the build
# machine. It leaves out the 32-port and two-switch tests, which the team
# simulator runs.
TOP_IN_VERILATOR ?= 0
skip_top := $(and $(filter verilator,$(SIM)),$(filter 0,$(TOP_IN_VERILATOR)))
per_build = $(foreach b,$(BUILDS),$(1:%=$(TEST_DIR)/%.$(b).result))
# Verilator leaves out the allocator's testbenches, which build a whole 32-port
# allocator, because no Verilator build of them has been completed on the build
# machine within CI's time.
VERILATOR_SKIP_UNITS := sw_alloc sw_alloc_flow sw_alloc_rate
sim_units := $(if $(filter verilator,$(SIM)),$(filter-out $(VERILATOR_SKIP_UNITS),$(UNITS)),$(UNITS))
UNIT_RESULTS := $(sim_units:%=$(TEST_DIR)/%.result)
TOP_RESULTS := $(if $(skip_top),,$(call per_build,$(TOP_TESTS)))
TOP32_RESULTS := $(if $(filter verilator,$(SIM)),,$(filter-out $(TOP32_LONG:%=$(TEST_DIR)/%.result),$(call per_build,$(TOP_TESTS_32))))
FABRIC_RESULTS := $(if $(filter verilator,$(SIM)),,$(call per_build,$(FABRIC_TESTS)))
TEST_NAMES := $(patsubst $(TEST_DIR)/%.result,%,$(TOP32_RESULTS) $(FABRIC_RESULTS) $(UNIT_RESULTS) $(TOP_RESULTS))

# Target measurements that take over an hour each, run by make targets
TARGET32_RESULTS := $(call per_build,$(TARGET_TESTS_32)) $(TOP32_LONG:%=$(TEST_DIR)/%.result)
TARGET_FABRIC_RESULTS := $(call per_build,$(TARGET_FABRIC_TESTS))
TARGET_NAMES := $(patsubst $(TEST_DIR)/%.result,%,$(TARGET32_RESULTS) $(TARGET_FABRIC_RESULTS))
test_of = $(basename $1)
build_of = $(patsubst .%,%,$(suffix $1))

# Open simulator
# Random start values stand in for the reset-free state of silicon.
# Verilator writes the code of every process once per instance, so the C++ of
# tb_switch grows with the number of ports (about 190 MB at 8 ports, and
# near twice that with modules inlined, so they are not). It is
# joined into SIM_BUILD_GROUPS files of a few MB each, because the compile of
# two files of about 100 MB each never finished on the build machine, and many
# small files each pay again for the large precompiled header.
# The C++ compile runs after Verilator has exited, because Verilator would hold
# its 2 GB while it waits, and it compiles the start-up code unoptimized.
SIM_BUILD_JOBS ?= 4
SIM_BUILD_GROUPS ?= 32
VERILATOR_FLAGS := --cc --exe --main --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	-fno-inline --output-groups $(SIM_BUILD_GROUPS) -LDFLAGS -lz
VERILATOR_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
# Coverage builds count lines and branches, and each run writes its counts
# beside its result.
ifeq ($(COVERAGE),1)
VERILATOR_FLAGS += --coverage-line
cov_file = +verilator+coverage+file+$(@:.result=.dat)
endif
# A unit testbench compiles as one file (VM_PARALLEL_BUILDS=0), because each of its
# hundred small files paid again for a precompiled header of about 190 MB. That
# took the build of tb_link_pair from 141 s of CPU time to 63 s and of tb_secded
# from 116 s to 72 s, with the same run times.
VERILATOR_UNIT_MAKE := VM_PARALLEL_BUILDS=0
ifeq ($(SIM),verilator)
SIM_BUILD = { verilator $(VERILATOR_FLAGS) -Mdir $1 --top-module $2 $(addprefix -f ,$3) $(addprefix -G,$4) && \
	make -C $1 -f V$2.mk -j $(SIM_BUILD_JOBS) $(VERILATOR_OPT) $(if $(filter tb_switch tb_fabric,$2),,$(VERILATOR_UNIT_MAKE)); }
SIM_RUN = $1/V$2 +verilator+rand+reset+2 +verilator+seed+$(SEED) $(cov_file) $5
endif

# Marker of an error or fatal line in a simulator's log, for the test summary
ifeq ($(SIM),verilator)
SIM_ERROR_LINE := %(Error|Fatal)
endif
ifndef SIM_RUN
$(error SIM=$(SIM) names no simulator known to this Makefile or tools/tools.mk)
endif

# Synthesis libraries: slow corner (SS, 0.63 V, 100 C), regular threshold
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIBS := $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_,AO_RVT_SS_nldm_211120.lib.gz \
	INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
	SIMPLE_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib)
SYN_LEFS := $(addprefix $(PLATFORM_DIR)/lef/,asap7_tech_1x_201209.lef asap7sc7p5t_28_R_1x_220121a.lef)
SYN_RC := $(PLATFORM_DIR)/setRC.tcl

# Memory macros behind the RAM wrappers
# Their Liberty files come after the cells', because the first file read gives the units.
SYN_MACROS := fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
SYN_LIBS += $(SYN_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
SYN_LEFS += $(SYN_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Synthesis settings
SYN_FILES := rtl/iw_switch.f
SYN_SDC = $(firstword $(wildcard syn/$(UNIT).sdc) syn/iw_switch.sdc)
SYN_RESET := i_rst_n
SYN_THREADS ?= 4
UNIT_PARAMS ?=
SYN_DIR ?= build/syn/$(UNIT)$(subst $(space),,$(foreach param,$(UNIT_PARAMS),.$(subst =,-,$(param))))
space := $(subst ,, )

# Largest array built from flops, per unit
# The transmit link layer keeps its beat FIFO (6 beats of 1,044 bits) in flops,
# past the 4,096 bits above which arrays go to RAM macros, and so does the input
# buffer with its read output FIFO (4 beats of 1,051 bits) in each port. The
# crossbar needs no limit, because its staging FIFOs are RAMs and their heads
# (3 beats of 1,045 bits) fit under it.
SYN_MEMORY_BITS = $(SYN_MEMORY_BITS_$(UNIT))
SYN_MEMORY_BITS_iw_port := 6264
SYN_MEMORY_BITS_iw_tx_link := 6264

# Modules built once for all their places
# The flat 32-port allocator was stopped past 19 GB of memory.
SYN_KEEP = $(SYN_KEEP_$(UNIT))
SYN_KEEP_iw_sw_alloc := iw_alloc_req iw_alloc_grant iw_alloc_accept iw_vl_arb

# Record a step's CPU time, wall time and peak memory in the named file
# scripts/ci_cost adds up every such file under build/.
COST_DIR := build/cost
TIMED = /usr/bin/time -f '%U %S %e %M' -o $1

# Memory admission
# Every step that can hold 1 GB or more waits until its estimate fits beside
# the estimates of the steps running, within MEM_BUDGET_GB (by default the
# memory of the machine or its cgroup, less a margin for the rest). Every step
# of one make, the mutant runs included, takes its ticket in ADMIT_DIR.
MEM_BUDGET_GB ?=
ADMIT_DIR := $(abspath build/admit)
export MEM_BUDGET_GB ADMIT_DIR
ADMIT = scripts/admit

# Estimates in GB, from the peaks measured in CI runs, rounded up
# The allocator's runs held up to 3.8 GB in the team simulator, its 32-port
# and two-switch runs 2.4 to 3.4 GB and its 8-port runs 0.7 to 1.1 GB.
# Verilator's unit builds held up to 0.9 GB, its builds of the register and
# crossbar testbenches up to 2.0 GB and of the 8-port switch about 2.5 GB.
# Runs in Verilator, builds in the team simulator and the other unit runs hold
# under 0.7 GB and take no estimate. The 32-port throughput runs of make targets
# grew to 6.7 GB in the team simulator, and one was killed for want of memory
# beside five others, so the target measurements take 7 GB. A time file gives the
# peak of a step's largest process and not the sum over its processes, so a
# Verilator build's parallel compiles can exceed its figure.
MEM_LINT := 7
MEM_ELAB := 1
MEM_BUILD_verilator := 1
MEM_BUILD_LARGE_verilator := 3
LARGE_BUILDS := regs xbar
MEM_RUN_ALLOC := 4
MEM_RUN_LARGE := 3.5
MEM_RUN_TOP := 1.2
MEM_RUN_TARGET := 7
LARGE_TESTS = $(TOP_TESTS_32) $(FABRIC_TESTS)
TARGET_TESTS = $(TARGET_TESTS_32) $(TARGET_FABRIC_TESTS)
build_memory = $(or $(MEM_BUILD_$(SIM)),0)
large_build_memory = $(or $(MEM_BUILD_LARGE_$(SIM)),0)
unit_build_memory = $(if $(filter $(LARGE_BUILDS),$1),$(large_build_memory),$(build_memory))
run_memory = $(if $(filter verilator,$(SIM)),0,$(if $(filter $(LONG_UNITS),$1),$(MEM_RUN_ALLOC),$(if $(filter $(TARGET_TESTS),$(call test_of,$1)),$(MEM_RUN_TARGET),$(if $(filter $(LARGE_TESTS),$(call test_of,$1)),$(MEM_RUN_LARGE),$(if $(call build_of,$1),$(MEM_RUN_TOP),0)))))

RUN_TEST = scripts/run_test $(TEST_DIR) $(TIMEOUT)
SUMMARY = SIM_ERROR_LINE='$(SIM_ERROR_LINE)' scripts/test_summary $(TEST_DIR) $(KNOWN_FAILING) $(SIM)

.PHONY: all ci lint test test-sim targets elab synth synth-unit pnr pnr-block mutants coverage coverage-report model model-start formal check-tools clean FORCE
.SECONDEXPANSION:

all: lint test elab mutants formal

# Run every step of CI from one pool of JOBS slots, then the totals of each simulator
# Make starts the steps in the order listed whenever a slot is free. The team
# simulator's tests come first, because they hold the longest runs and order
# them longest first, then the mutant table, whose rows run one after another
# in MUTANT_JOBS chains in its one slot, then each lint beside the tests, the
# formal proofs, Verilator's tests and elab.
CI_STEPS := test-in-$(SIM) mutants $(BUILDS:%=lint-%) formal $(filter-out test-in-$(SIM),$(TEST_SIMS:%=test-in-%)) \
	$(BUILDS:%=elab-%)

ci:
	@rm -f $(TEST_SIMS:%=build/test/%/totals.txt)
	@find build -name '*.time' -delete 2> /dev/null || true
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) --output-sync=line $(CI_STEPS) || status=1; \
	echo; \
	for sim in $(TEST_SIMS); do \
	  echo "SIM=$$sim: $$(tail -n 1 build/test/$$sim/totals.txt 2> /dev/null || echo 'no totals')"; \
	done; \
	exit $$status

# Lint each build
# The builds share the caller's job slots, and their Verilator lints wait for
# memory like the tests, because each holds about 6.5 GB and a lint beside the
# tests and mutant runs was killed for want of memory.
# Verilator's lint runs the whole conversion to C++ without writing it, so its
# DFG optimization is turned off (-fno-dfg). Its stages took 184 s of the 527 s
# of the default build's lint. Without them the lint of the switch gave the same
# messages, and on a small module it flagged a false loop through a bit slice
# (UNOPTFLAT) that DFG had hidden.
LINT_FLAGS := -Wall -fno-dfg
lint:
	@$(MAKE) --no-print-directory $(BUILDS:%=lint-%)

lint-%:
	@mkdir -p $(COST_DIR)
	$(ADMIT) $(MEM_LINT) lint-$* $(call TIMED,$(COST_DIR)/lint-verilator-$*.time) verilator --lint-only $(LINT_FLAGS) $(LINT_WAIVERS) --top-module $(TOP) -f $(MODEL_FILES) -f $(FILES_$*) $(addprefix -G,$(PARAMS_$*))
	$(call TIMED,$(COST_DIR)/lint-slang-$*.time) slang -Werror --top $(TOP) -f $(MODEL_FILES) -f $(FILES_$*) $(addprefix -G,$(PARAMS_$*))

# Check each build with the synthesis lint
elab:
	@$(MAKE) --no-print-directory -j2 $(BUILDS:%=elab-%)

elab-%:
	@mkdir -p $(COST_DIR)
	$(ADMIT) $(MEM_ELAB) elab-$* $(call TIMED,$(COST_DIR)/elab-$*.time) $(call ELAB_CMD,$(TOP),$(FILES_$*),$(PARAMS_$*),$(MODEL_SOURCES))

# Run every test in both simulators at once, then the totals of each
# The two runs share one pool of JOBS slots, so Verilator's builds overlap the
# team simulator's long tests.
test:
	@rm -f $(TEST_SIMS:%=build/test/%/totals.txt)
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(TEST_SIMS:%=test-in-%) || status=1; \
	echo; \
	for sim in $(TEST_SIMS); do \
	  echo "SIM=$$sim: $$(tail -n 1 build/test/$$sim/totals.txt 2> /dev/null || echo 'no totals')"; \
	done; \
	exit $$status

test-in-%:
	@$(MAKE) --no-print-directory test-sim SIM=$* TEST_JOBS_FLAG=

# Run every test in one simulator, then the summary
# The allocator's unit tests and the 32-port tests take longest, so they start
# first, then the top-level tests, whose builds are the longest in Verilator.
TEST_JOBS_FLAG ?= -j$(JOBS)
LONG_UNITS := sw_alloc sw_alloc_flow sw_alloc_rate
LONG_RESULTS := $(filter $(LONG_UNITS:%=$(TEST_DIR)/%.result),$(UNIT_RESULTS))
TEST_ORDER := $(LONG_RESULTS) $(TOP32_RESULTS) $(FABRIC_RESULTS) $(TOP_RESULTS) $(filter-out $(LONG_RESULTS),$(UNIT_RESULTS))

test-sim:
	@rm -f $(TEST_DIR)/*.result $(TEST_DIR)/totals.txt
	@$(if $(wildcard dv/tb/tests.mk),,echo "dv/tb/tests.mk not found")
	@echo "running $(words $(UNIT_RESULTS)) unit and $(words $(TOP32_RESULTS) $(FABRIC_RESULTS) $(TOP_RESULTS)) top-level tests, SIM=$(SIM)"
	@$(if $(TEST_NAMES),$(MAKE) --no-print-directory $(TEST_JOBS_FLAG) $(TEST_ORDER),true)
	@$(SUMMARY) $(TEST_NAMES)

# Run the long target measurements at 32 ports and on two switches, then the summary
targets:
	@rm -f $(TARGET32_RESULTS:%=%) $(TARGET_FABRIC_RESULTS:%=%)
	@$(MAKE) --no-print-directory -j$(JOBS) $(TARGET32_RESULTS) $(TARGET_FABRIC_RESULTS)
	@$(SUMMARY) $(TARGET_NAMES)

unit-%:
	@rm -f $(TEST_DIR)/$*.result
	@$(MAKE) --no-print-directory $(TEST_DIR)/$*.result
	@$(SUMMARY) $*

# Run one top-level test on one build, for example make top-single_packet.default
top-%:
	@rm -f $(TEST_DIR)/$*.result
	@$(MAKE) --no-print-directory $(TEST_DIR)/$*.result
	@$(SUMMARY) $*

# Compile each testbench once
# The outcome goes to build.status, so a failed build fails only its own tests.
$(SIM_DIR)/unit-%/build.status: FORCE
	@mkdir -p $(@D)
	@echo "building tb_$*"
	@$(ADMIT) $(call unit_build_memory,$*) tb_$* $(call TIMED,$(@D)/build.time) bash -c '$(call SIM_BUILD,$(@D),tb_$*,$(UNIT_DIR)/$*/files.f) > $(@D)/build.log 2>&1'; echo $$? > $@

$(SIM_DIR)/switch-%/build.status: FORCE
	@mkdir -p $(@D)
	@echo "building tb_switch ($* build)"
	@$(ADMIT) $(large_build_memory) tb_switch-$* $(call TIMED,$(@D)/build.time) bash -c '$(call SIM_BUILD,$(@D),tb_switch,$(MODEL_FILES) $(FILES_$*) $(TOP_TB_FILES),$(PARAMS_$*)) > $(@D)/build.log 2>&1'; echo $$? > $@

$(SIM_DIR)/switch32-%/build.status: FORCE
	@mkdir -p $(@D)
	@echo "building tb_switch ($* build, 32 ports)"
	@$(ADMIT) $(large_build_memory) tb_switch32-$* $(call TIMED,$(@D)/build.time) bash -c '$(call SIM_BUILD,$(@D),tb_switch,$(MODEL_FILES) $(FILES_$*) $(TOP_TB_FILES),$(PARAMS_$*) $(TOP_PARAMS_32)) > $(@D)/build.log 2>&1'; echo $$? > $@

# Run one test
$(UNIT_RESULTS): $(TEST_DIR)/%.result: $(SIM_DIR)/unit-%/build.status
	@$(ADMIT) $(call run_memory,$*) $* $(RUN_TEST) $* $* $(<D) $(call SIM_RUN,$(<D),tb_$*,$(UNIT_DIR)/$*/files.f,,+seed=$(SEED))

$(TOP_RESULTS): $(TEST_DIR)/%.result: $(SIM_DIR)/switch-$$(call build_of,$$*)/build.status
	@$(ADMIT) $(call run_memory,$*) $* $(RUN_TEST) $* $(call test_of,$*) $(<D) $(call SIM_RUN,$(<D),tb_switch,$(MODEL_FILES) $(FILES_$(call build_of,$*)) $(TOP_TB_FILES),$(PARAMS_$(call build_of,$*)),+test=$(call test_of,$*) +seed=$(SEED) $(TOP_PLUSARGS_$(call build_of,$*)))

# Two switches joined by four links, for the fabric tests
$(SIM_DIR)/fabric-%/build.status: FORCE
	@mkdir -p $(@D)
	@echo "building tb_fabric ($* build)"
	@$(ADMIT) $(large_build_memory) tb_fabric-$* $(call TIMED,$(@D)/build.time) bash -c '$(call SIM_BUILD,$(@D),tb_fabric,$(MODEL_FILES) $(FILES_$*) $(FABRIC_TB_FILES),$(PARAMS_$*)) > $(@D)/build.log 2>&1'; echo $$? > $@

$(FABRIC_RESULTS) $(TARGET_FABRIC_RESULTS): $(TEST_DIR)/%.result: $(SIM_DIR)/fabric-$$(call build_of,$$*)/build.status
	@$(ADMIT) $(call run_memory,$*) $* scripts/run_test $(TEST_DIR) $(if $(filter $@,$(TARGET_FABRIC_RESULTS)),$(TIMEOUT_TARGET),$(TIMEOUT_32)) $* $(call test_of,$*) $(<D) $(call SIM_RUN,$(<D),tb_fabric,$(MODEL_FILES) $(FILES_$(call build_of,$*)) $(FABRIC_TB_FILES),$(PARAMS_$(call build_of,$*)),+test=$(call test_of,$*) +seed=$(SEED) $(TOP_PLUSARGS_$(call build_of,$*)))

# Synthesize the switch unit by unit at full size
# The flat 32-port switch does not fit in the build machine's memory.
SYNTH_UNITS := iw_regs iw_err_mon iw_xbar iw_port iw_sw_alloc

synth:
	@status=0; \
	for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || { status=1; echo "synth: $$unit FAILED"; }; \
	done; \
	echo; \
	for unit in $(SYNTH_UNITS); do \
	  summary=build/syn/$$unit/summary.txt; \
	  if [ -f $$summary ]; then \
	    printf '%-12s %s\n' $$unit "$$(grep -h '^timing\|^worst slack\|^estimated slack' $$summary | tr -s ' ' | paste -sd ';')"; \
	  else \
	    printf '%-12s %s\n' $$unit 'no summary'; \
	  fi; \
	done; \
	exit $$status

$(TOP32_RESULTS) $(TARGET32_RESULTS): $(TEST_DIR)/%.result: $(SIM_DIR)/switch32-$$(call build_of,$$*)/build.status
	@$(ADMIT) $(call run_memory,$*) $* scripts/run_test $(TEST_DIR) $(if $(filter $@,$(TARGET32_RESULTS)),$(TIMEOUT_TARGET),$(TIMEOUT_32)) $* $(call test_of,$*) $(<D) $(call SIM_RUN,$(<D),tb_switch,$(MODEL_FILES) $(FILES_$(call build_of,$*)) $(TOP_TB_FILES),$(PARAMS_$(call build_of,$*)) $(TOP_PARAMS_32),+test=$(call test_of,$*) +seed=$(SEED) $(TOP_PLUSARGS_$(call build_of,$*)))

# Synthesize one unit alone, for example UNIT=iw_xbar UNIT_PARAMS=NUM_PORTS=8
synth-unit:
	$(if $(UNIT),,$(error name the unit, for example make synth-unit UNIT=iw_sw_alloc))
	@$(call SYNTH_UNIT,$(UNIT),$(SYN_FILES),$(UNIT_PARAMS),$(SYN_DIR))

# Lay out every block, then the checks of the routed netlists
# Each block is synthesized again into its own folder and laid out from there.
# A block missing its timing in synthesis is still laid out, because the
# layout's own checks decide. The blocks run one after another, and the
# target fails at the end if any block or check failed.
PNR_DIR := build/pnr
PNR_CONFIG := syn/layout/config.mk
PNR_CORES ?= 4
PNR_TIMEOUT ?= 3600
# The netlist checks that follow the layouts
PNR_CHECKS ?= pnr-eq-all gate-reset gate-test

# Blocks, their modules and their parameters (NAME=VALUE, empty at full size)
# One port is laid out unit by unit, because whole it left 6,141 routing
# violations after 36 minutes. The crossbar and the allocator are laid out at
# 8 ports, because at 32 they hold 1.65 and 2.85 million cells.
PNR_PORT_UNITS := iw_rx_link iw_tx_link iw_lookup iw_fwd_table iw_ibuf iw_order_window
PNR_BLOCKS := iw_regs iw_err_mon $(PNR_PORT_UNITS) iw_xbar_8port iw_sw_alloc_8port
PNR_TOP_iw_regs := iw_regs
PNR_TOP_iw_err_mon := iw_err_mon
PNR_TOP_iw_rx_link := iw_rx_link
PNR_TOP_iw_tx_link := iw_tx_link
PNR_TOP_iw_lookup := iw_lookup
PNR_TOP_iw_fwd_table := iw_fwd_table
PNR_TOP_iw_ibuf := iw_ibuf
PNR_TOP_iw_order_window := iw_order_window
PNR_TOP_iw_port := iw_port
PNR_TOP_iw_xbar_8port := iw_xbar
PNR_TOP_iw_sw_alloc_8port := iw_sw_alloc
PNR_PARAMS_iw_xbar_8port := NUM_PORTS=8
PNR_PARAMS_iw_sw_alloc_8port := NUM_PORTS=8

# Memory estimates in GB for admission, from the peaks of the layouts, rounded up
PNR_MEMORY_iw_regs := 5
PNR_MEMORY_iw_err_mon := 3
PNR_MEMORY_iw_rx_link := 2
PNR_MEMORY_iw_tx_link := 3
PNR_MEMORY_iw_lookup := 2
PNR_MEMORY_iw_fwd_table := 2
PNR_MEMORY_iw_ibuf := 4
PNR_MEMORY_iw_order_window := 2
PNR_MEMORY_iw_port := 7
PNR_MEMORY_iw_xbar_8port := 6
PNR_MEMORY_iw_sw_alloc_8port := 6
PNR_SDC = $(firstword $(wildcard syn/$(PNR_TOP_$(BLOCK)).sdc) syn/iw_switch.sdc)

pnr:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-block BLOCK=$$block || { status=1; echo "pnr: $$block FAILED"; }; \
	done; \
	$(if $(strip $(PNR_CHECKS)),$(MAKE) --no-print-directory -k $(PNR_CHECKS) || { status=1; echo "pnr: checks FAILED"; };) \
	echo; \
	scripts/pnr_table $(PNR_BLOCKS:%=$(PNR_DIR)/%/summary.txt); \
	exit $$status

# Synthesize and lay out one block, for example make pnr-block BLOCK=iw_regs
pnr-block:
	$(if $(PNR_TOP_$(BLOCK)),,$(error name a block of PNR_BLOCKS, for example make pnr-block BLOCK=iw_regs))
	@$(MAKE) --no-print-directory synth-unit UNIT=$(PNR_TOP_$(BLOCK)) UNIT_PARAMS='$(PNR_PARAMS_$(BLOCK))' \
	  SYN_DIR=$(PNR_DIR)/$(BLOCK)/syn || echo "pnr: $(BLOCK) missed synthesis, laid out all the same"
	@$(ADMIT) $(or $(PNR_MEMORY_$(BLOCK)),8) pnr-$(BLOCK) $(call PNR_LAYOUT,$(BLOCK),$(PNR_TOP_$(BLOCK)),$(PNR_PARAMS_$(BLOCK)),$(PNR_DIR)/$(BLOCK))

# Run the mutant table, each row on its own copy of rtl/ against its unit test or
# its 8-port top-level test on the default build
# A run ends at its first error, because one failed check kills the row.
MUTANT_JOBS ?= $(JOBS)
MUTANT_TIMEOUT ?= 2400
MUTANT_IDS ?=
MUTANT_OUT ?= build/mutants
mutant_tests := $(UNITS) $(TOP_TESTS:%=%.default)
mutant_memory = $(strip $(foreach test,$(mutant_tests),$(if $(filter-out 0,$(call run_memory,$(test))),$(test)=$(call run_memory,$(test)))))

mutants:
	@scripts/mutants_run --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --out $(MUTANT_OUT) $(MUTANT_IDS) \
	  --build-memory $(build_memory) --memory '$(mutant_memory)' \
	  --switch-files '$(MODEL_FILES) $(FILES_default) $(TOP_TB_FILES)' \
	  --build '$(call SIM_BUILD,@WORK@,@TOP@,@FILES@)' \
	  --run '$(call SIM_RUN,@WORK@,@TOP@,@FILES@,,+seed=$(SEED) @ARGS@ $(SIM_FIRST_ERROR))'

# Measure line and branch coverage in Verilator over the unit tests and the
# 8-port top-level tests, then report it per RTL file
COVERAGE_DIR := build/coverage
COVERAGE_MIN ?= 90

coverage:
	@rm -rf $(COVERAGE_DIR) build/test/verilator-coverage
	@status=0; \
	$(MAKE) --no-print-directory test-sim SIM=verilator COVERAGE=1 TOP_IN_VERILATOR=1 || status=1; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	exit $$status

# Merge the counts of every run, annotate the sources and report each RTL file
# The memory macros' models are left out, because they stand in for the PDK's
# macros and are not part of the design. The CRC's matrix functions are left
# out, because only the elaborator runs them, to compute its constant tables.
COVERAGE_EXCLUDE_FUNCTIONS := $(addprefix rtl/iw_crc32.sv:,shift_forward shift_back data_row data_matrix \
	square_columns shift_matrices)

coverage-report:
	@rm -rf $(COVERAGE_DIR)
	@mkdir -p $(COVERAGE_DIR)
	@echo "merging $(words $(wildcard build/test/verilator-coverage/*.dat)) coverage files"
	@missing=0; \
	for result in build/test/verilator-coverage/*.result; do \
	  [ -f $${result%.result}.dat ] || { echo "no counts from $$(basename $$result .result): $$(cat $$result)"; missing=1; }; \
	done; \
	exit $$missing
	verilator_coverage --write $(COVERAGE_DIR)/coverage.dat build/test/verilator-coverage/*.dat
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/coverage.dat > $(COVERAGE_DIR)/annotate.log
	scripts/coverage_report --min $(COVERAGE_MIN) --exclude rtl/macros/ $(addprefix --exclude-function ,$(COVERAGE_EXCLUDE_FUNCTIONS)) --missed $(COVERAGE_DIR)/missed.txt $(COVERAGE_DIR)/coverage.dat

model:
	bash model/run.sh

# Run the start path model at 32 ports
model-start:
	python3 model/start/start_path.py

# Run the formal proofs in dv/formal, FORMAL_JOBS at a time, then the summary
# A proof is named by its file, or by file.task for a file with tasks.
FORMAL_PROOFS := cmdq fifo.depth3 fifo.depth4 lane.prove rr_arb.n3 rr_arb.n4 stage.depth4
FORMAL_DIR := build/formal
FORMAL_JOBS ?= 2
FORMAL_TIMEOUT ?= 600

formal:
	@rm -f $(FORMAL_DIR)/*.result
	@echo "running $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_PROOFS:%=$(FORMAL_DIR)/%.result) || true
	@scripts/proof_summary $(FORMAL_DIR) $(FORMAL_PROOFS)

$(FORMAL_DIR)/%.result: $(FORMAL_DIR)/iw_pkg_cells4.sv $(FORMAL_DIR)/iw_pkg_beat64.sv FORCE
	@scripts/run_proof $(FORMAL_DIR) $(FORMAL_TIMEOUT) $*

# Copy the package with smaller sizes, and fail if a size is not found
# Each copy is written under its own name and then moved, because the two
# simulators' test runs can ask for it at once.
# The command queue takes its size from NUM_CELLS and CELL_W, and the staging
# FIFO its beat from BEAT_W, none of them parameters. Their proofs and harness
# tests read these copies.
$(FORMAL_DIR)/iw_pkg_cells4.sv: rtl/iw_pkg.sv
	@mkdir -p $(@D)
	@tmp=$@.$$$$; sed -e 's/NUM_CELLS = 1024;/NUM_CELLS = 4;/' -e 's/CELL_W = 10;/CELL_W = 2;/' $< > $$tmp; \
	grep -q 'NUM_CELLS = 4;' $$tmp && grep -q 'CELL_W = 2;' $$tmp && mv $$tmp $@ || \
	  { echo "$<: NUM_CELLS = 1024 or CELL_W = 10 not found"; rm -f $$tmp; exit 1; }

$(FORMAL_DIR)/iw_pkg_beat64.sv: rtl/iw_pkg.sv
	@mkdir -p $(@D)
	@tmp=$@.$$$$; sed -e 's/BEAT_W = 1024;/BEAT_W = 64;/' $< > $$tmp; \
	grep -q 'BEAT_W = 64;' $$tmp && mv $$tmp $@ || { echo "$<: BEAT_W = 1024 not found"; rm -f $$tmp; exit 1; }

$(SIM_DIR)/unit-formal_cmdq/build.status: $(FORMAL_DIR)/iw_pkg_cells4.sv
$(SIM_DIR)/unit-formal_stage/build.status: $(FORMAL_DIR)/iw_pkg_beat64.sv

# Equivalence of each block's netlists and its RTL
# Both the synthesized and the routed netlist are checked, and a missing one
# fails. The routed netlist holds the layout's taps, fillers and decaps, which
# have no pins and are left out; its buffers stay in the check.
EQ_DIR := build/eq
EQ_NETLISTS ?= syn final
EQ_MACRO_LIBS := $(SYN_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)
EQ_LIBS := $(filter-out $(EQ_MACRO_LIBS),$(SYN_LIBS))
EQ_IGNORE_CELLS := TAPCELL_ASAP7_75t_* FILLER*_ASAP7_75t_* DECAP*_ASAP7_75t_*
EQ_BUDGET ?= 3600
EQ_MEMORY_GB ?=
EQ_THREADS ?= 2
EQ_HINTS = $(wildcard $(PNR_DIR)/$(BLOCK)/syn/stages)
eq_netlist_syn = $(PNR_DIR)/$1/syn/$(PNR_TOP_$1).v
eq_netlist_final = $(PNR_DIR)/$1/final.v

# Memory estimates of the checks in GB
# The check of iw_port with the stages as hints grew past 6.5 GB.
MEM_EQ := 2
MEM_EQ_iw_port := 7

.PHONY: pnr-eq pnr-eq-all pnr-eq-netlist

# Check one block's netlists, for example make pnr-eq BLOCK=iw_regs
pnr-eq:
	$(if $(filter $(BLOCK),$(PNR_BLOCKS)),,$(error name a block of PNR_BLOCKS, for example make pnr-eq BLOCK=$(firstword $(PNR_BLOCKS))))
	@status=0; \
	for netlist in $(EQ_NETLISTS); do \
	  $(MAKE) --no-print-directory pnr-eq-netlist BLOCK=$(BLOCK) EQ_NETLIST=$$netlist || status=1; \
	done; \
	exit $$status

pnr-eq-netlist:
	$(if $(filter syn final,$(EQ_NETLIST)),,$(error EQ_NETLIST must be syn or final))
	@mkdir -p $(COST_DIR)
	@rm -f $(EQ_DIR)/$(BLOCK)/$(EQ_NETLIST)/summary.txt
	@$(ADMIT) $(or $(MEM_EQ_$(PNR_TOP_$(BLOCK))),$(MEM_EQ)) eq-$(BLOCK)-$(EQ_NETLIST) \
	  $(call TIMED,$(COST_DIR)/eq-$(BLOCK)-$(EQ_NETLIST).time) \
	  $(call EQUIV,$(PNR_TOP_$(BLOCK)),$(SYN_FILES),$(PNR_PARAMS_$(BLOCK)),$(call eq_netlist_$(EQ_NETLIST),$(BLOCK)),$(EQ_DIR)/$(BLOCK)/$(EQ_NETLIST),$(BLOCK).$(EQ_NETLIST))

# Check every block, then the results
pnr-eq-all:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  $(MAKE) --no-print-directory pnr-eq BLOCK=$$block || status=1; \
	done; \
	echo; \
	printf '%-22s %-6s %s\n' block netlist result; \
	for block in $(PNR_BLOCKS); do \
	  for netlist in $(EQ_NETLISTS); do \
	    summary=$(EQ_DIR)/$$block/$$netlist/summary.txt; \
	    result=$$(sed -n 's/^result *//p' $$summary 2> /dev/null); \
	    check=$$(sed -n 's/^check *//p' $$summary 2> /dev/null); \
	    printf '%-22s %-6s %s\n' $$block $$netlist "$${result:-no result}$${check:+, $$check}"; \
	  done; \
	done; \
	exit $$status

# Reset of each block's netlists, started from unknown values
# Every register and memory starts at x. The block is held in reset for
# GATE_RESET_CYCLES with every input idle, and its control outputs must then be
# known in each of the next GATE_CHECK_CYCLES cycles. The synthesized netlist
# of every block is run, and the routed one where the layout has written it.
GATE_DIR := build/gate
GATE_CELL_MODELS := $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v)) $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_RESET_CYCLES ?= 1
GATE_CHECK_CYCLES ?= 5000
GATE_TIMEOUT ?= 3600
MEM_GATE_RESET := 1
gate_netlist_syn = $(eq_netlist_syn)
gate_netlist_final = $(eq_netlist_final)

.PHONY: gate-reset gate-reset-one

gate-reset:
	@status=0; \
	for block in $(PNR_BLOCKS); do \
	  for netlist in syn final; do \
	    $(MAKE) --no-print-directory gate-reset-one BLOCK=$$block GATE_NETLIST=$$netlist || status=1; \
	  done; \
	done; \
	echo; \
	printf '%-22s %-6s %s\n' block netlist result; \
	for block in $(PNR_BLOCKS); do \
	  for netlist in syn final; do \
	    printf '%-22s %-6s %s\n' $$block $$netlist "$$(cat $(GATE_DIR)/reset/$$block.$$netlist.result 2> /dev/null || echo 'FAIL no result')"; \
	  done; \
	done; \
	exit $$status

# Run one block's netlist, for example make gate-reset-one BLOCK=iw_regs GATE_NETLIST=syn
# A routed netlist that the layout has not written yet is reported and not run.
gate-reset-one:
	$(if $(filter $(BLOCK),$(PNR_BLOCKS)),,$(error name a block of PNR_BLOCKS))
	$(if $(filter syn final,$(GATE_NETLIST)),,$(error GATE_NETLIST must be syn or final))
	@work=$(GATE_DIR)/reset/$(BLOCK).$(GATE_NETLIST); \
	netlist=$(call gate_netlist_$(GATE_NETLIST),$(BLOCK)); \
	bench=dv/gate/tb_reset_$(PNR_TOP_$(BLOCK)).sv; \
	mkdir -p $$work; rm -f $(GATE_DIR)/reset/$(BLOCK).$(GATE_NETLIST).result; \
	if [ $(GATE_NETLIST) = final ] && [ ! -f $$netlist ]; then \
	  echo "not run, no routed netlist" > $(GATE_DIR)/reset/$(BLOCK).$(GATE_NETLIST).result; \
	  echo "gate-reset: $(BLOCK) has no routed netlist $$netlist yet"; exit 0; \
	fi; \
	{ [ -f $$bench ] || echo "no reset testbench $$bench"; [ -s $$netlist ] || echo "no netlist $$netlist"; } > $$work/build.log; \
	if [ -s $$work/build.log ]; then echo 1; else echo 0; fi > $$work/build.status; \
	{ cat dv/gate/reset.f $(MODEL_FILES); echo $$bench; echo $$netlist; } > $$work/files.f; \
	$(ADMIT) $(MEM_GATE_RESET) gate-reset-$(BLOCK) scripts/run_test $(GATE_DIR)/reset $(GATE_TIMEOUT) $(BLOCK).$(GATE_NETLIST) \
	  gate_reset_$(PNR_TOP_$(BLOCK)) $$work \
	  $(call GATE_SIM_RUN,tb_reset_$(PNR_TOP_$(BLOCK)),$$work/files.f,$(GATE_CELL_MODELS),$(PNR_PARAMS_$(BLOCK)) \
	  RESET_CYCLES=$(GATE_RESET_CYCLES) CHECK_CYCLES=$(GATE_CHECK_CYCLES)); \
	  grep -qx PASS $(GATE_DIR)/reset/$(BLOCK).$(GATE_NETLIST).result

# One top-level test on the units' synthesized netlists
# The switch's own RTL joins the units, each synthesized at the test's
# parameters (GATE_TEST_PARAMS) and given a parameter header in its copy, so
# that the top's parameter overrides land. The testbench drops its probes
# inside the switch (TB_NETLIST).
GATE_TEST ?= single_packet
GATE_TEST_PARAMS := NUM_PORTS=8
GATE_TEST_UNITS := iw_port iw_sw_alloc iw_xbar iw_regs iw_err_mon
GATE_TEST_DIR := $(GATE_DIR)/test
GATE_TEST_TIMEOUT ?= 7200
GATE_TEST_RTL := rtl/iw_pkg.sv rtl/iw_tx_pkg.sv rtl/iw_alloc_pkg.sv rtl/iw_regs_pkg.sv rtl/iw_rx_pkg.sv rtl/iw_switch.sv
MEM_GATE_TEST := 5
SYN_SOURCES := $(shell cat $(SYN_FILES))
gate_test_header := \#(parameter NUM_PORTS = 0, parameter ADAPTIVE_EN = 0, parameter RETRY_EN = 0)

.PHONY: gate-test

gate-test: $(GATE_TEST_UNITS:%=$(GATE_TEST_DIR)/syn/%.v)
	@work=$(GATE_TEST_DIR)/switch; mkdir -p $$work; rm -f $(GATE_TEST_DIR)/$(GATE_TEST).result; \
	echo 0 > $$work/build.status; \
	{ printf '%s\n' $(GATE_TEST_RTL) $^; cat $(MODEL_FILES) $(TOP_TB_FILES); echo +define+TB_NETLIST; } > $$work/files.f; \
	$(ADMIT) $(MEM_GATE_TEST) gate-test scripts/run_test $(GATE_TEST_DIR) $(GATE_TEST_TIMEOUT) $(GATE_TEST) $(GATE_TEST) $$work \
	  $(call GATE_SIM_RUN,tb_switch,$$work/files.f,$(GATE_CELL_MODELS),$(GATE_TEST_PARAMS),+test=$(GATE_TEST) +seed=$(SEED)); \
	grep -qx PASS $(GATE_TEST_DIR)/$(GATE_TEST).result

# Synthesize a unit at the test's parameters and copy its netlist with the header
# A unit that misses its timing still gives its netlist, which the test runs.
$(GATE_TEST_DIR)/syn/%.v: $(SYN_SOURCES)
	@$(MAKE) --no-print-directory synth-unit UNIT=$* UNIT_PARAMS='$(GATE_TEST_PARAMS)' SYN_DIR=$(GATE_TEST_DIR)/syn/$* || \
	  echo "gate-test: $* missed its timing, its netlist is run all the same"
	@test -s $(GATE_TEST_DIR)/syn/$*/$*.v || { echo "gate-test: no netlist of $*"; exit 1; }
	sed 's/^module $*(/module $* $(gate_test_header) (/' $(GATE_TEST_DIR)/syn/$*/$*.v > $@
	@grep -q '^module $* #' $@ || { echo "gate-test: module $* not found in its netlist"; rm -f $@; exit 1; }

check-tools:
	@for tool in verilator slang yosys yosys-abc $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done; echo "tools found: verilator slang yosys yosys-abc $(TEAM_TOOLS)"

clean:
	rm -rf build/test build/sim

FORCE:
