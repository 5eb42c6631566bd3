// Top-level testbench classes
package tb_switch_pkg;
  import iw_pkg::*;

  import "DPI-C" function int unsigned iw_dpi_crc32(
    input int unsigned crc,
    input bit [1023:0] data,
    input int unsigned nbytes
  );

  // Beat on a link
  typedef bit [BEAT_W-1:0] beat_data_t;

  typedef struct packed {
    bit               valid;
    bit               start;
    bit               last;
    bit [BYTES_W-1:0] bytes;
    beat_data_t       data;
  } tb_beat_t;

  // Global registers
  localparam bit [19:0] REG_ID = 20'h00000;
  localparam bit [19:0] REG_BUILD = 20'h00004;
  localparam bit [19:0] REG_STATUS = 20'h00008;
  localparam bit [19:0] REG_CFG = 20'h00010;
  localparam bit [19:0] REG_TIME_PRESCALE = 20'h00014;
  localparam bit [19:0] REG_HOQ_LIMIT = 20'h00018;
  localparam bit [19:0] REG_LIFETIME = 20'h0001C;
  localparam bit [19:0] REG_CTL_INTERVAL = 20'h00020;
  localparam bit [19:0] REG_CTL_THRESHOLD = 20'h00024;
  localparam bit [19:0] REG_REPLAY_TIMEOUT = 20'h00028;
  localparam bit [19:0] REG_IRQ_STATUS = 20'h00030;
  localparam bit [19:0] REG_IRQ_ENABLE = 20'h00034;
  localparam bit [19:0] REG_PORT_RESET = 20'h00040;
  localparam bit [19:0] REG_LINK_STATE_LO = 20'h00044;
  localparam bit [19:0] REG_LINK_STATE_HI = 20'h00048;
  localparam bit [19:0] REG_DRAIN = 20'h0004C;
  localparam bit [19:0] REG_FATAL = 20'h00050;
  localparam bit [19:0] REG_FT_INDEX = 20'h00100;
  localparam bit [19:0] REG_FT_DATA = 20'h00104;
  localparam bit [19:0] REG_CRC_LOG = 20'h00210;
  localparam bit [19:0] REG_LINK_QUIET = 20'h0002C;
  localparam bit [19:0] REG_ECC_LOG = 20'h00200;
  localparam bit [19:0] REG_MRX_STATUS = 20'h00300;
  localparam bit [19:0] REG_MRX_POP = 20'h00304;
  localparam bit [19:0] REG_MTX_CTRL = 20'h00308;
  localparam bit [19:0] REG_MRX_DATA = 20'h00400;
  localparam bit [19:0] REG_MTX_DATA = 20'h00500;

  localparam bit [31:0] ID_VALUE = 32'h4957_5357;
  localparam bit [31:0] CTL_INTERVAL_RESET = 32'd256;

  // Per-port registers
  localparam bit [19:0] PORT_BASE = 20'h10000;
  localparam bit [19:0] PORT_STRIDE = 20'h00800;
  localparam bit [19:0] PREG_SL2VL_LO = 20'h000;
  localparam bit [19:0] PREG_SL2VL_HI = 20'h004;
  localparam bit [19:0] PREG_VL_ENABLE = 20'h008;
  localparam bit [19:0] PREG_HIGH_LIMIT = 20'h00C;
  localparam bit [19:0] PREG_ARB_HIGH = 20'h040;
  localparam bit [19:0] PREG_ARB_LOW = 20'h080;
  localparam bit [19:0] PREG_RESERVED = 20'h0C0;
  localparam bit [19:0] PREG_SHARED_MAX = 20'h0E0;
  localparam bit [19:0] PREG_MGMT_CELLS = 20'h100;
  localparam bit [19:0] PREG_DISC_COUNT = 20'h180;
  localparam bit [19:0] PREG_ERR_COUNT = 20'h1C0;
  localparam bit [19:0] PREG_RX_PKTS = 20'h200;
  localparam bit [19:0] PREG_TX_PKTS = 20'h240;
  localparam bit [19:0] PREG_CREDIT = 20'h280;

  // Receive and ECC error counters
  typedef enum int {
    ERR_CRC        = 0,
    ERR_LEN        = 1,
    ERR_RUNT       = 2,
    ERR_GIANT      = 3,
    ERR_FRAMING    = 4,
    ERR_STOMP_RCVD = 5,
    ERR_CTL_BAD    = 6,
    ERR_ECC_SINGLE = 7,
    ERR_ECC_DOUBLE = 8,
    ERR_RD_UNDERRUN = 9
  } err_index_e;

  // Counters that every test reconciles at its end
  // RD_UNDERRUN is left out, and read by the tests that make or forbid underruns.
  localparam int NUM_ERR = 9;
  localparam int NUM_RX_ERR = 7;

  // Idle cycles the PCS may leave inside one packet
  localparam int MAX_RX_IDLE = 8;

  // Faults the link channel can put on a packet
  typedef enum int {
    FAULT_NONE,
    FAULT_CRC,
    FAULT_LEN,
    FAULT_RUNT,
    FAULT_GIANT,
    FAULT_FRAME_BYTES,
    FAULT_FRAME_CUT,
    FAULT_LEN_BEAT,
    FAULT_STOMP,
    FAULT_CTL_CRC,
    FAULT_CTL_FLAGS
  } fault_e;

  // Address of a register of port p
  function automatic bit [19:0] port_reg(int port, bit [19:0] offset);
    return PORT_BASE + PORT_STRIDE * 20'(port) + offset;
  endfunction

  // Lane of a VL, or NUM_LANES for a VL that is neither data nor management
  function automatic int lane_or_none(int vl);
    return (vl < NUM_DATA_VLS || vl == MGMT_VL) ? vl_lane(VL_W'(vl)) : NUM_LANES;
  endfunction

  `include "tb_report.svh"
  `include "tb_backdoor.svh"
  `include "tb_packet.svh"
  `include "tb_expect.svh"
  `include "tb_ref_model.svh"
  `include "tb_scoreboard.svh"
  `include "tb_channel.svh"
  `include "tb_host.svh"
  `include "tb_traffic.svh"
  `include "tb_random_traffic.svh"
  `include "tb_list_traffic.svh"
  `include "tb_apb_driver.svh"
  `include "tb_endpoint.svh"
  `include "tb_subnet_manager.svh"
  `include "tb_cycle_stats.svh"
  `include "tb_env.svh"
  `include "tb_test.svh"
  `include "tb_test_single_packet.svh"
  `include "tb_test_random_mixed.svh"
  `include "tb_test_single_beat.svh"
  `include "tb_test_rx_errors.svh"
  `include "tb_test_no_route.svh"
  `include "tb_test_vl_blocked.svh"
  `include "tb_test_vl_burst.svh"
  `include "tb_test_table_rewrite.svh"
  `include "tb_test_reset_traffic.svh"
  `include "tb_failure_test.svh"
  `include "tb_test_recovery.svh"
  `include "tb_test_drop_unsent.svh"
  `include "tb_test_strand.svh"
  `include "tb_test_strand_case.svh"
  `include "tb_test_strand_retire.svh"
  `include "tb_test_strand_twice.svh"
  `include "tb_test_strand_reset.svh"
  `include "tb_test_strand_widened.svh"
  `include "tb_test_strand_fall.svh"
  `include "tb_test_strand_verdict.svh"
  `include "tb_test_strand_all.svh"
  `include "tb_test_timeouts.svh"
  `include "tb_test_link_flap.svh"
  `include "tb_test_port_reset.svh"
  `include "tb_test_mgmt.svh"
  `include "tb_test_irq.svh"
  `include "tb_test_ecc.svh"
  `include "tb_arb_model.svh"
  `include "tb_test_vl_arb.svh"
  `include "tb_test_latency.svh"
  `include "tb_test_throughput.svh"
  `include "tb_test_retry_errors.svh"
  `include "tb_test_retry_wrap.svh"
  `include "tb_test_retry_room.svh"
  `include "tb_test_retry_link_drop.svh"
  `include "tb_test_line_rate.svh"
  `include "tb_test_credit_wrap.svh"
  `include "tb_test_adaptive_rewrite.svh"
  `include "tb_test_adaptive_no_credit.svh"
  `include "tb_test_adaptive_pass.svh"
  `include "tb_test_dep_order.svh"
  `include "tb_test_early_end.svh"
  `include "tb_test_rx_idle.svh"
  `include "tb_test_bank_pressure.svh"
  `include "tb_test_pcs_stall.svh"
  `include "tb_test_replay_in_flight.svh"
  `include "tb_test_reset_committed.svh"
  `include "tb_test_output_drop.svh"
  `include "tb_test_alternate_outputs.svh"
  `include "tb_test_dep_fail.svh"
  `include "tb_test_bad_hdr_seq.svh"
  `include "tb_test_restart_flush.svh"
  `include "tb_test_init_ack_answer.svh"
  `include "tb_test_len_short.svh"
  `include "tb_test_ctl_neither.svh"
  `include "tb_test_seq_after_write.svh"
  `include "tb_test_flush_count.svh"
  `include "tb_test_credit_backed.svh"
  `include "tb_test_window_fourth.svh"
  `include "tb_test_window_reset.svh"
  `include "tb_test_credit_starve.svh"
  `include "tb_test_rewind_storm.svh"
  `include "tb_rewind_test.svh"
  `include "tb_test_rewind_pair.svh"
  `include "tb_test_held_reserve.svh"
  `include "tb_test_rewind_periodic.svh"
  `include "tb_test_retire_verdict.svh"

endpackage
