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
	reset_traffic

# Target measurements and stress at 32 ports, which need a build of tb_switch with these parameters
TOP_TESTS_32 := \
	throughput \
	throughput_saturated \
	line_rate \
	latency
TOP_PARAMS_32 := NUM_PORTS=32

# Plusargs per build
# Link-level retry is not built yet, and the specification says both builds
# behave as RETRY_EN = 0 until it is, so the hosts of the default build run
# without retry.
TOP_PLUSARGS_default := +host_retry=0
