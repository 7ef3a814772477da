// Types shared by the scheduler's modules
package tsh_sched_pkg;
  import tsh_pkg::*;

  // List membership codes of ctx.sched.list
  localparam logic [1:0] LIST_NONE = 2'd0;
  localparam logic [1:0] LIST_FETCH = 2'd1;
  localparam logic [1:0] LIST_READY = 2'd2;
  localparam logic [1:0] LIST_WHEEL = 2'd3;

  localparam logic [15:0] RATE_FULL = 16'hFFFF;
  localparam int LEN_PKTS_W = 22;
  localparam int WHEEL_SLOTS = 256;
  localparam int TICKS_PER_SLOT = 4;
  localparam int WHEEL_W = $clog2(WHEEL_SLOTS);
  localparam int BUDGET_W = DEFICIT_W + 2;
  localparam int NEW_SLOTS = WQE_SLOTS - WQE_SLOTS_RETX;
  localparam int AHEAD_MAX = 3;
  localparam int AHEAD_W = 2;
  localparam logic [TOKEN_W-1:0] WAKE_TARGET = 14'd673;
  localparam logic [TOKEN_W-1:0] TOKENS_PER_KB = 14'd168;
  localparam logic [WHEEL_W-1:0] WAKE_SLOTS_MAX = 8'd254;

  typedef logic [LEN_PKTS_W-1:0] pkts_t;
  typedef logic signed [BUDGET_W-1:0] budget_t;

  typedef enum logic [2:0] {
    OP_WAKE,
    OP_FETCHED,
    OP_FETCH,
    OP_PICK,
    OP_PIECE,
    OP_RETX,
    OP_FLUSH
  } op_e;

  // Retransmit piece waiting for its WQE, then for its jobs
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic probe;
    logic urgent;
    logic [PATH_W-1:0] path_idx;
    logic [SQ_IDX_W-1:0] sq_idx;
    logic [PSN_W-1:0] wr_psn;
    logic [PSN_W-1:0] psn;
    logic [PSN_W-1:0] psn_end;
  } retx_entry_t;

  typedef struct packed {
    retx_entry_t piece;
    logic [SLOT_W-1:0] slot;
  } retx_ready_t;

  typedef enum logic [2:0] {
    PUSH_NONE,
    PUSH_FETCH,
    PUSH_READY,
    PUSH_WHEEL,
    PUSH_PACED
  } push_e;

  // Read-ahead chain of one head slot
  typedef struct packed {
    logic done;
    logic releasing;
    logic turn_open;
    logic [AHEAD_W-1:0] landed;
    logic [AHEAD_W-1:0] issued;
    logic [SLOT_W-1:0] next;
  } chain_t;

  // Decision's orders to the read-ahead chain, all for the op's head slot
  typedef struct packed {
    logic init;
    logic issue;
    logic [AHEAD_W-1:0] issue_count;
    logic promote;
    logic link;
    logic land_head;
    logic land_drop;
    logic wait_done;
    logic release_set;
    logic release_clear;
    logic turn_valid;
    logic turn_open;
    logic free_extra;
    logic [SLOT_W-1:0] extra;
    logic free_chain;
  } chain_cmd_t;

  // Context fields captured for the op in hand
  typedef struct packed {
    logic rts;
    ctx_sched_t sched;
    logic [SQ_IDX_W-1:0] sq_pi;
    logic [PSN_W-1:0] acked;
    logic [15:0] rate;
    logic [PATH_W-1:0] path_idx;
    mtu_e mtu;
    logic ipv6;
    logic [2:0] prio;
    logic [15:0] dest_qp;
    logic [ROUTE_W-1:0] route;
    logic [15:0] sport;
    logic [35:0] sq_base;
    logic [3:0] sq_log_size;
    logic [PSN_W-1:0] win_used;
    logic [11:0] elapsed;
    logic credit_ok;
    logic idle;
    logic has_work;
    logic retx_behind;
    logic paced;
    logic [11:0] now;
    budget_t deficit;
    ctx_sched_ext_t ext;
  } sched_cap_t;

  // Job pipeline results that the decision reads
  typedef struct packed {
    wqe_t wqe;
    logic [PSN_W-1:0] start;
    logic [PSN_W-1:0] sent;
    logic window_ok;
    budget_t budget;
    logic deficit_short;
    logic tokens_short;
    logic [TOKEN_W-1:0] balance;
    logic fits;
    logic [7:0] npkts;
    logic [SQ_IDX_W-1:0] sq_ci_inc;
    logic more_work;
    logic [ADDR_W-1:0] addr;
    logic [AHEAD_W-1:0] burst_room;
    logic retx_done;
    logic [LEN_W-1:0] bytes_left;
    logic [ADDR_W-1:0] local_addr;
    logic [63:0] remote_addr;
    logic [TOKEN_W-1:0] need;
    budget_t deficit_kept;
    budget_t deficit_charged;
    logic turn_goes_on;
    logic park_after;
    logic [TOKEN_W-1:0] tokens_left;
    logic [TOKEN_W-1:0] tokens_charged;
    logic park_fold;
    logic [WHEEL_W-1:0] wake_slots;
  } sched_job_t;

  // Decision of one op. A pausable op writes back what it read while its
  // priority is paused (a resend writes nothing), and a write-back marked
  // slot_on_issue keeps slot_valid only if the read-ahead is issued.
  typedef struct packed {
    ctx_mask_t mask;
    ctx_sched_t sched;
    ctx_sched_ext_t ext;
    logic deficit_write;
    logic [DEFICIT_W-DEFICIT_HI_W-1:0] deficit_lo;
    push_e push;
    logic push_head;
    logic job;
    tx_job_t job_data;
    logic append;
    logic arm;
    logic fetch;
    fetch_req_t fetch_data;
    logic retx_pop;
    logic retx_aside;
    logic retx_advance;
    logic pending_push;
    logic paused;
    logic [SLOT_W-1:0] landed;
    chain_cmd_t chain;
    logic pausable;
    logic slot_on_issue;
  } decision_t;

endpackage
