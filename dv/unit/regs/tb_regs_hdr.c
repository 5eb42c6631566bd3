/* Register header values for the register testbench */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "../../../sw/iw_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NAMED(n) {#n, (uint32_t)(n)}

struct named_value {
  const char *name;
  uint32_t value;
};

/* Global addresses and field constants */
static const struct named_value constants[] = {
  NAMED(IW_ID), NAMED(IW_BUILD), NAMED(IW_STATUS), NAMED(IW_CFG),
  NAMED(IW_TIME_PRESCALE), NAMED(IW_HOQ_LIMIT), NAMED(IW_LIFETIME),
  NAMED(IW_CTL_INTERVAL), NAMED(IW_CTL_THRESHOLD), NAMED(IW_REPLAY_TIMEOUT), NAMED(IW_LINK_QUIET),
  NAMED(IW_IRQ_STATUS), NAMED(IW_IRQ_ENABLE), NAMED(IW_PORT_RESET),
  NAMED(IW_LINK_STATE_LO), NAMED(IW_LINK_STATE_HI), NAMED(IW_DRAIN), NAMED(IW_FATAL),
  NAMED(IW_FT_INDEX), NAMED(IW_FT_DATA), NAMED(IW_ECC_LOG), NAMED(IW_CRC_LOG),
  NAMED(IW_MRX_STATUS), NAMED(IW_MRX_POP), NAMED(IW_MTX_CTRL), NAMED(IW_ID_VALUE),
  NAMED(IW_BUILD_ADAPTIVE), NAMED(IW_BUILD_RETRY), NAMED(IW_STATUS_INIT_DONE),
  NAMED(IW_IRQ_ECC_SINGLE), NAMED(IW_IRQ_ECC_DOUBLE), NAMED(IW_IRQ_FATAL), NAMED(IW_IRQ_CRC),
  NAMED(IW_IRQ_LINK_DOWN), NAMED(IW_IRQ_MRX), NAMED(IW_IRQ_MTX_DONE), NAMED(IW_IRQ_DISCARD),
  NAMED(IW_LINK_DOWN), NAMED(IW_LINK_ACTIVE), NAMED(IW_FT_VALID), NAMED(IW_FT_CORRECTED),
  NAMED(IW_FT_UNCORRECTABLE), NAMED(IW_FT_ENTRIES), NAMED(IW_LOG_VALID), NAMED(IW_LOG_DOUBLE),
  NAMED(IW_MTX_GO), NAMED(IW_MTX_CANCEL), NAMED(IW_MTX_CANCELLED), NAMED(IW_DISC_FLUSH), NAMED(IW_DISC_STRANDED), NAMED(IW_DISC_LOCAL_FULL),
  NAMED(IW_ERR_CRC), NAMED(IW_ERR_STOMP_RCVD), NAMED(IW_ERR_CTL_BAD),
  NAMED(IW_ERR_ECC_SINGLE), NAMED(IW_ERR_ECC_DOUBLE), NAMED(IW_ERR_RD_UNDERRUN),
};

/* Look up a constant by its macro name; an unknown name ends the run */
uint32_t tb_regs_const(const char *name) {
  size_t k;
  for (k = 0; k < sizeof(constants) / sizeof(constants[0]); k++) {
    if (strcmp(constants[k].name, name) == 0) {
      return constants[k].value;
    }
  }
  fprintf(stderr, "tb_regs_const: no constant %s in the register header\n", name);
  return 0xDEADBEEFu;
}

/* Address of an indexed or per-port register */
uint32_t tb_regs_addr(const char *name, uint32_t port, uint32_t index) {
  if (strcmp(name, "MRX_DATA") == 0) return IW_MRX_DATA(index);
  if (strcmp(name, "MTX_DATA") == 0) return IW_MTX_DATA(index);
  if (strcmp(name, "PORT_BASE") == 0) return IW_PORT_BASE(port);
  if (strcmp(name, "SL2VL_LO") == 0) return IW_SL2VL_LO(port);
  if (strcmp(name, "SL2VL_HI") == 0) return IW_SL2VL_HI(port);
  if (strcmp(name, "VL_ENABLE") == 0) return IW_VL_ENABLE(port);
  if (strcmp(name, "HIGH_LIMIT") == 0) return IW_HIGH_LIMIT(port);
  if (strcmp(name, "ARB_HIGH") == 0) return IW_ARB_HIGH(port, index);
  if (strcmp(name, "ARB_LOW") == 0) return IW_ARB_LOW(port, index);
  if (strcmp(name, "RESERVED") == 0) return IW_RESERVED(port, index);
  if (strcmp(name, "SHARED_MAX") == 0) return IW_SHARED_MAX(port, index);
  if (strcmp(name, "MGMT_CELLS") == 0) return IW_MGMT_CELLS(port);
  if (strcmp(name, "DISC_COUNT") == 0) return IW_DISC_COUNT(port, index);
  if (strcmp(name, "ERR_COUNT") == 0) return IW_ERR_COUNT(port, index);
  if (strcmp(name, "RX_PKTS") == 0) return IW_RX_PKTS(port, index);
  if (strcmp(name, "TX_PKTS") == 0) return IW_TX_PKTS(port, index);
  if (strcmp(name, "CREDIT") == 0) return IW_CREDIT(port, index);
  fprintf(stderr, "tb_regs_addr: no register %s in the register header\n", name);
  return 0xDEADBEEFu;
}

/* Field helpers of the header, applied to a and b */
uint32_t tb_regs_field(const char *name, uint32_t a, uint32_t b) {
  if (strcmp(name, "FT_INDEX_VAL") == 0) return IW_FT_INDEX_VAL(a, b);
  if (strcmp(name, "FT_PORT") == 0) return IW_FT_PORT(a);
  if (strcmp(name, "MTX_CTRL_VAL") == 0) return IW_MTX_CTRL_VAL(a, b);
  if (strcmp(name, "MRX_COUNT") == 0) return IW_MRX_COUNT(a);
  if (strcmp(name, "MRX_PORT") == 0) return IW_MRX_PORT(a);
  if (strcmp(name, "MRX_LENGTH") == 0) return IW_MRX_LENGTH(a);
  if (strcmp(name, "MRX_STOMPED") == 0) return IW_MRX_STOMPED(a);
  if (strcmp(name, "LOG_SOURCE") == 0) return IW_LOG_SOURCE(a);
  if (strcmp(name, "LOG_PORT") == 0) return IW_LOG_PORT(a);
  if (strcmp(name, "ARB_ENTRY") == 0) return IW_ARB_ENTRY(a, b);
  if (strcmp(name, "LINK_STATE") == 0) return IW_LINK_STATE(a, b);
  if (strcmp(name, "BUILD_PORTS") == 0) return IW_BUILD_PORTS(a);
  if (strcmp(name, "CFG_ADAPTIVE") == 0) return IW_CFG_ADAPTIVE(a);
  fprintf(stderr, "tb_regs_field: no field helper %s in the register header\n", name);
  return 0xDEADBEEFu;
}

#ifdef __cplusplus
}
#endif
