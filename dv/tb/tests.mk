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
	random_mixed_a0 \
	random_mixed_a1 \
	adaptive_rewrite \
	adaptive_no_credit \
	adaptive_pass

# Target measurements, which need a build of tb_switch with these parameters
TOP_TESTS_32 := \
	latency \
	throughput
TOP_PARAMS_32 := NUM_PORTS=32

# Plusargs per build
# Link-level retry is not built yet, and the specification says both builds
# behave as RETRY_EN = 0 until it is, so the hosts of the default build run
# without retry.
TOP_PLUSARGS_default := +host_retry=0

# Tests of tb_fabric: two switches of 20 ports, each with 16 hosts and four
# links to the other, run as tb_fabric +test=<name> on both builds
FABRIC_TESTS := \
	fabric_mixed \
	fabric_spread \
	fabric_periodic
FABRIC_TB_FILES := dv/tb/fabric.f
