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
	credit_wrap \
	table_rewrite \
	reset_traffic \
	retry_errors \
	retry_wrap \
	retry_room \
	retry_link_drop \
	drop_unsent \
	strand_four \
	strand_masks \
	strand_retire_cycle \
	strand_retire_twice \
	strand_widened \
	strand_late \
	strand_commit \
	strand_verdict \
	strand_port_reset \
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
	mgmt_flood \
	irq_causes \
	ecc_buffer \
	ecc_table \
	ecc_pointer \
	ecc_replay \
	ecc_mgmt \
	vl_arb \
	random_mixed_a0 \
	random_mixed_a1 \
	adaptive_rewrite \
	adaptive_no_credit \
	adaptive_pass \
	dep_order \
	early_end_link \
	early_end_reset \
	rx_idle_limit \
	bank_pressure \
	pcs_stall \
	replay_in_flight \
	reset_committed \
	output_drop \
	alternate_outputs \
	dep_fail \
	bad_hdr_seq \
	restart_flush \
	init_ack_answer \
	len_short \
	ctl_neither \
	seq_after_write \
	flush_count \
	credit_backed \
	window_fourth \
	window_reset \
	credit_starve \
	rewind_storm \
	rewind_pair \
	held_reserve \
	rewind_periodic \
	rewind_periodic_held \
	retire_pre_verdict

# Target measurements at 32 ports, which need a build of tb_switch with these parameters
TOP_TESTS_32 := \
	latency \
	latency_idle \
	recovery \
	strand_all_32 \
	credit_backed_32

# Runs of TOP_TESTS_32 that make targets takes instead of make test
TOP32_LONG :=

# Target measurements at 32 ports that take over an hour each in the simulator,
# run by make targets and not by make test
TARGET_TESTS_32 := \
	throughput \
	throughput_saturated \
	line_rate
TOP_PARAMS_32 := NUM_PORTS=32

# Plusargs per build
# The default build runs link-level retry, so its hosts run it too.
TOP_PLUSARGS_default :=

# Tests of tb_fabric: two switches of 20 ports, each with 16 hosts and four
# links to the other, run as tb_fabric +test=<name> on both builds
FABRIC_TESTS := \
	fabric_mixed

# Two-switch target measurements, run by make targets
TARGET_FABRIC_TESTS := \
	fabric_spread \
	fabric_periodic
FABRIC_TB_FILES := dv/tb/fabric.f
