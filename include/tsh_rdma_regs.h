/* tussah-RDMA register map, WQE and CQE layouts for firmware */
#ifndef TSH_RDMA_REGS_H
#define TSH_RDMA_REGS_H

#include <stdint.h>

/* Port registers */
#define TSH_ID                  0x00000u
#define TSH_ID_VALUE            0x54534831u
#define TSH_VERSION             0x00004u
#define TSH_CTRL                0x00008u
#define TSH_CTRL_ENABLE         (1u << 0)
#define TSH_CTRL_QUIESCE        (1u << 1)
#define TSH_CTRL_PACE_200G      (1u << 2)
#define TSH_STATUS              0x0000Cu
#define TSH_STATUS_IDLE         (1u << 0)
#define TSH_STATUS_CMD_BUSY     (1u << 1)
#define TSH_STATUS_CLEAR_DONE   (1u << 2)
#define TSH_SRC_MAC_LO          0x00010u
#define TSH_SRC_MAC_HI          0x00014u
#define TSH_SRC_IPV4            0x00018u
#define TSH_SRC_IPV6(w)         (0x00020u + 4u * (w))
#define TSH_UDP_DPORT           0x00030u
#define TSH_VLAN                0x00034u
#define TSH_DSCP                0x00038u
#define TSH_DRR_QUANTUM         0x00040u
#define TSH_DRR_QUANTUM_MIN     4096u
#define TSH_DRR_QUANTUM_MASK    0x1FFFFu
#define TSH_RTO_LEAD            0x00044u
#define TSH_RNR_DELAY           0x00048u
#define TSH_ACK_COUNT           0x0004Cu
#define TSH_ACK_TIMER           0x00050u
#define TSH_AIMD_DEC_SHIFT      0x00054u
#define TSH_AIMD_INC_STEP       0x00058u
#define TSH_AIMD_DEC_INTERVAL   0x0005Cu
#define TSH_AIMD_INC_INTERVAL   0x00060u
#define TSH_RATE_MIN            0x00064u
#define TSH_ERR_STICKY          0x00080u
#define TSH_ERR_CQE_WRITE       (1u << 0)
#define TSH_ERR_MSI_WRITE       (1u << 1)
#define TSH_COUNTER(n)          (0x00100u + 4u * (n))

/* Event counters */
enum tsh_counter {
  TSH_CNT_RX_FRAMES = 0,
  TSH_CNT_RX_DROP_FULL = 1,
  TSH_CNT_RX_DROP_MAC_ERR = 2,
  TSH_CNT_RX_DROP_HEADER = 3,
  TSH_CNT_RX_DROP_CRC = 4,
  TSH_CNT_RX_DROP_QP_RANGE = 5,
  TSH_CNT_RX_DROP_QP_STATE = 6,
  TSH_CNT_RX_DUPLICATE = 7,
  TSH_CNT_RX_DROP_NO_BITMAP = 8,
  TSH_CNT_RX_ECN = 9,
  TSH_CNT_TX_FRAMES = 10,
  TSH_CNT_TX_RETX_PKTS = 11,
  TSH_CNT_TX_LOCAL_LOSS = 12,
  TSH_CNT_ACK_SENT = 13,
  TSH_CNT_NAK_SENT = 14,
  TSH_CNT_RTO_EXPIRY = 15,
  TSH_CNT_MIGRATION = 16,
  TSH_CNT_QP_ERROR = 17,
  TSH_CNT_DB_IGNORED = 18,
  TSH_CNT_DB_REFUSED = 19,
  TSH_CNT_CQE_WRITTEN = 20,
  TSH_CNT_MSI_SENT = 21,
  TSH_CNT_RX_CTRL_DROP = 22,
  TSH_CNT_RNR_NAK_SENT = 23,
  TSH_CNT_TX_RETX_COVERED = 24,
  TSH_CNT_RETX_READ_ERR_COVERED = 25,
  TSH_CNT_RX_DROP_NO_IMM = 26,
  TSH_NUM_COUNTERS = 27
};

/* Context window and qp_modify */
#define TSH_QP_CFG(n)           (0x01000u + 4u * (n))
#define TSH_QP_SQ_PSN           0x01020u
#define TSH_QP_RQ_PSN           0x01024u
#define TSH_QP_RATE             0x01028u
#define TSH_QP_CMD              0x01040u
#define TSH_QP_CMD_STATUS       0x01044u
#define TSH_CTX_READ(w)         (0x01080u + 4u * (w))

#define TSH_QP_CFG0(mtu, gbn, ipv6, prio, retry, npaths, sqlog, scq, rcq) \
  (((uint32_t)(mtu) & 3u) | (((uint32_t)(gbn) & 1u) << 2) |              \
   (((uint32_t)(ipv6) & 1u) << 3) | (((uint32_t)(prio) & 7u) << 4) |     \
   (((uint32_t)(retry) & 7u) << 7) | ((((uint32_t)(npaths) - 1u) & 3u) << 10) | \
   (((uint32_t)(sqlog) & 15u) << 12) | (((uint32_t)(scq) & 15u) << 16) |  \
   (((uint32_t)(rcq) & 15u) << 20))
#define TSH_QP_CFG1(dest_qp, rto_us) \
  (((uint32_t)(dest_qp) & 0xFFFFu) | (((uint32_t)(rto_us) & 0xFFFu) << 16))
#define TSH_QP_PATH(sport, route) \
  (((uint32_t)(sport) & 0xFFFFu) | (((uint32_t)(route) & 15u) << 16))
#define TSH_QP_CMD_MODIFY(qp, state) \
  ((1u << 31) | (((uint32_t)(state) & 7u) << 16) | ((uint32_t)(qp) & 0x3FFu))
#define TSH_QP_CMD_READ(qp)     ((uint32_t)(qp) & 0x3FFu)
#define TSH_QP_CMD_BUSY         (1u << 0)
#define TSH_QP_CMD_RESULT(s)    (((s) >> 4) & 15u)

enum tsh_mtu { TSH_MTU_1024 = 0, TSH_MTU_2048 = 1, TSH_MTU_4096 = 2 };

enum tsh_qp_state {
  TSH_QPS_RESET = 0,
  TSH_QPS_INIT = 1,
  TSH_QPS_RTR = 2,
  TSH_QPS_RTS = 3,
  TSH_QPS_ERROR = 4
};

enum tsh_modify_result {
  TSH_MOD_OK = 0,
  TSH_MOD_BUSY = 1,
  TSH_MOD_BAD_STATE = 2,
  TSH_MOD_FLUSH_PENDING = 3,
  TSH_MOD_BAD_QP = 4,
  TSH_MOD_BAD_CONFIG = 5,
  TSH_MOD_CQ_FULL = 6
};

/* Route table, CQ table, MR table */
#define TSH_ROUTE(e)            (0x02000u + 32u * (e))
#define TSH_ROUTE_MAC_LO        0x00u
#define TSH_ROUTE_MAC_HI        0x04u
#define TSH_ROUTE_IP(w)         (0x08u + 4u * (w))

#define TSH_CQ(c)               (0x04000u + 32u * (c))
#define TSH_CQ_BASE_LO          0x00u
#define TSH_CQ_BASE_HI          0x04u
#define TSH_CQ_SIZE             0x08u
#define TSH_CQ_SIZE_VALID       (1u << 31)
#define TSH_CQ_CI               0x0Cu
#define TSH_CQ_PI               0x10u
#define TSH_CQ_ARM              0x14u
#define TSH_CQ_MSI_ADDR_LO      0x18u
#define TSH_CQ_MSI_ADDR_HI      0x1Cu

#define TSH_MR(m)               (0x08000u + 16u * (m))
#define TSH_MR_BASE_LO          0x0u
#define TSH_MR_BASE_HI          0x4u
#define TSH_MR_LENGTH           0x8u
#define TSH_MR_KEY              0xCu
#define TSH_MR_KEY_WRITE        (1u << 30)
#define TSH_MR_KEY_VALID        (1u << 31)
#define TSH_RKEY(tag, index)    ((((uint32_t)(tag) & 0xFFFFFFu) << 8) | ((uint32_t)(index) & 0xFFu))

/* Doorbells */
#define TSH_SQ_DOORBELL(qp)     (0x40000u + 4u * (qp))
#define TSH_RQ_DOORBELL(qp)     (0x41000u + 4u * (qp))

#define TSH_NUM_QP              1024u
#define TSH_NUM_CQ              16u
#define TSH_NUM_MR              256u
#define TSH_NUM_ROUTE           16u

/* Work queue entry, 64 bytes, little-endian */
enum tsh_wr_opcode { TSH_WR_WRITE = 0, TSH_WR_WRITE_IMM = 1 };

struct tsh_wqe {
  uint8_t opcode;
  uint8_t reserved0[3];
  uint32_t imm;
  uint64_t local_addr;
  uint64_t remote_addr;
  uint32_t rkey;
  uint32_t length;
  uint8_t reserved1[32];
};

/* Completion queue entry, 32 bytes, little-endian */
enum tsh_cqe_opcode {
  TSH_CQE_WRITE_SENT = 0,
  TSH_CQE_WRITE_IMM_SENT = 1,
  TSH_CQE_WRITE_IMM_RECV = 2,
  TSH_CQE_QP_ERROR = 3
};

enum tsh_status {
  TSH_ST_OK = 0,
  TSH_ST_LOCAL_READ_ERR = 1,
  TSH_ST_MALFORMED_WQE = 2,
  TSH_ST_REMOTE_ACCESS_ERR = 3,
  TSH_ST_REMOTE_OP_ERR = 4,
  TSH_ST_RETRY_EXCEEDED = 5,
  TSH_ST_FLUSHED = 6,
  TSH_ST_LOCAL_WRITE_ERR = 7,
  TSH_ST_FIRMWARE = 8
};

struct tsh_cqe {
  uint32_t imm;
  uint32_t byte_len;
  uint16_t sq_index;
  uint16_t qp;
  uint8_t opcode;
  uint8_t status;
  uint8_t reserved0[2];
  uint32_t psn;
  uint8_t reserved1[11];
  uint8_t phase;
};

_Static_assert(sizeof(struct tsh_wqe) == 64, "WQE is 64 bytes");
_Static_assert(sizeof(struct tsh_cqe) == 32, "CQE is 32 bytes");

#endif
