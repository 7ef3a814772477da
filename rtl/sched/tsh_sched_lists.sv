// Lists of the scheduler in one link RAM: the fetch queue, the ready list, the
// paced queue, the wake queue and, through the pacing wheel, its buckets. A
// pick takes the paced queue's head ahead of the ready list's. Pops and splices
// come in issue beats and pushes in the push beats between them. A pop reads
// the successor and moves the head in the next beat, where a push onto the same
// list is applied to the popped list; a push links at the tail (or at the head
// of the ready list), and a due wheel bucket is spliced whole onto the wake
// queue in one link write.
module tsh_sched_lists
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic               i_clk,
  input  logic               i_rst_n,
  input  logic               i_tick,

  input  logic               i_pick,
  input  logic               i_fetch,
  input  logic               i_splice,
  input  logic               i_sweep,
  input  logic               i_push,
  input  push_t              i_push_data,

  output logic               o_ready_nonempty,
  output logic [QP_W-1:0]    o_ready_head,
  output logic               o_fetch_nonempty,
  output logic [QP_W-1:0]    o_fetch_head,
  output logic               o_wheel_due
);

  localparam int PACED_RUN = 8;
  localparam int PACED_RUN_W = $clog2(PACED_RUN + 1);

  typedef struct packed {
    logic [QP_W-1:0] head;
    logic [QP_W-1:0] tail;
    logic nonempty;
  } list_t;

  list_t fetch_list_r;
  list_t wake_list_r;
  list_t ready_list_r;
  list_t paced_list_r;
  logic [PACED_RUN_W-1:0] paced_run_r;
  logic pick_paced;
  logic [QP_W-1:0] pick_head;
  logic pop_apply_r;
  logic pop_ready_r;
  logic pop_paced_r;
  logic pop_wake_r;
  logic wake_turn_r;
  logic fetch_from_wake;
  logic [QP_W-1:0] fetch_head;

  // Link RAM
  logic link_en;
  logic link_we;
  logic [QP_W-1:0] link_addr;
  logic [QP_W-1:0] link_wdata;
  logic [QP_W-1:0] link_rdata;

  // Pacing wheel
  logic wheel_due_nonempty;
  logic [QP_W-1:0] wheel_due_head;
  logic [QP_W-1:0] wheel_due_tail;
  logic [WHEEL_W-1:0] wheel_now;
  logic wheel_park_nonempty;
  logic [QP_W-1:0] wheel_park_tail;
  logic [WHEEL_W-1:0] park_slot;

  // Lists after this beat's pop, onto which a push of the same beat goes
  list_t fetch_popped;
  list_t wake_popped;
  list_t ready_popped;
  list_t paced_popped;
  push_e push_list;
  logic [QP_W-1:0] push_qp;

  assign push_list = i_push_data.list;
  assign push_qp = i_push_data.qp;

  // When both queues wait, fetches alternate between them, so a QP back from
  // the wheel waits behind at most one fetch-queue QP for each wake-queue QP
  // ahead of it, and the fetch queue is never held up for longer than that.
  assign fetch_from_wake = wake_list_r.nonempty && (!fetch_list_r.nonempty || wake_turn_r);
  assign fetch_head = fetch_from_wake ? wake_list_r.head : fetch_list_r.head;

  // The paced queue goes first, but after PACED_RUN paced picks in a row the
  // ready list gets one. The paced rates alone would not keep the ready list
  // from starving once they add up to the line rate.
  assign pick_paced = paced_list_r.nonempty
                   && (!ready_list_r.nonempty || (paced_run_r != PACED_RUN_W'(PACED_RUN)));
  assign pick_head = pick_paced ? paced_list_r.head : ready_list_r.head;

  assign o_ready_nonempty = ready_list_r.nonempty || paced_list_r.nonempty;
  assign o_ready_head = pick_head;
  assign o_fetch_nonempty = fetch_list_r.nonempty || wake_list_r.nonempty;
  assign o_fetch_head = fetch_head;

  always_comb begin
    link_en = 1'b0;
    link_we = 1'b0;
    link_addr = '0;
    link_wdata = '0;
    if (i_pick) begin
      link_en = 1'b1;
      link_addr = pick_head;
    end else if (i_fetch) begin
      link_en = 1'b1;
      link_addr = fetch_head;
    end else if (i_splice) begin
      link_en = wheel_due_nonempty && wake_list_r.nonempty;
      link_we = 1'b1;
      link_addr = wake_list_r.tail;
      link_wdata = wheel_due_head;
    end else if (i_push) begin
      link_we = 1'b1;
      link_wdata = push_qp;
      case (push_list)
        PUSH_FETCH: begin
          link_en = fetch_popped.nonempty;
          link_addr = fetch_popped.tail;
        end
        PUSH_READY: begin
          link_en = ready_popped.nonempty;
          link_addr = i_push_data.head ? push_qp : ready_popped.tail;
          link_wdata = i_push_data.head ? ready_popped.head : push_qp;
        end
        PUSH_WHEEL: begin
          link_en = wheel_park_nonempty;
          link_addr = wheel_park_tail;
        end
        PUSH_PACED: begin
          link_en = paced_popped.nonempty;
          link_addr = paced_popped.tail;
        end
        default: begin
        end
      endcase
    end
  end

  tsh_ram_sp #(
    .WIDTH(QP_W),
    .DEPTH(NUM_QP)
  ) u_links (
    .i_clk(i_clk),
    .i_en(link_en && i_rst_n),
    .i_we(link_we),
    .i_addr(link_addr),
    .i_wdata(link_wdata),
    .o_rdata(link_rdata)
  );

  assign park_slot = wheel_now + i_push_data.wake_slots;

  tsh_sched_wheel #(
    .SLOTS(WHEEL_SLOTS),
    .TICKS_PER_SLOT(TICKS_PER_SLOT)
  ) u_wheel (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_tick(i_tick),
    .o_due(o_wheel_due),
    .o_due_nonempty(wheel_due_nonempty),
    .o_due_head(wheel_due_head),
    .o_due_tail(wheel_due_tail),
    .i_due_taken(i_splice),
    .i_sweep(i_sweep),
    .o_now(wheel_now),
    .i_park_slot(park_slot),
    .o_park_nonempty(wheel_park_nonempty),
    .o_park_tail(wheel_park_tail),
    .i_park_valid(i_push && push_list == PUSH_WHEEL),
    .i_park_qp(push_qp)
  );

  function automatic list_t list_pushed(list_t list, logic [QP_W-1:0] qp, logic at_head);
    list_t result;
    result = list;
    result.nonempty = 1'b1;
    if (at_head || !list.nonempty) begin
      result.head = qp;
    end
    if (!at_head || !list.nonempty) begin
      result.tail = qp;
    end
    return result;
  endfunction

  function automatic list_t list_popped(list_t list, logic [QP_W-1:0] next);
    list_t result;
    result = list;
    result.head = next;
    result.nonempty = (list.head != list.tail);
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_list_r <= '0;
      wake_list_r <= '0;
      ready_list_r <= '0;
      paced_list_r <= '0;
      pop_apply_r <= 1'b0;
      pop_ready_r <= 1'b0;
      pop_paced_r <= 1'b0;
      pop_wake_r <= 1'b0;
      wake_turn_r <= 1'b0;
      paced_run_r <= '0;
    end else begin
      pop_apply_r <= i_pick || i_fetch;
      pop_ready_r <= i_pick && !pick_paced;
      pop_paced_r <= i_pick && pick_paced;
      pop_wake_r <= i_fetch && fetch_from_wake;
      if (i_fetch && fetch_list_r.nonempty && wake_list_r.nonempty) begin
        wake_turn_r <= !fetch_from_wake;
      end
      if (i_pick && !pick_paced) begin
        paced_run_r <= '0;
      end else if (i_pick && ready_list_r.nonempty) begin
        paced_run_r <= paced_run_r + PACED_RUN_W'(1);
      end
      wake_list_r <= wake_popped;
      fetch_list_r <= fetch_popped;
      ready_list_r <= ready_popped;
      paced_list_r <= paced_popped;
      if (i_splice && wheel_due_nonempty) begin
        wake_list_r.tail <= wheel_due_tail;
        wake_list_r.nonempty <= 1'b1;
        if (!wake_list_r.nonempty) begin
          wake_list_r.head <= wheel_due_head;
        end
      end
      if (i_push) begin
        case (push_list)
          PUSH_FETCH: fetch_list_r <= list_pushed(fetch_popped, push_qp, 1'b0);
          PUSH_READY: ready_list_r <= list_pushed(ready_popped, push_qp, i_push_data.head);
          PUSH_PACED: paced_list_r <= list_pushed(paced_popped, push_qp, 1'b0);
          default: begin
          end
        endcase
      end
    end
  end

  // Pop of the last beat, applied before a push of this beat
  always_comb begin
    wake_popped = wake_list_r;
    fetch_popped = fetch_list_r;
    ready_popped = ready_list_r;
    paced_popped = paced_list_r;
    if (pop_apply_r) begin
      if (pop_wake_r) begin
        wake_popped = list_popped(wake_list_r, link_rdata);
      end else if (pop_ready_r) begin
        ready_popped = list_popped(ready_list_r, link_rdata);
      end else if (pop_paced_r) begin
        paced_popped = list_popped(paced_list_r, link_rdata);
      end else begin
        fetch_popped = list_popped(fetch_list_r, link_rdata);
      end
    end
  end

  a_push_in_push_beat : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_push && (i_pick || i_fetch || i_splice)));

  a_pop_beats_apart : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !((i_pick || i_fetch || i_splice) && pop_apply_r));

  a_pop_nonempty : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_pick |-> o_ready_nonempty) and (i_fetch |-> o_fetch_nonempty));

  a_paced_run : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    paced_run_r <= PACED_RUN_W'(PACED_RUN));

  a_paced_head_pushed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_push && push_list == PUSH_PACED) |-> !i_push_data.head);

endmodule
