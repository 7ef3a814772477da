// In-flight tracker table entry, operations and sequencer states
package tsh_inflight_pkg;

  import tsh_pkg::*;

  localparam int COUNT_W = IF_W + 1;
  localparam logic [3:0] FLAG_IMM = 4'b0001;
  localparam int PIECE_PKTS = 4;

  typedef logic [IF_W-1:0] entry_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic [PSN_W-1:0] psn;
    entry_idx_t next;
    logic [3:0] flags;
  } entry_t;

  typedef enum logic [2:0] {
    OP_APPEND,
    OP_FREE,
    OP_FLUSH,
    OP_RANGE
  } op_e;

  typedef enum logic [4:0] {
    S_SWEEP,
    S_IDLE,
    S_REQ,
    S_RSP,
    S_APP_LINK,
    S_APP_WRITE,
    S_FREE_HEAD,
    S_FREE_NEXT,
    S_FREE_CMP,
    S_FREE_POP,
    S_CTX_WR,
    S_RNG_CURSOR,
    S_RNG_READ,
    S_RNG_HAVE,
    S_RNG_END,
    S_RNG_CMP,
    S_RNG_CAP,
    S_RNG_EMIT,
    S_RNG_LOCK,
    S_RNG_LOCK_RSP,
    S_FLUSH_SQ
  } state_e;

  // A re-queued flush carries its status and whether its error CQE is still due
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic flush;
    logic flush_first;
    status_e status;
    logic has_idx;
    logic [SQ_IDX_W-1:0] fail_idx;
  } requeue_t;

endpackage
