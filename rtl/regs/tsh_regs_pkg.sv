// Register port internal types and address map
package tsh_regs_pkg;
  import tsh_pkg::*;

  localparam int REG_ADDR_W = 20;
  localparam int REG_DATA_W = 32;

  // One firmware access handed from the AXI4-Lite front end to a block
  typedef struct packed {
    logic write;
    logic [REG_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0] wdata;
  } reg_req_t;

  typedef struct packed {
    logic err;
    logic [REG_DATA_W-1:0] rdata;
  } reg_rsp_t;

  // Regions, selected by the upper address bits
  localparam logic [7:0] REGION_PORT = 8'h00;
  localparam logic [7:0] REGION_QP_WINDOW = 8'h01;
  localparam logic [10:0] REGION_ROUTE = 11'h010;
  localparam logic [10:0] REGION_CQ = 11'h020;
  localparam logic [7:0] REGION_MR = 8'h08;
  localparam logic [7:0] REGION_SEND_DB = 8'h40;
  localparam logic [7:0] REGION_RECV_DB = 8'h41;

  // Port registers (offsets within the port region)
  localparam logic [11:0] PORT_ID = 12'h000;
  localparam logic [11:0] PORT_VERSION = 12'h004;
  localparam logic [11:0] PORT_CTRL = 12'h008;
  localparam logic [11:0] PORT_STATUS = 12'h00C;
  localparam logic [11:0] PORT_SRC_MAC_LO = 12'h010;
  localparam logic [11:0] PORT_SRC_MAC_HI = 12'h014;
  localparam logic [11:0] PORT_SRC_IPV4 = 12'h018;
  localparam logic [11:0] PORT_SRC_IPV6_0 = 12'h020;
  localparam logic [11:0] PORT_SRC_IPV6_1 = 12'h024;
  localparam logic [11:0] PORT_SRC_IPV6_2 = 12'h028;
  localparam logic [11:0] PORT_SRC_IPV6_3 = 12'h02C;
  localparam logic [11:0] PORT_UDP_DPORT = 12'h030;
  localparam logic [11:0] PORT_VLAN = 12'h034;
  localparam logic [11:0] PORT_DSCP = 12'h038;
  localparam logic [11:0] PORT_DRR_QUANTUM = 12'h040;
  localparam logic [11:0] PORT_RTO_LEAD = 12'h044;
  localparam logic [11:0] PORT_RNR_DELAY = 12'h048;
  localparam logic [11:0] PORT_ACK_COUNT = 12'h04C;
  localparam logic [11:0] PORT_ACK_TIMER = 12'h050;
  localparam logic [11:0] PORT_AIMD_DEC_SHIFT = 12'h054;
  localparam logic [11:0] PORT_AIMD_INC_STEP = 12'h058;
  localparam logic [11:0] PORT_AIMD_DEC_INTERVAL = 12'h05C;
  localparam logic [11:0] PORT_AIMD_INC_INTERVAL = 12'h060;
  localparam logic [11:0] PORT_RATE_MIN = 12'h064;
  localparam logic [11:0] PORT_ERR_STICKY = 12'h080;
  localparam logic [11:0] PORT_COUNTER_BASE = 12'h100;

  localparam logic [31:0] ID_VALUE = 32'h5453_4831;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // Port configuration after reset
  localparam port_cfg_t PORT_CFG_RESET = '{
    enable: 1'b0,
    quiesce: 1'b0,
    pace_200g: 1'b1,
    src_mac: '0,
    src_ipv4: '0,
    src_ipv6: '0,
    udp_dport: 16'h4C54,
    vlan_id: '0,
    dscp: '0,
    drr_quantum: 17'h10000,
    rto_lead_ticks: 16'd24,
    rnr_delay_ticks: 16'd80,
    ack_count: 4'd8,
    ack_timer_ticks: 16'd16,
    aimd_dec_shift: 4'd1,
    aimd_inc_step: 16'h0400,
    aimd_dec_interval: 12'd80,
    aimd_inc_interval: 12'd80,
    rate_min: 16'h0400
  };

  localparam int STICKY_W = 2;
  localparam int STICKY_CQE = 0;
  localparam int STICKY_MSI = 1;

  // Context window (offsets within the window region)
  localparam int NUM_STAGE_CFG = 8;
  localparam logic [11:0] QPW_SQ_PSN = 12'h020;
  localparam logic [11:0] QPW_RQ_PSN = 12'h024;
  localparam logic [11:0] QPW_RATE = 12'h028;
  localparam logic [11:0] QPW_CMD = 12'h040;
  localparam logic [11:0] QPW_CMD_STATUS = 12'h044;
  localparam logic [11:0] QPW_CTX_READ_BASE = 12'h080;
  localparam int CTX_WORDS = CTX_BYTES / 4;

  // Writable bits of the staging registers CFG0..CFG7
  localparam logic [NUM_STAGE_CFG-1:0][31:0] STAGE_CFG_MASK = '{
    32'h000F_FFFF,
    32'h000F_FFFF,
    32'h000F_FFFF,
    32'h000F_FFFF,
    32'h0000_000F,
    32'hFFFF_FFFF,
    32'h0FFF_FFFF,
    32'h00FF_FFFF
  };

  // QP_CMD fields
  localparam int CMD_MODIFY_BIT = 31;
  localparam int CMD_STATE_LO = 16;
  localparam int CMD_QP_HI_LO = 10;

  // CQ table words (offset bits [4:2] within a 32-byte entry)
  localparam logic [2:0] CQW_BASE_LO = 3'd0;
  localparam logic [2:0] CQW_BASE_HI = 3'd1;
  localparam logic [2:0] CQW_LOG_SIZE = 3'd2;
  localparam logic [2:0] CQW_CI = 3'd3;
  localparam logic [2:0] CQW_PI = 3'd4;
  localparam logic [2:0] CQW_ARM = 3'd5;
  localparam logic [2:0] CQW_MSI_LO = 3'd6;
  localparam logic [2:0] CQW_MSI_HI = 3'd7;
  localparam int CQ_IDX_W = 16;
  localparam int CQ_CNT_W = CQ_IDX_W + 1;

  // MR table words (offset bits [3:2] within a 16-byte entry)
  localparam logic [1:0] MRW_BASE_LO = 2'd0;
  localparam logic [1:0] MRW_BASE_HI = 2'd1;
  localparam logic [1:0] MRW_LENGTH = 2'd2;
  localparam logic [1:0] MRW_KEY = 2'd3;
  localparam int MR_BITS = $bits(mr_t);

  // Route table words (offset bits [4:2] within a 32-byte entry)
  localparam int ROUTE_WORDS = 6;

  // CQE reservation operations, one at a time through the CQ block
  typedef enum logic [1:0] {
    RSV_TAKE = 2'd0,
    RSV_RELEASE = 2'd1,
    RSV_CONSUME = 2'd2
  } rsv_op_e;

  typedef struct packed {
    rsv_op_e op;
    logic [CQ_W-1:0] cq;
    logic [CQ_IDX_W-1:0] count;
  } rsv_req_t;

endpackage
