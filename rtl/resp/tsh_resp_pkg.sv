// Responder types shared by the job sequencer and the decision pipeline
package tsh_resp_pkg;

  import tsh_pkg::*;

  localparam int HELD = HELD_IMM_PER_BITMAP;
  localparam int HELD_IDX_W = $clog2(HELD);
  localparam int GROUP_BITS = 16;
  localparam int GROUPS = BITMAP_W / GROUP_BITS;
  localparam int GROUP_IDX_W = $clog2(GROUPS);
  localparam int BIT_IDX_W = $clog2(BITMAP_W);

  typedef logic [PSN_W-1:0] psn_t;
  typedef logic [BIT_IDX_W:0] advance_t;

  // Held immediates: per bitmap, four {valid, PSN low byte} tags and four
  // {imm, msg_length} words in one 256-bit RAM row.
  typedef struct packed {
    logic       valid;
    logic [7:0] psn_low;
  } held_tag_t;

  typedef held_tag_t [HELD-1:0] held_meta_t;

  typedef struct packed {
    logic [31:0]      imm;
    logic [LEN_W-1:0] msg_length;
  } held_word_t;

  typedef held_word_t [HELD-1:0] held_row_t;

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
    ACT_SEQUENCE_DROP
  } action_e;

endpackage
