// Event queue of the completion unit. Stamped events from placement wait here
// in arrival order, and the head is due once the count of placement B
// responses reaches its stamp. Only receive completions and QP errors carry an
// immediate, a length or a status, so those fields wait in a shorter payload
// queue beside the order queue. Failing B numbers wait beside both until the
// event they are charged to, the first stamped at or beyond them, is at the
// head.
module tsh_cmpl_events
  import tsh_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_running,

    input  logic           i_event_valid,
    output logic           o_event_ready,
    input  stamped_event_t i_event,
    input  logic           i_b_valid,
    input  logic     [1:0] i_b_resp,

    output logic           o_head_valid,
    output stamped_event_t o_head,
    output logic           o_head_due,
    input  logic           i_pop,

    output logic           o_head_at_fail,
    output logic           o_fail_already_popped,
    input  logic           i_take_fail
);

  localparam int EVENT_DEPTH = 64;
  localparam int PAYLOAD_DEPTH = 56;
  // Every failing B above the stamp of the last event that left is held here.
  // Placement stops issuing once its 8 events and our 64 are queued, and each
  // packet has at most two bursts and at least one event, so at most 146 can
  // be waiting.
  localparam int FAIL_PENDING_DEPTH = 148;

  typedef struct packed {
    logic [15:0]      stamp;
    event_kind_e      kind;
    logic [QP_W-1:0]  qp;
    logic [PSN_W-1:0] psn;
  } order_t;

  typedef struct packed {
    logic [31:0]      imm;
    logic [LEN_W-1:0] msg_length;
    status_e          status;
  } payload_t;

  function automatic logic carries_payload(input event_kind_e kind);
    return (kind == EV_RECV_CQE) || (kind == EV_QP_ERROR);
  endfunction

  // a is at or after b in 16-bit serial order
  function automatic logic serial16_ge(input logic [15:0] a, input logic [15:0] b);
    return ((a - b) & 16'h8000) == 16'h0000;
  endfunction

  logic           ev_push_ready;
  logic           payload_push_ready;
  logic           payload_valid;
  logic           push_payload;
  order_t         order_in;
  payload_t       payload_in;
  order_t         order_head;
  payload_t       payload_head;
  logic           head_payload;
  logic           ev_valid;
  stamped_event_t ev_head;
  logic           ev_pop;
  logic [15:0]    b_count_r;
  logic           head_due;
  logic           fail_push_ready;
  logic           fail_valid;
  logic [15:0]    fail_stamp;
  logic           fail_pop;
  logic           take_fail;
  logic           head_at_fail;
  logic           fail_already_popped;
  logic [15:0]    last_pop_stamp_r;
  logic           last_pop_valid_r;

  assign ev_pop                = i_pop;
  assign take_fail             = i_take_fail;
  assign o_head_valid          = ev_valid;
  assign o_head                = ev_head;
  assign o_head_due            = head_due;
  assign o_head_at_fail        = head_at_fail;
  assign o_fail_already_popped = fail_already_popped;

  // Order and payload queues
  assign order_in.stamp        = i_event.stamp;
  assign order_in.kind         = i_event.event_data.kind;
  assign order_in.qp           = i_event.event_data.qp;
  assign order_in.psn          = i_event.event_data.psn;
  assign payload_in.imm        = i_event.event_data.imm;
  assign payload_in.msg_length = i_event.event_data.msg_length;
  assign payload_in.status     = i_event.event_data.status;
  assign push_payload          = carries_payload(i_event.event_data.kind);

  tsh_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_events (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_event_valid && o_event_ready),
      .o_push_ready(ev_push_ready),
      .i_push_data(order_in),
      .o_pop_valid(ev_valid),
      .i_pop_ready(ev_pop),
      .o_pop_data(order_head),
      .o_count()
  );

  tsh_fifo #(
      .WIDTH($bits(payload_t)),
      .DEPTH(PAYLOAD_DEPTH)
  ) u_payloads (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_event_valid && o_event_ready && push_payload),
      .o_push_ready(payload_push_ready),
      .i_push_data(payload_in),
      .o_pop_valid(payload_valid),
      .i_pop_ready(ev_pop && head_payload),
      .o_pop_data(payload_head),
      .o_count()
  );

  // An event is taken only when both queues have room, whatever its kind
  assign o_event_ready = i_running && ev_push_ready && payload_push_ready;

  // Head, with the payload fields zero for the kinds that have none
  assign head_payload = carries_payload(order_head.kind);

  always_comb begin
    ev_head                       = '0;
    ev_head.stamp                 = order_head.stamp;
    ev_head.event_data.kind       = order_head.kind;
    ev_head.event_data.qp         = order_head.qp;
    ev_head.event_data.psn        = order_head.psn;
    ev_head.event_data.status     = ST_OK;
    if (head_payload) begin
      ev_head.event_data.imm        = payload_head.imm;
      ev_head.event_data.msg_length = payload_head.msg_length;
      ev_head.event_data.status     = payload_head.status;
    end
  end

  // B count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_count_r <= '0;
    end else if (i_b_valid) begin
      b_count_r <= b_count_r + 16'd1;
    end
  end

  assign head_due = serial16_ge(b_count_r, ev_head.stamp);

  // Failing B numbers, waiting for the event they belong to
  tsh_fifo #(
      .WIDTH(16),
      .DEPTH(FAIL_PENDING_DEPTH)
  ) u_fail_pending (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_valid(i_b_valid && (i_b_resp != AXI_OKAY)),
      .o_push_ready(fail_push_ready),
      .i_push_data(b_count_r + 16'd1),
      .o_pop_valid(fail_valid),
      .i_pop_ready(fail_pop),
      .o_pop_data(fail_stamp),
      .o_count()
  );

  assign head_at_fail = fail_valid && ev_valid && serial16_ge(ev_head.stamp, fail_stamp);

  // A failing B at or below the stamp of an event already popped belongs to a
  // write whose QP was failed when that event left, so it is only discarded.
  assign fail_already_popped = fail_valid && last_pop_valid_r && serial16_ge(
      last_pop_stamp_r, fail_stamp
  );
  assign fail_pop = take_fail || fail_already_popped;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_pop_valid_r <= 1'b0;
      last_pop_stamp_r <= '0;
    end else if (ev_pop) begin
      last_pop_valid_r <= 1'b1;
      last_pop_stamp_r <= ev_head.stamp;
    end
  end

  // Assertions
  a_fail_before_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_pop && !take_fail) |-> !(fail_valid && serial16_ge(
      ev_head.stamp, fail_stamp
  )));

  a_fail_pending_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_b_valid && (i_b_resp != AXI_OKAY)) |-> fail_push_ready);

  a_payload_with_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ev_valid && head_payload) |-> payload_valid);

  a_event_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_event_valid && !o_event_ready) |=> (i_event_valid && $stable(
      i_event
  )));

endmodule
