// Shared types, widths and encodings of tussah-RDMA
package tsh_pkg;

  // Sizes
  localparam int NUM_QP = 1024;
  localparam int QP_W = 10;
  localparam int PSN_W = 24;
  localparam int ADDR_W = 48;
  localparam int DATA_W = 512;
  localparam int KEEP_W = DATA_W / 8;
  localparam int NUM_PRIO = 8;
  localparam int NUM_PATH = 4;
  localparam int PATH_W = 2;
  localparam int NUM_ROUTE = 16;
  localparam int ROUTE_W = 4;
  localparam int NUM_CQ = 16;
  localparam int CQ_W = 4;
  localparam int NUM_MR = 256;
  localparam int MR_W = 8;
  localparam int WQE_SLOTS = 64;
  localparam int WQE_SLOTS_RETX = 8;
  localparam int SLOT_W = 6;
  localparam int WQE_READS = 8;
  localparam int WQE_BURST_MAX = 4;
  localparam int SCHED_LOCKS = 4;
  localparam int INFLIGHT_DEPTH = 2048;
  localparam int IF_W = 11;
  localparam int WINDOW = 256;
  localparam int BITMAP_W = 256;
  localparam int NUM_BITMAPS = 64;
  localparam int BITMAP_IDX_W = 6;
  localparam int HELD_ENTRIES = 256;
  localparam int HELD_ENTRY_W = $clog2(HELD_ENTRIES);
  localparam int PAYLOAD_READS = 16;
  localparam int PLACE_WRITES = 32;
  localparam int RXBUF_BYTES = 32768;
  localparam int RXBUF_BEAT_W = 9;
  localparam int STAGE_BYTES = 16384;
  localparam int COMMIT_CAP_BYTES = 57344;
  localparam int CTRL_FIFO_DEPTH = 8;
  localparam int ACK_QUEUE_DEPTH = 2;
  localparam int SQ_IDX_W = 16;
  localparam int RQ_CNT_W = 12;
  localparam int TIME_W = 32;
  localparam int CYCLES_PER_TICK = 60;
  localparam int MAX_MTU_BYTES = 4096;
  localparam int LEN_W = 32;
  localparam int AXI_ID_W = 2;
  localparam logic [AXI_ID_W-1:0] ARID_WQE = 2'd0;
  localparam logic [AXI_ID_W-1:0] ARID_PAYLOAD = 2'd1;
  localparam logic [AXI_ID_W-1:0] AWID_ALL = 2'd0;
  localparam int NUM_FLUSH_DST = 5;
  localparam int FLUSH_DST_CMPL = 0;
  localparam int FLUSH_DST_INFLIGHT = 1;
  localparam int FLUSH_DST_RESP = 2;
  localparam int FLUSH_DST_SCHED = 3;
  localparam int FLUSH_DST_TX = 4;

  // Context
  localparam int CTX_BYTES = 80;
  localparam int CTX_W = CTX_BYTES * 8;

  // Wire constants
  localparam logic [15:0] ETH_TPID_VLAN = 16'h8100;
  localparam logic [15:0] ETH_TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_TYPE_IPV6 = 16'h86DD;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam logic [7:0] IP_TTL = 8'd64;
  localparam logic [1:0] IP_ECN_ECT0 = 2'b10;
  localparam logic [1:0] IP_ECN_CE = 2'b11;
  localparam logic [3:0] TH_VERSION = 4'd1;
  localparam int ETH_HDR_BYTES = 18;
  localparam int IPV4_HDR_BYTES = 20;
  localparam int IPV6_HDR_BYTES = 40;
  localparam int UDP_HDR_BYTES = 8;
  localparam int TH_BYTES = 32;
  localparam int ACK_BITMAP_BYTES = 32;
  localparam int CRC_BYTES = 4;
  localparam int WQE_BYTES = 64;
  localparam int CQE_BYTES = 32;

  // CQE writer: bursts of up to 8 beats (16 entries), 80 outstanding
  localparam int CQE_BURST_BEATS = 8;
  localparam int CQE_BURST_ENTRIES = 2 * CQE_BURST_BEATS;
  localparam int CQE_BURSTS = 80;
  localparam int CQE_COUNT_W = $clog2(CQE_BURST_ENTRIES + 1);

  // Transport opcodes
  typedef enum logic [7:0] {
    OP_WRITE_FIRST = 8'h00,
    OP_WRITE_MIDDLE = 8'h01,
    OP_WRITE_LAST = 8'h02,
    OP_WRITE_ONLY = 8'h03,
    OP_WRITE_LAST_IMM = 8'h04,
    OP_WRITE_ONLY_IMM = 8'h05,
    OP_ACK = 8'h10,
    OP_NAK = 8'h11,
    OP_PROBE = 8'h12
  } opcode_e;

  // NAK syndromes
  typedef enum logic [7:0] {
    SYN_NONE = 8'h00,
    SYN_SEQUENCE = 8'h01,
    SYN_REMOTE_ACCESS = 8'h02,
    SYN_REMOTE_OP = 8'h03,
    SYN_RNR = 8'h04
  } syndrome_e;

  // QP states
  typedef enum logic [2:0] {
    QPS_RESET = 3'd0,
    QPS_INIT = 3'd1,
    QPS_RTR = 3'd2,
    QPS_RTS = 3'd3,
    QPS_ERROR = 3'd4
  } qp_state_e;

  typedef enum logic [1:0] {
    MTU_1024 = 2'd0,
    MTU_2048 = 2'd1,
    MTU_4096 = 2'd2
  } mtu_e;

  // Work request opcodes (WQE byte 0)
  typedef enum logic [7:0] {
    WR_WRITE = 8'h00,
    WR_WRITE_IMM = 8'h01
  } wr_opcode_e;

  // Completion opcodes (CQE byte 12)
  typedef enum logic [7:0] {
    CQE_WRITE_SENT = 8'h00,
    CQE_WRITE_IMM_SENT = 8'h01,
    CQE_WRITE_IMM_RECV = 8'h02,
    CQE_QP_ERROR = 8'h03
  } cqe_opcode_e;

  // Completion status (CQE byte 13)
  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_LOCAL_READ_ERR = 8'h01,
    ST_MALFORMED_WQE = 8'h02,
    ST_REMOTE_ACCESS_ERR = 8'h03,
    ST_REMOTE_OP_ERR = 8'h04,
    ST_RETRY_EXCEEDED = 8'h05,
    ST_FLUSHED = 8'h06,
    ST_LOCAL_WRITE_ERR = 8'h07,
    ST_FIRMWARE = 8'h08
  } status_e;

  // qp_modify result codes (QP_STATUS register)
  typedef enum logic [3:0] {
    MOD_OK = 4'd0,
    MOD_BUSY = 4'd1,
    MOD_BAD_STATE = 4'd2,
    MOD_FLUSH_PENDING = 4'd3,
    MOD_BAD_QP = 4'd4,
    MOD_BAD_CONFIG = 4'd5,
    MOD_CQ_FULL = 4'd6
  } modify_status_e;

  // Context layout, one group per writing unit, most significant first
  typedef struct packed {
    logic [3:0] route;
    logic [15:0] sport;
  } path_cfg_t;

  // Written by the register port (qp_modify) while the QP is in RESET
  typedef struct packed {
    mtu_e mtu;
    logic gbn;
    logic ipv6;
    logic [2:0] prio;
    logic [2:0] retry_limit;
    logic [1:0] path_count_m1;
    logic [3:0] sq_log_size;
    logic [CQ_W-1:0] send_cq;
    logic [CQ_W-1:0] recv_cq;
    logic [15:0] dest_qp;
    logic [11:0] rto_us;
    logic [35:0] sq_base;
    path_cfg_t [NUM_PATH-1:0] paths;
  } ctx_cfg_t;

  // Register port: doorbells; path manager moves state RTS to ERROR
  typedef struct packed {
    logic [SQ_IDX_W-1:0] sq_pi;
    logic [RQ_CNT_W-1:0] rq_posted;
    logic err_cqe_reserved;
    qp_state_e state;
  } ctx_db_t;

  // Scheduler. The deficit counts payload bytes plus DEFICIT_BIAS, and tokens
  // count 128/21 bytes each.
  localparam int TOKEN_W = 14;
  localparam int DEFICIT_W = 18;
  localparam int DEFICIT_HI_W = 2;
  localparam int DEFICIT_BIAS = 65536;

  typedef struct packed {
    logic [PSN_W-1:0] next_psn;
    logic [SQ_IDX_W-1:0] sq_ci;
    logic [PSN_W-1:0] wr_psn;
    logic wr_active;
    logic slot_valid;
    logic [SLOT_W-1:0] slot;
    logic [RQ_CNT_W-1:0] imm_started;
    logic [1:0] list;
    logic [TOKEN_W-1:0] tokens;
    logic [11:0] token_time;
    logic [7:0] last_job_npkts;
  } ctx_sched_t;

  // Scheduler bits in the last context byte, written with the scheduler group.
  // The deficit's low bits sit in the scheduler's own RAM. credit_wait marks a
  // pick that found a write-with-immediate without credit.
  typedef struct packed {
    logic [3:0] rsvd;
    logic credit_wait;
    logic deficit_valid;
    logic [DEFICIT_HI_W-1:0] deficit_hi;
  } ctx_sched_ext_t;

  // In-flight tracker
  typedef struct packed {
    logic [IF_W-1:0] head;
    logic [IF_W-1:0] tail;
    logic nonempty;
    logic [IF_W-1:0] cursor;
    logic cursor_valid;
    logic [SQ_IDX_W-1:0] cursor_idx;
    logic [SQ_IDX_W-1:0] sq_done;
    logic [4:0] rsvd;
  } ctx_inflight_t;

  // Retransmit manager. hole_length is the distance from the partner's ePSN
  // to the lowest PSN that the last ACK's bitmap showed received. All ones
  // means the bitmap showed none, or none closer than 15, and an expiry then
  // runs to the newest old PSN. probe_pending marks a probe not yet answered
  // by an accepted ACK. job_old marks the scheduler's last job as old whatever
  // its 12-bit stamp shows, which wraps every 512 us. catch_up
  // marks a migration whose window is resent at the first ACK on the new path.
  // The 14-bit deadline in microseconds still spans twice the largest RTO.
  localparam int HOLE_W = 4;
  localparam int DEADLINE_W = 14;

  typedef struct packed {
    logic [PSN_W-1:0] acked_psn;
    logic [RQ_CNT_W-1:0] credit_limit;
    logic [2:0] retry_count;
    logic [8:0] mark_offset;
    logic [8:0] peer_epsn_offset;
    logic [DEADLINE_W-1:0] rto_deadline;
    logic on_wheel;
    logic rnr_wait;
    logic probe_pending;
    logic job_old;
    logic catch_up;
    logic [HOLE_W-1:0] hole_length;
  } ctx_retx_t;

  // Retransmit manager operations, one locked context access each. DO_ROLL
  // moves the mark back for a paused resend that the scheduler dropped.
  typedef enum logic [1:0] {
    DO_CTRL,
    DO_ARM,
    DO_VISIT,
    DO_ROLL
  } retx_op_e;

  // Where the retransmit manager links a QP: a wheel bucket, the paused list
  // of its priority, or the list of visits waiting for range queue room
  typedef enum logic [1:0] {
    LINK_BUCKET,
    LINK_PAUSED,
    LINK_WAIT
  } retx_link_e;

  // Path manager and rate control. ceiling_saved marks that the path
  // manager holds the QP's QP_RATE in its ceiling array.
  typedef struct packed {
    logic [PATH_W-1:0] path_idx;
    logic [2:0] paths_tried;
    logic [15:0] rate;
    logic [11:0] last_decrease;
    logic [11:0] last_increase;
    logic ceiling_saved;
    logic [1:0] rsvd;
  } ctx_path_t;

  // Responder
  typedef struct packed {
    logic [PSN_W-1:0] epsn;
    logic bitmap_valid;
    logic [BITMAP_IDX_W-1:0] bitmap_idx;
    logic [RQ_CNT_W-1:0] rq_consumed;
    logic [PATH_W-1:0] ack_path;
    logic nak_gap;
    logic [1:0] rsvd;
  } ctx_resp_t;

  // Completion and ordering. flush_queued marks a QP whose flush waits in the
  // completion unit's done queue for the write responses of its CQEs.
  typedef struct packed {
    logic [PSN_W-1:0] ack_psn;
    logic flush_done;
    logic err_cqe_used;
    logic place_failed;
    logic resp_flushed;
    logic flush_queued;
    logic [2:0] rsvd;
  } ctx_cmpl_t;

  // Acknowledgment. A frame that found no room in its priority's queue is owed,
  // and the more serious kind wins when two fall due, so the values are ranked.
  typedef enum logic [2:0] {
    OWED_NONE = 3'd0,
    OWED_ACK = 3'd1,
    OWED_NAK_SEQUENCE = 3'd2,
    OWED_NAK_RNR = 3'd3,
    OWED_NAK_ACCESS = 3'd4,
    OWED_NAK_REMOTE_OP = 3'd5
  } owed_e;

  typedef struct packed {
    logic [PSN_W-1:0] ack_psn_sent;
    logic [2:0] pkt_count;
    logic ecn_pending;
    logic timer_queued;
    owed_e owed;
  } ctx_ack_t;

  typedef struct packed {
    ctx_sched_ext_t sched_ext;
    ctx_cfg_t cfg;
    ctx_db_t db;
    ctx_sched_t sched;
    ctx_inflight_t inflight;
    ctx_retx_t retx;
    ctx_path_t path;
    ctx_resp_t resp;
    ctx_cmpl_t cmpl;
    ctx_ack_t ack;
  } ctx_t;

  // Byte offsets of each group, counted from the least significant byte
  localparam int CTX_ACK_LO = 0;
  localparam int CTX_CMPL_LO = CTX_ACK_LO + $bits(ctx_ack_t) / 8;
  localparam int CTX_RESP_LO = CTX_CMPL_LO + $bits(ctx_cmpl_t) / 8;
  localparam int CTX_PATH_LO = CTX_RESP_LO + $bits(ctx_resp_t) / 8;
  localparam int CTX_RETX_LO = CTX_PATH_LO + $bits(ctx_path_t) / 8;
  localparam int CTX_INFLIGHT_LO = CTX_RETX_LO + $bits(ctx_retx_t) / 8;
  localparam int CTX_SCHED_LO = CTX_INFLIGHT_LO + $bits(ctx_inflight_t) / 8;
  localparam int CTX_DB_LO = CTX_SCHED_LO + $bits(ctx_sched_t) / 8;
  localparam int CTX_CFG_LO = CTX_DB_LO + $bits(ctx_db_t) / 8;
  localparam int CTX_SCHED_EXT_LO = CTX_CFG_LO + $bits(ctx_cfg_t) / 8;

  typedef logic [CTX_BYTES-1:0] ctx_mask_t;

  function automatic ctx_mask_t ctx_group_mask(input int lo, input int bytes);
    ctx_mask_t mask;
    mask = '0;
    for (int i = 0; i < CTX_BYTES; i++) begin
      if (i >= lo && i < lo + bytes) mask[i] = 1'b1;
    end
    return mask;
  endfunction

  localparam ctx_mask_t CTX_MASK_ACK = ctx_group_mask(CTX_ACK_LO, $bits(ctx_ack_t) / 8);
  localparam ctx_mask_t CTX_MASK_CMPL = ctx_group_mask(CTX_CMPL_LO, $bits(ctx_cmpl_t) / 8);
  localparam ctx_mask_t CTX_MASK_RESP = ctx_group_mask(CTX_RESP_LO, $bits(ctx_resp_t) / 8);
  localparam ctx_mask_t CTX_MASK_PATH = ctx_group_mask(CTX_PATH_LO, $bits(ctx_path_t) / 8);
  localparam ctx_mask_t CTX_MASK_RETX = ctx_group_mask(CTX_RETX_LO, $bits(ctx_retx_t) / 8);
  localparam ctx_mask_t CTX_MASK_INFLIGHT = ctx_group_mask(CTX_INFLIGHT_LO, $bits(ctx_inflight_t) / 8);
  localparam ctx_mask_t CTX_MASK_SCHED = ctx_group_mask(CTX_SCHED_LO, $bits(ctx_sched_t) / 8)
                                      | ctx_group_mask(CTX_SCHED_EXT_LO, 1);
  localparam ctx_mask_t CTX_MASK_DB = ctx_group_mask(CTX_DB_LO, $bits(ctx_db_t) / 8);
  localparam ctx_mask_t CTX_MASK_CFG = ctx_group_mask(CTX_CFG_LO, $bits(ctx_cfg_t) / 8);
  localparam ctx_mask_t CTX_MASK_ALL = '1;

  // Context cache client ports
  typedef enum int {
    CTX_PORT_REGS = 0,
    CTX_PORT_SCHED = 1,
    CTX_PORT_INFLIGHT = 2,
    CTX_PORT_RETX = 3,
    CTX_PORT_PATH = 4,
    CTX_PORT_RESP = 5,
    CTX_PORT_CMPL = 6,
    CTX_PORT_ACK = 7
  } ctx_port_e;
  localparam int NUM_CTX_PORTS = 8;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic lock;
  } ctx_req_t;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    ctx_mask_t mask;
    ctx_t data;
  } ctx_wr_t;

  // Port configuration from the register port
  typedef struct packed {
    logic enable;
    logic quiesce;
    logic pace_200g;
    logic [47:0] src_mac;
    logic [31:0] src_ipv4;
    logic [127:0] src_ipv6;
    logic [15:0] udp_dport;
    logic [11:0] vlan_id;
    logic [5:0] dscp;
    logic [16:0] drr_quantum;
    logic [15:0] rto_lead_ticks;
    logic [15:0] rnr_delay_ticks;
    logic [3:0] ack_count;
    logic [15:0] ack_timer_ticks;
    logic [3:0] aimd_dec_shift;
    logic [15:0] aimd_inc_step;
    logic [11:0] aimd_dec_interval;
    logic [11:0] aimd_inc_interval;
    logic [15:0] rate_min;
  } port_cfg_t;

  typedef struct packed {
    logic [47:0] mac;
    logic [127:0] ip;
  } route_t;

  typedef struct packed {
    logic [47:0] base;
    logic [31:0] length;
    logic [23:0] key_tag;
    logic write_enable;
    logic valid;
    logic [21:0] rsvd;
  } mr_t;

  typedef struct packed {
    logic [41:0] base;
    logic [3:0] log_size;
    logic valid;
  } cq_cfg_t;

  // Work request, as parsed from the 64-byte WQE
  typedef struct packed {
    wr_opcode_e opcode;
    logic [31:0] imm;
    logic [ADDR_W-1:0] local_addr;
    logic [63:0] remote_addr;
    logic [31:0] rkey;
    logic [LEN_W-1:0] length;
  } wqe_t;

  // Memory port channels (INCR bursts of 64-byte beats)
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [7:0] len;
  } mem_a_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic last;
  } mem_w_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } mem_r_t;

  localparam logic [1:0] AXI_OKAY = 2'b00;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  // Scheduler to WQE fetch
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [ADDR_W-1:0] addr;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic urgent;
    logic ahead;
    logic [1:0] count_m1;
  } fetch_req_t;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [SLOT_W-1:0] slot;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic retx;
    logic urgent;
    logic ahead;
    status_e status;
    logic last;
  } fetch_done_t;

  // Scheduler to transmit builder
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic retx;
    logic probe;
    logic [PSN_W-1:0] psn;
    logic [7:0] npkts;
    logic wr_first;
    wr_opcode_e wr_opcode;
    logic [ADDR_W-1:0] local_addr;
    logic [63:0] remote_addr;
    logic [31:0] rkey;
    logic [31:0] imm;
    logic [LEN_W-1:0] msg_length;
    logic [LEN_W-1:0] bytes_left;
    logic [SQ_IDX_W-1:0] sq_idx;
    mtu_e mtu;
    logic ipv6;
    logic [2:0] prio;
    logic [PATH_W-1:0] path_idx;
    logic [ROUTE_W-1:0] route;
    logic [15:0] sport;
    logic [15:0] dest_qp;
  } tx_job_t;

  // Acknowledgment unit to transmit builder
  typedef struct packed {
    logic [QP_W-1:0] qp;
    opcode_e opcode;
    syndrome_e syndrome;
    logic [PSN_W-1:0] ack_psn;
    logic [PSN_W-1:0] epsn;
    logic [15:0] credit_limit;
    logic ecn_echo;
    logic [BITMAP_W-1:0] bitmap;
    logic ipv6;
    logic [2:0] prio;
    logic [PATH_W-1:0] path_idx;
    logic [ROUTE_W-1:0] route;
    logic [15:0] sport;
    logic [15:0] dest_qp;
  } ack_frame_t;

  // Receive parser to retransmit manager (ACK, NAK)
  typedef struct packed {
    logic [QP_W-1:0] qp;
    opcode_e opcode;
    syndrome_e syndrome;
    logic [PATH_W-1:0] path_idx;
    logic ecn_echo;
    logic [PSN_W-1:0] ack_psn;
    logic [PSN_W-1:0] epsn;
    logic [15:0] credit_limit;
    logic [BITMAP_W-1:0] bitmap;
  } rx_ctrl_t;

  // Receive parser to responder (data packets and probes)
  typedef struct packed {
    logic [QP_W-1:0] qp;
    opcode_e opcode;
    logic [PATH_W-1:0] path_idx;
    logic ecn;
    logic [PSN_W-1:0] psn;
    logic [63:0] remote_addr;
    logic [31:0] rkey;
    logic [LEN_W-1:0] msg_length;
    logic [31:0] imm;
    logic [12:0] length;
    logic [RXBUF_BEAT_W-1:0] buf_beat;
  } rx_desc_t;

  // Responder to placement: a packet's write, then the events it causes
  typedef enum logic [1:0] {
    EV_PROGRESS = 2'd0,
    EV_RECV_CQE = 2'd1,
    EV_QP_ERROR = 2'd2,
    EV_PLACED = 2'd3
  } event_kind_e;

  typedef struct packed {
    event_kind_e kind;
    logic [QP_W-1:0] qp;
    logic [PSN_W-1:0] psn;
    logic [31:0] imm;
    logic [LEN_W-1:0] msg_length;
    status_e status;
  } resp_event_t;

  typedef struct packed {
    logic is_event;
    logic drop;
    logic [ADDR_W-1:0] addr;
    logic [12:0] length;
    logic [RXBUF_BEAT_W-1:0] buf_beat;
    resp_event_t event_data;
  } place_item_t;

  typedef struct packed {
    logic [15:0] stamp;
    resp_event_t event_data;
  } stamped_event_t;

  // Responder to acknowledgment
  typedef enum logic [3:0] {
    RPT_ACCEPT = 4'd0,
    RPT_DUPLICATE = 4'd1,
    RPT_NEW_GAP = 4'd2,
    RPT_NAK_SEQUENCE = 4'd3,
    RPT_NAK_ACCESS = 4'd4,
    RPT_NAK_RNR = 4'd5,
    RPT_PROBE = 4'd6,
    RPT_DROP = 4'd7,
    RPT_NAK_REMOTE_OP = 4'd8
  } report_kind_e;

  typedef struct packed {
    logic [QP_W-1:0] qp;
    report_kind_e kind;
    logic [PSN_W-1:0] psn;
    logic [PSN_W-1:0] epsn;
    logic [PATH_W-1:0] path_idx;
    logic ecn;
  } ack_report_t;

  // Completion unit to acknowledgment: ackPSN advanced
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [PSN_W-1:0] ack_psn;
  } ackpsn_update_t;

  // Scheduler to in-flight tracker: a WR started. The scheduler's append
  // queue holds up to APPEND_DEPTH of them.
  localparam int APPEND_DEPTH = 2;
  localparam int APPEND_COUNT_W = $clog2(APPEND_DEPTH + 1);

  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [PSN_W-1:0] psn;
    logic imm;
  } append_req_t;

  // Retransmit manager to transmit builder: the acknowledged PSN of an ACK it applied
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [PSN_W-1:0] acked_psn;
  } free_req_t;

  // A range with path_known clear takes the path of the context when it is
  // split (migration resends and local losses). urgent marks the first
  // quantum of a migration resend.
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic probe;
    logic go_back;
    logic urgent;
    logic path_known;
    logic [PATH_W-1:0] path_idx;
    logic [PSN_W-1:0] psn_lo;
    logic [PSN_W-1:0] psn_hi;
  } loss_range_t;

  // In-flight tracker to scheduler: one piece of a loss range within one WR.
  // path_idx is the path the loss was seen on, so a piece from before a
  // migration can be told apart.
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic probe;
    logic urgent;
    logic [PATH_W-1:0] path_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic [PSN_W-1:0] wr_psn;
    logic [PSN_W-1:0] psn;
    logic [15:0] npkts;
  } retx_piece_t;

  // In-flight tracker to completion: a send WR completed
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic imm;
    status_e status;
  } send_cmpl_t;

  // Transmit builder to retransmit manager: packets that never reached the wire
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [PSN_W-1:0] psn;
    logic [7:0] npkts;
  } local_loss_t;

  // Any unit to the path manager: move the QP to ERROR. The WQE fetch and
  // the transmit builder name the failing WR by its send ring index. A read
  // error of a resend also carries its PSN, and fails the QP only when the
  // QP's acknowledged PSN does not cover it.
  typedef struct packed {
    logic [QP_W-1:0] qp;
    status_e status;
    logic has_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic resend;
    logic [PSN_W-1:0] psn;
  } err_req_t;

  typedef enum int {
    ERR_SRC_REGS = 0,
    ERR_SRC_WQE = 1,
    ERR_SRC_TX = 2,
    ERR_SRC_RESP = 3,
    ERR_SRC_CMPL = 4,
    ERR_SRC_RETX = 5
  } err_src_e;
  localparam int NUM_ERR_SRC = 6;

  // Retransmit manager to path manager
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic ecn_echo;
    logic progress;
    logic retry_exceeded;
  } path_event_t;

  // CQE burst written and its B response returned
  typedef struct packed {
    logic [CQ_W-1:0] cq;
    logic [CQE_COUNT_W-1:0] count;
    logic error;
  } cqe_done_t;

  // Event counters
  typedef enum int {
    CNT_RX_FRAMES = 0,
    CNT_RX_DROP_FULL = 1,
    CNT_RX_DROP_MAC_ERR = 2,
    CNT_RX_DROP_HEADER = 3,
    CNT_RX_DROP_CRC = 4,
    CNT_RX_DROP_QP_RANGE = 5,
    CNT_RX_DROP_QP_STATE = 6,
    CNT_RX_DUPLICATE = 7,
    CNT_RX_DROP_NO_BITMAP = 8,
    CNT_RX_ECN = 9,
    CNT_TX_FRAMES = 10,
    CNT_TX_RETX_PKTS = 11,
    CNT_TX_LOCAL_LOSS = 12,
    CNT_ACK_SENT = 13,
    CNT_NAK_SENT = 14,
    CNT_RTO_EXPIRY = 15,
    CNT_MIGRATION = 16,
    CNT_QP_ERROR = 17,
    CNT_DB_IGNORED = 18,
    CNT_DB_REFUSED = 19,
    CNT_CQE_WRITTEN = 20,
    CNT_MSI_SENT = 21,
    CNT_RX_CTRL_DROP = 22,
    CNT_RNR_NAK_SENT = 23,
    CNT_TX_RETX_COVERED = 24,
    CNT_RETX_READ_ERR_COVERED = 25,
    CNT_RX_DROP_NO_IMM = 26
  } counter_e;
  localparam int NUM_CNT = 27;
  typedef logic [NUM_CNT-1:0] cnt_vec_t;

  // PSN serial arithmetic
  function automatic logic [PSN_W-1:0] psn_add(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b);
    return a + b;
  endfunction

  function automatic logic [PSN_W-1:0] psn_diff(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b);
    return a - b;
  endfunction

  // a is before b in 24-bit serial order
  function automatic logic psn_lt(input logic [PSN_W-1:0] a, input logic [PSN_W-1:0] b);
    logic [PSN_W-1:0] d;
    d = b - a;
    return (d != '0) && !d[PSN_W-1];
  endfunction

  function automatic logic [31:0] mtu_bytes(input mtu_e mtu);
    return 32'd1024 << mtu;
  endfunction

endpackage
