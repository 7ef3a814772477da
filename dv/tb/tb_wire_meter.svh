// Per-QP payload and frame times at one engine's MAC transmit, and the ACKs it receives
class tb_wire_meter extends tb_observer;
  int measured_engine;

  // Every frame sent, data or not
  int frame_qp[$];
  int frame_payload[$];
  int frame_wire_bytes[$];
  bit frame_is_data[$];
  bit frame_is_repeat[$];
  int frame_priority[$];
  realtime frame_start[$];

  // ACKs and NAKs received
  int ack_qp[$];
  realtime ack_time[$];
  bit ack_echo[$];
  bit ack_is_nak[$];

  int sent_copies[longint];

  function new(int engine_index);
    measured_engine = engine_index;
  endfunction

  virtual function void frame(int engine, int dir, tb_frame captured);
    if (engine != measured_engine) begin
      return;
    end
    if (dir == TB_DIR_RX) begin
      if (captured.is_ack_or_nak()) begin
        ack_qp.push_back(captured.dest_qp());
        ack_time.push_back(captured.t_end);
        ack_echo.push_back(captured.ecn_echo());
        ack_is_nak.push_back(captured.opcode() == OP_NAK);
      end
      return;
    end
    frame_is_data.push_back(captured.is_data());
    frame_qp.push_back(captured.is_data() ? captured.dest_qp() : -1);
    frame_payload.push_back(captured.is_data() ? captured.payload_len() : 0);
    frame_wire_bytes.push_back(captured.len() + WIRE_OVERHEAD_BYTES);
    frame_priority.push_back(captured.priority_code());
    frame_start.push_back(captured.t_start);
    if (captured.is_data()) begin
      longint key = (longint'(captured.dest_qp()) << 24) | longint'(captured.psn());
      frame_is_repeat.push_back(sent_copies.exists(key));
      sent_copies[key] = sent_copies.exists(key) ? sent_copies[key] + 1 : 1;
    end else begin
      frame_is_repeat.push_back(1'b0);
    end
  endfunction

  // Payload bytes of a QP's data frames (every QP when qp < 0) that start in [from, stop)
  function longint payload(int qp, realtime from, realtime stop);
    longint total = 0;
    foreach (frame_start[i]) begin
      if (frame_is_data[i] && (qp < 0 || frame_qp[i] == qp) && frame_start[i] >= from &&
          frame_start[i] < stop) begin
        total += frame_payload[i];
      end
    end
    return total;
  endfunction

  function int packets(int qp, realtime from, realtime stop);
    int count = 0;
    foreach (frame_start[i]) begin
      if (frame_is_data[i] && (qp < 0 || frame_qp[i] == qp) && frame_start[i] >= from &&
          frame_start[i] < stop) begin
        count++;
      end
    end
    return count;
  endfunction

  function int repeats(int qp, realtime from, realtime stop);
    int count = 0;
    foreach (frame_start[i]) begin
      if (frame_is_data[i] && frame_is_repeat[i] && (qp < 0 || frame_qp[i] == qp) &&
          frame_start[i] >= from && frame_start[i] < stop) begin
        count++;
      end
    end
    return count;
  endfunction

  // Wire bytes of every frame started in the window, preamble, FCS and gap included
  function longint wire_bytes(realtime from, realtime stop);
    longint total = 0;
    foreach (frame_start[i]) begin
      if (frame_start[i] >= from && frame_start[i] < stop) begin
        total += frame_wire_bytes[i];
      end
    end
    return total;
  endfunction

  function real gbps(int qp, realtime from, realtime stop);
    if (stop <= from) begin
      return 0.0;
    end
    return real'(payload(qp, from, stop)) * 8.0 / ((stop - from) / 1000.0);
  endfunction

  function realtime first_start(int qp);
    foreach (frame_start[i]) begin
      if (frame_is_data[i] && frame_qp[i] == qp) begin
        return frame_start[i];
      end
    end
    return -1;
  endfunction

  function realtime last_start(int qp);
    for (int i = frame_start.size() - 1; i >= 0; i--) begin
      if (frame_is_data[i] && frame_qp[i] == qp) begin
        return frame_start[i];
      end
    end
    return -1;
  endfunction

  // Start time of the QP's n-th data frame (from 0), or -1
  function realtime nth_start(int qp, int n);
    int seen = 0;
    foreach (frame_start[i]) begin
      if (frame_is_data[i] && frame_qp[i] == qp) begin
        if (seen == n) begin
          return frame_start[i];
        end
        seen++;
      end
    end
    return -1;
  endfunction
endclass
