# Top-level tests of tb_switch
# Each runs as tb_switch +test=<name> +seed=<n> on the default and base builds.

# Tests at the testbench's default of 8 ports
TOP_TESTS := \
	single_packet \
	random_mixed \
	single_beat \
	rx_errors \
	no_route \
	vl_blocked \
	vl_burst \
	table_rewrite \
	reset_traffic \
	strand_four \
	strand_masks \
	hoq_discard \
	lifetime \
	link_flap \
	link_rejoin \
	port_reset_input \
	port_reset_output \
	port_reset_both \
	mgmt_local \
	mgmt_send \
	mgmt_output \
	irq_causes \
	ecc_buffer \
	ecc_table \
	ecc_pointer \
	vl_arb

# Target measurements, which need a build of tb_switch with these parameters
TOP_TESTS_32 := \
	latency \
	throughput \
	recovery
TOP_PARAMS_32 := NUM_PORTS=32

# Plusargs per build
# Link-level retry is not built yet, and the specification says both builds
# behave as RETRY_EN = 0 until it is, so the hosts of the default build run
# without retry.
TOP_PLUSARGS_default := +host_retry=0

# Recovery target at 32 ports on each build: make test-recovery
# Variables of the Makefile that are set after this file is read are named
# here by their values, because a rule's targets are expanded as it is read.
RECOVERY_RESULTS := $(foreach b,$(BUILDS),build/test/$(SIM)/recovery.$(b).result)

.PHONY: test-recovery
test-recovery:
	@rm -f $(RECOVERY_RESULTS)
	@$(MAKE) --no-print-directory -j$(JOBS) $(RECOVERY_RESULTS)
	@$(SUMMARY) $(BUILDS:%=recovery.%)

build/sim/$(SIM)/switch32-%/build.status: FORCE
	@mkdir -p $(@D)
	@echo "building tb_switch at 32 ports ($* build)"
	@$(call SIM_BUILD,$(@D),tb_switch,$(MODEL_FILES) $(FILES_$*) $(TOP_TB_FILES),$(PARAMS_$*) $(TOP_PARAMS_32)) > $(@D)/build.log 2>&1; echo $$? > $@

$(RECOVERY_RESULTS): build/test/$(SIM)/recovery.%.result: build/sim/$(SIM)/switch32-%/build.status
	@$(RUN_TEST) recovery.$* recovery $(<D) $(call SIM_RUN,$(<D),tb_switch,$(MODEL_FILES) $(FILES_$*) $(TOP_TB_FILES),$(PARAMS_$*) $(TOP_PARAMS_32),+test=recovery +seed=$(SEED) $(TOP_PLUSARGS_$*))
