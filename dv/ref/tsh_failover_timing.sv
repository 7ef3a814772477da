// Failover time of one QP, replayed from the frames at its sender's MAC.
// The specification's bound runs from the later of the last ACK that advanced the QP and
// the first send after it that found nothing outstanding. The replay follows the ACKs
// received and the data sent up to the QP's first resend after the path died, and then
// finds the QP's first data frame on the new path.

class tsh_failover_timing;
  int engine;
  int qp;
  real rto_us;
  realtime dead_time;

  realtime bound_start = -1;
  bit started_by_send;
  realtime resumed = -1;
  bit [23:0] resumed_psn;
  bit finished_early;

  function new(int engine_index, int qp_index, real rto, realtime dead);
    engine = engine_index;
    qp = qp_index;
    rto_us = rto;
    dead_time = dead;
  endfunction

  static function bit psn_ahead(bit [23:0] psn, bit [23:0] base);
    bit [23:0] distance = psn - base;
    return distance != 0 && distance < 24'h80_0000;
  endfunction

  // Both frame logs are in time order; receive frames count from their last beat
  function void measure(bit [23:0] first_psn, int new_path);
    int tx_index = 0;
    int rx_index = 0;
    bit [23:0] acked = first_psn;
    bit [23:0] next = first_psn;
    bit sent_since_ack = 0;
    bit open = 1;
    int tx_count = tb_env::frames[engine][TB_DIR_TX].size();
    int rx_count = tb_env::frames[engine][TB_DIR_RX].size();

    while (tx_index < tx_count || rx_index < rx_count) begin
      tb_frame sent = tx_index < tx_count ? tb_env::frames[engine][TB_DIR_TX][tx_index] : null;
      tb_frame received = rx_index < rx_count ? tb_env::frames[engine][TB_DIR_RX][rx_index] : null;

      if (received != null && (sent == null || received.t_end <= sent.t_start)) begin
        rx_index++;
        if (received.has_transport() && received.is_ack_or_nak() && received.dest_qp() == qp &&
            !received.corrupted && !received.tuser && psn_ahead(received.ack_psn(), acked)) begin
          acked = received.ack_psn();
          sent_since_ack = 0;
          if (open) begin
            bound_start = received.t_end;
            started_by_send = 0;
          end
        end
        continue;
      end

      tx_index++;
      if (!sent.has_transport() || !sent.is_data() || sent.dest_qp() != qp) begin
        continue;
      end
      if (sent.path() == new_path && sent.t_start >= dead_time) begin
        resumed = sent.t_start;
        resumed_psn = sent.psn();
        return;
      end
      if (sent.psn() == next || psn_ahead(sent.psn(), next)) begin
        if (open && !sent_since_ack && acked == next) begin
          bound_start = sent.t_start;
          started_by_send = 1;
        end
        sent_since_ack = 1;
        next = sent.psn() + 24'd1;
      end else if (sent.t_start >= dead_time) begin
        open = 0;
      end
    end
    finished_early = acked == next;
  endfunction

  function real from_start_us();
    return (resumed - bound_start) / 1.0e6;
  endfunction

  function real from_death_us();
    return (resumed - dead_time) / 1.0e6;
  endfunction

  function real bound_us();
    return 4.0 * rto_us + 1.0;
  endfunction

  // One line per QP, then the worst of each figure; returns the number over the bound
  static function int report(string test, tsh_failover_timing timings[$], output real worst_start_us,
                             output real worst_death_us);
    int over = 0;
    worst_start_us = 0.0;
    worst_death_us = 0.0;
    foreach (timings[i]) begin
      tsh_failover_timing t = timings[i];
      if (t.resumed < 0) begin
        $display("%s: QP %0d sent nothing on the new path%s", test, t.qp,
                 t.finished_early ? " (all its data was acknowledged before the path died)" : "");
        continue;
      end
      $display("%s: QP %0d resumed at %0.3f us with PSN %0d, %0.3f us after the bound's start (%s), %0.3f us after the path died",
               test, t.qp, t.resumed / 1.0e6, t.resumed_psn, t.from_start_us(),
               t.started_by_send ? "a send" : "an ACK", t.from_death_us());
      if (t.from_start_us() > worst_start_us) begin
        worst_start_us = t.from_start_us();
      end
      if (t.from_death_us() > worst_death_us) begin
        worst_death_us = t.from_death_us();
      end
      if (t.from_start_us() > t.bound_us()) begin
        over++;
      end
    end
    return over;
  endfunction
endclass
