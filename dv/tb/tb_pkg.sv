// Types, constants and models of the top-level testbench
`timescale 1ps / 1ps
package tb_pkg;
  import "DPI-C" function int unsigned tsh_zlib_crc32_byte(
    input int unsigned crc,
    input byte unsigned data
  );
  import "DPI-C" function int unsigned tsh_zlib_crc32_beat(
    input int unsigned crc,
    input bit [511:0] data,
    input int len
  );

  // Bus shapes
  localparam int DATA_W = 512;
  localparam int KEEP_W = 64;
  localparam int BEAT_BYTES = 64;
  localparam int ADDR_W = 48;
  localparam int AXI_ID_W = 2;
  localparam int NUM_PRIO = 8;
  localparam int AXIL_ADDR_W = 20;

  localparam int TB_DIR_TX = 0;
  localparam int TB_DIR_RX = 1;
  localparam int CLOCK_PERIOD_PS = 2083;

  // One byte at 200 Gb/s, and the preamble, FCS and gap around every frame
  localparam int WIRE_PS_PER_BYTE = 40;
  localparam int WIRE_OVERHEAD_BYTES = 24;

  localparam bit [1:0] RESP_OKAY = 2'd0;
  localparam bit [1:0] RESP_SLVERR = 2'd2;

  // Port registers
  localparam bit [19:0] REG_ID = 20'h00000;
  localparam bit [19:0] REG_VERSION = 20'h00004;
  localparam bit [19:0] REG_CTRL = 20'h00008;
  localparam bit [19:0] REG_STATUS = 20'h0000C;
  localparam bit [19:0] REG_SRC_MAC_LO = 20'h00010;
  localparam bit [19:0] REG_SRC_MAC_HI = 20'h00014;
  localparam bit [19:0] REG_SRC_IPV4 = 20'h00018;
  localparam bit [19:0] REG_SRC_IPV6 = 20'h00020;
  localparam bit [19:0] REG_UDP_DPORT = 20'h00030;
  localparam bit [19:0] REG_VLAN = 20'h00034;
  localparam bit [19:0] REG_DSCP = 20'h00038;
  localparam bit [19:0] REG_ERR_STICKY = 20'h00080;
  localparam bit [19:0] REG_COUNTER = 20'h00100;
  localparam bit [31:0] ID_VALUE = 32'h5453_4831;
  localparam bit [31:0] CTRL_ENABLE = 32'h1;
  localparam bit [31:0] CTRL_QUIESCE = 32'h2;
  localparam bit [31:0] CTRL_PACE_200G = 32'h4;
  localparam bit [31:0] STATUS_IDLE = 32'h1;
  localparam bit [31:0] STATUS_CMD_BUSY = 32'h2;
  localparam bit [31:0] STATUS_CLEAR_DONE = 32'h4;

  // Context window
  localparam bit [19:0] REG_QP_CFG0 = 20'h01000;
  localparam bit [19:0] REG_QP_CFG1 = 20'h01004;
  localparam bit [19:0] REG_QP_CFG2 = 20'h01008;
  localparam bit [19:0] REG_QP_CFG3 = 20'h0100C;
  localparam bit [19:0] REG_QP_CFG4 = 20'h01010;
  localparam bit [19:0] REG_QP_SQ_PSN = 20'h01020;
  localparam bit [19:0] REG_QP_RQ_PSN = 20'h01024;
  localparam bit [19:0] REG_QP_RATE = 20'h01028;
  localparam bit [19:0] REG_QP_CMD = 20'h01040;
  localparam bit [19:0] REG_QP_CMD_STATUS = 20'h01044;

  // Tables and doorbells
  localparam bit [19:0] REG_ROUTE = 20'h02000;
  localparam bit [19:0] REG_CQ = 20'h04000;
  localparam bit [19:0] CQ_BASE_LO = 20'h00;
  localparam bit [19:0] CQ_BASE_HI = 20'h04;
  localparam bit [19:0] CQ_SIZE = 20'h08;
  localparam bit [19:0] CQ_CI = 20'h0C;
  localparam bit [19:0] CQ_PI = 20'h10;
  localparam bit [19:0] CQ_ARM = 20'h14;
  localparam bit [19:0] CQ_MSI_ADDR_LO = 20'h18;
  localparam bit [19:0] CQ_MSI_ADDR_HI = 20'h1C;
  localparam bit [31:0] CQ_SIZE_VALID = 32'h8000_0000;
  localparam bit [19:0] REG_MR = 20'h08000;
  localparam bit [19:0] MR_BASE_LO = 20'h0;
  localparam bit [19:0] MR_BASE_HI = 20'h4;
  localparam bit [19:0] MR_LENGTH = 20'h8;
  localparam bit [19:0] MR_KEY = 20'hC;
  localparam bit [19:0] REG_SQ_DOORBELL = 20'h40000;
  localparam bit [19:0] REG_RQ_DOORBELL = 20'h41000;

  localparam int NUM_CQ = 16;
  localparam int NUM_COUNTERS = 24;

  // Event counters
  localparam int CNT_RX_FRAMES = 0;
  localparam int CNT_RX_DROP_FULL = 1;
  localparam int CNT_RX_DROP_MAC_ERR = 2;
  localparam int CNT_RX_DROP_HEADER = 3;
  localparam int CNT_RX_DROP_CRC = 4;
  localparam int CNT_RX_DROP_QP_RANGE = 5;
  localparam int CNT_RX_DROP_QP_STATE = 6;
  localparam int CNT_RX_DUPLICATE = 7;
  localparam int CNT_RX_DROP_NO_BITMAP = 8;
  localparam int CNT_RX_ECN = 9;
  localparam int CNT_TX_FRAMES = 10;
  localparam int CNT_TX_RETX_PKTS = 11;
  localparam int CNT_TX_LOCAL_LOSS = 12;
  localparam int CNT_ACK_SENT = 13;
  localparam int CNT_NAK_SENT = 14;
  localparam int CNT_RTO_EXPIRY = 15;
  localparam int CNT_MIGRATION = 16;
  localparam int CNT_QP_ERROR = 17;
  localparam int CNT_DB_IGNORED = 18;
  localparam int CNT_DB_REFUSED = 19;
  localparam int CNT_CQE_WRITTEN = 20;
  localparam int CNT_MSI_SENT = 21;

  // QP states and qp_modify results
  localparam int QPS_RESET = 0;
  localparam int QPS_INIT = 1;
  localparam int QPS_RTR = 2;
  localparam int QPS_RTS = 3;
  localparam int QPS_ERROR = 4;
  localparam int MOD_OK = 0;
  localparam int MOD_BUSY = 1;
  localparam int MOD_BAD_STATE = 2;
  localparam int MOD_FLUSH_PENDING = 3;
  localparam int MOD_BAD_CONFIG = 5;
  localparam int MOD_CQ_FULL = 6;
  localparam int MTU_1024 = 0;
  localparam int MTU_2048 = 1;
  localparam int MTU_4096 = 2;

  // Memory structures
  localparam int WQE_BYTES = 64;
  localparam int CQE_BYTES = 32;
  localparam bit [7:0] WR_WRITE = 8'd0;
  localparam bit [7:0] WR_WRITE_IMM = 8'd1;
  localparam bit [7:0] CQE_WRITE_SENT = 8'd0;
  localparam bit [7:0] CQE_WRITE_IMM_SENT = 8'd1;
  localparam bit [7:0] CQE_WRITE_IMM_RECV = 8'd2;
  localparam bit [7:0] CQE_QP_ERROR = 8'd3;
  localparam bit [7:0] ST_OK = 8'd0;
  localparam bit [7:0] ST_LOCAL_READ_ERR = 8'd1;
  localparam bit [7:0] ST_MALFORMED_WQE = 8'd2;
  localparam bit [7:0] ST_REMOTE_ACCESS_ERR = 8'd3;
  localparam bit [7:0] ST_REMOTE_OP_ERR = 8'd4;
  localparam bit [7:0] ST_RETRY_EXCEEDED = 8'd5;
  localparam bit [7:0] ST_FLUSHED = 8'd6;
  localparam bit [7:0] ST_LOCAL_WRITE_ERR = 8'd7;
  localparam bit [7:0] ST_FIRMWARE = 8'd8;

  // Transport
  localparam int TRANSPORT_HEADER_BYTES = 32;
  localparam bit [7:0] OP_WRITE_FIRST = 8'h00;
  localparam bit [7:0] OP_WRITE_MIDDLE = 8'h01;
  localparam bit [7:0] OP_WRITE_LAST = 8'h02;
  localparam bit [7:0] OP_WRITE_ONLY = 8'h03;
  localparam bit [7:0] OP_WRITE_LAST_IMM = 8'h04;
  localparam bit [7:0] OP_WRITE_ONLY_IMM = 8'h05;
  localparam bit [7:0] OP_ACK = 8'h10;
  localparam bit [7:0] OP_NAK = 8'h11;
  localparam bit [7:0] OP_PROBE = 8'h12;

  `include "tb_rng.svh"
  `include "tb_frame.svh"
  `include "tb_mem_write.svh"
  `include "tb_mem_read.svh"
  `include "tb_wqe.svh"
  `include "tb_cqe.svh"
  `include "tb_qp_cfg.svh"
  `include "tb_frame_builder.svh"
  `include "tb_observer.svh"
  `include "tb_wire_meter.svh"
  `include "tb_hooks.svh"
  `include "tb_memory.svh"
  `include "tb_mac_ctrl.svh"
  `include "tb_pcap.svh"
  `include "tb_frame_filter.svh"
  `include "tb_fabric.svh"
  `include "tb_sys.svh"
  `include "tb_axil_monitor.svh"
  `include "tb_fw.svh"
  `include "tb_env.svh"
endpackage
