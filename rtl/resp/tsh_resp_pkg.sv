// Responder types shared by the job sequencer, the decision pipeline and the held-immediate pool
package tsh_resp_pkg;

  import tsh_pkg::*;

  localparam int GROUP_BITS = 16;
  localparam int GROUPS = BITMAP_W / GROUP_BITS;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int BIT_IDX_W = $clog2(BITMAP_W);

  // Held-immediate pool searches: groups of 16 tags, or of 2 in a small pool
  localparam int HELD_GROUP = (HELD_ENTRIES >= 32) ? 16 : 2;
  localparam int HELD_GROUPS = HELD_ENTRIES / HELD_GROUP;
  localparam int HELD_GROUP_W = $clog2(HELD_GROUP);
  localparam int HELD_GROUPS_W = $clog2(HELD_GROUPS);

  typedef logic [PSN_W-1:0] psn_t;
  typedef logic [BIT_IDX_W:0] advance_t;
  typedef logic [HELD_ENTRY_W-1:0] entry_t;

  // Word of a held immediate, kept in the pool RAM at its entry's index
  typedef struct packed {
    logic [31:0]      imm;
    logic [LEN_W-1:0] msg_length;
  } held_word_t;

  typedef enum logic [3:0] {
    ACT_STATE_DROP,
    ACT_PROBE,
    ACT_DUPLICATE,
    ACT_IN_ORDER,
    ACT_OUT_OF_ORDER,
    ACT_MR_FAIL,
    ACT_RNR,
    ACT_NO_BITMAP,
    ACT_NAK_SEQUENCE,
    ACT_SEQUENCE_DROP,
    ACT_NO_IMM
  } action_e;

endpackage
