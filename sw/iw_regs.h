/* Iwate-SW register map */
#ifndef IW_REGS_H
#define IW_REGS_H

#include <stdint.h>

/* Global registers */
#define IW_ID                 0x00000u
#define IW_BUILD              0x00004u
#define IW_STATUS             0x00008u
#define IW_CFG                0x00010u
#define IW_TIME_PRESCALE      0x00014u
#define IW_HOQ_LIMIT          0x00018u
#define IW_LIFETIME           0x0001Cu
#define IW_CTL_INTERVAL       0x00020u
#define IW_CTL_THRESHOLD      0x00024u
#define IW_REPLAY_TIMEOUT     0x00028u
#define IW_LINK_QUIET         0x0002Cu
#define IW_IRQ_STATUS         0x00030u
#define IW_IRQ_ENABLE         0x00034u
#define IW_PORT_RESET         0x00040u
#define IW_LINK_STATE_LO      0x00044u
#define IW_LINK_STATE_HI      0x00048u
#define IW_DRAIN              0x0004Cu
#define IW_FATAL              0x00050u
#define IW_FT_INDEX           0x00100u
#define IW_FT_DATA            0x00104u
#define IW_ECC_LOG            0x00200u
#define IW_CRC_LOG            0x00210u
#define IW_MRX_STATUS         0x00300u
#define IW_MRX_POP            0x00304u
#define IW_MTX_CTRL           0x00308u
#define IW_MRX_DATA(w)        (0x00400u + 4u * (uint32_t)(w))
#define IW_MTX_DATA(w)        (0x00500u + 4u * (uint32_t)(w))

#define IW_ID_VALUE           0x49575357u

/* BUILD fields */
#define IW_BUILD_PORTS(v)     ((v) & 0xFFu)
#define IW_BUILD_ADAPTIVE     (1u << 8)
#define IW_BUILD_RETRY        (1u << 9)

/* STATUS fields */
#define IW_STATUS_INIT_DONE   (1u << 0)

/* CFG fields */
#define IW_CFG_ADAPTIVE(a)    ((uint32_t)(a) & 0x3u)

/* Interrupt causes */
#define IW_IRQ_ECC_SINGLE     (1u << 0)
#define IW_IRQ_ECC_DOUBLE     (1u << 1)
#define IW_IRQ_FATAL          (1u << 2)
#define IW_IRQ_CRC            (1u << 3)
#define IW_IRQ_LINK_DOWN      (1u << 4)
#define IW_IRQ_MRX            (1u << 5)
#define IW_IRQ_MTX_DONE       (1u << 6)
#define IW_IRQ_DISCARD        (1u << 7)

/* Link states in LINK_STATE_LO and LINK_STATE_HI */
#define IW_LINK_STATE(reg, p) (((reg) >> (2u * ((p) & 15u))) & 0x3u)
#define IW_LINK_DOWN          0u
#define IW_LINK_INIT          1u
#define IW_LINK_ACTIVE        2u

/* Forwarding-table access */
#define IW_FT_INDEX_VAL(idx, copy) (((uint32_t)(idx) & 0x3FFFu) | (((uint32_t)(copy) & 0x3Fu) << 16))
#define IW_FT_VALID           (1u << 31)
#define IW_FT_PORT(v)         ((v) & 0x3Fu)
#define IW_FT_CORRECTED       (1u << 8)
#define IW_FT_UNCORRECTABLE   (1u << 9)
#define IW_FT_ENTRIES         16384u

/* Error logs */
#define IW_LOG_VALID          (1u << 31)
#define IW_LOG_DOUBLE         (1u << 30)
#define IW_LOG_SOURCE(v)      (((v) >> 16) & 0x7u)
#define IW_LOG_PORT(v)        ((v) & 0x3Fu)

/* Management queues */
#define IW_MRX_COUNT(v)       ((v) & 0xFu)
#define IW_MRX_PORT(v)        (((v) >> 10) & 0x3Fu)
#define IW_MRX_LENGTH(v)      (((v) >> 16) & 0x1FFu)
#define IW_MRX_STOMPED(v)     (((v) >> 31) & 0x1u)
#define IW_MTX_CTRL_VAL(port, len) (((uint32_t)(port) & 0x3Fu) | (((uint32_t)(len) & 0x1FFu) << 16) | (1u << 31))
#define IW_MTX_GO             (1u << 31)
#define IW_MTX_CANCEL         (1u << 30)
#define IW_MTX_CANCELLED      (1u << 29)

/* Per-port registers */
#define IW_PORT_BASE(p)       (0x10000u + 0x800u * (uint32_t)(p))
#define IW_SL2VL_LO(p)        (IW_PORT_BASE(p) + 0x000u)
#define IW_SL2VL_HI(p)        (IW_PORT_BASE(p) + 0x004u)
#define IW_VL_ENABLE(p)       (IW_PORT_BASE(p) + 0x008u)
#define IW_HIGH_LIMIT(p)      (IW_PORT_BASE(p) + 0x00Cu)
#define IW_ARB_HIGH(p, e)     (IW_PORT_BASE(p) + 0x040u + 4u * (uint32_t)(e))
#define IW_ARB_LOW(p, e)      (IW_PORT_BASE(p) + 0x080u + 4u * (uint32_t)(e))
#define IW_RESERVED(p, v)     (IW_PORT_BASE(p) + 0x0C0u + 4u * (uint32_t)(v))
#define IW_SHARED_MAX(p, v)   (IW_PORT_BASE(p) + 0x0E0u + 4u * (uint32_t)(v))
#define IW_MGMT_CELLS(p)      (IW_PORT_BASE(p) + 0x100u)
#define IW_DISC_COUNT(p, r)   (IW_PORT_BASE(p) + 0x180u + 4u * (uint32_t)(r))
#define IW_ERR_COUNT(p, i)    (IW_PORT_BASE(p) + 0x1C0u + 4u * (uint32_t)(i))
#define IW_RX_PKTS(p, l)      (IW_PORT_BASE(p) + 0x200u + 4u * (uint32_t)(l))
#define IW_TX_PKTS(p, l)      (IW_PORT_BASE(p) + 0x240u + 4u * (uint32_t)(l))
#define IW_CREDIT(p, v)       (IW_PORT_BASE(p) + 0x280u + 4u * (uint32_t)(v))

#define IW_ARB_ENTRY(vl, weight) (((uint32_t)(vl) & 0xFu) | (((uint32_t)(weight) & 0xFFu) << 8))

/* Discard reasons, index of DISC_COUNT */
enum iw_disc_reason {
  IW_DISC_BAD_PKT = 1,
  IW_DISC_BAD_HDR = 2,
  IW_DISC_SEQ = 3,
  IW_DISC_NO_ROUTE = 4,
  IW_DISC_INVALID = 5,
  IW_DISC_DOWN = 6,
  IW_DISC_LOCAL_DATA = 7,
  IW_DISC_NO_CREDIT = 8,
  IW_DISC_MGMT_FULL = 9,
  IW_DISC_HOQ = 10,
  IW_DISC_LIFETIME = 11,
  IW_DISC_STRANDED = 12,
  IW_DISC_FLUSH = 13,
  IW_DISC_RESET = 14,
  IW_DISC_LOCAL_FULL = 15
};

/* Receive and ECC errors, index of ERR_COUNT */
enum iw_err_index {
  IW_ERR_CRC = 0,
  IW_ERR_LEN = 1,
  IW_ERR_RUNT = 2,
  IW_ERR_GIANT = 3,
  IW_ERR_FRAMING = 4,
  IW_ERR_STOMP_RCVD = 5,
  IW_ERR_CTL_BAD = 6,
  IW_ERR_ECC_SINGLE = 7,
  IW_ERR_ECC_DOUBLE = 8,
  IW_ERR_RD_UNDERRUN = 9
};

#endif
