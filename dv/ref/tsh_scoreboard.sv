// Compares what the engines write and send against the reference model as it happens.
// Every CQE is matched to the model's next prediction for its QP when its data beat is
// taken, and every placement write is matched byte by byte to the WR it belongs to. The
// memory log gives the time each byte was first acknowledged, which orders completions
// after their data.

// Byte-level history of one 64-byte line of an engine's memory
class tsh_ref_line;
  bit [63:0] placed;
  bit [63:0] covered;
  realtime first[64];
endclass

class tsh_scoreboard extends tb_observer;
  tsh_ref_model model;
  tsh_ref_line lines[2][bit [41:0]];

  int cq_written[2][NUM_CQ];
  tb_mem_write cqe_writes[2][NUM_CQ][$];
  int msis[2][NUM_CQ];
  int recv_verified[longint];

  // Check counts by kind
  int cqe_checks;
  int write_checks;
  int frame_checks;

  // Data frames: transmissions per packet and first arrivals at the partner
  int transmissions[longint];
  int tx_data_frames[2];
  int tx_repeats[2];
  realtime rx_first_time[2][$];
  int rx_first_bytes[2][$];
  bit rx_seen[longint];

  function new(tsh_ref_model predictor);
    model = predictor;
  endfunction

  function string name(int engine);
    return engine == 0 ? "A" : "B";
  endfunction

  // ------------------------------------------------------------------------------------------
  // Memory

  function tsh_ref_line line_of(int engine, bit [47:0] address);
    bit [41:0] key = address[47:6];
    if (!lines[engine].exists(key)) begin
      tsh_ref_line fresh = new();
      lines[engine][key] = fresh;
    end
    return lines[engine][key];
  endfunction

  function tsh_ref_wr message_at(int engine, bit [47:0] address);
    bit [35:0] page = address[47:12];
    if (!model.page_wrs[engine].exists(page)) begin
      return null;
    end
    for (int i = 0; i < model.page_wrs[engine][page].size(); i++) begin
      tsh_ref_wr wr = model.all_wrs[model.page_wrs[engine][page][i]];
      if (address >= wr.remote_addr && 49'(address) < 49'(wr.remote_addr) + 49'(wr.length)) begin
        return wr;
      end
    end
    return null;
  endfunction

  // CQ rings and MSI words belong to the completion path, not to placement
  function bit touches_completion(int engine, tb_mem_write write);
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      if (tb_hooks::cq_valid[engine][cq]) begin
        bit [47:0] base = tb_hooks::cq_base[engine][cq];
        bit [47:0] ring_end = base + (48'(CQE_BYTES) << tb_hooks::cq_log2[engine][cq]) - 1;
        bit [47:0] msi = tb_hooks::msi_addr[engine][cq];
        if (write.overlaps(base, ring_end) || write.overlaps(msi, msi + 3)) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  function bit is_completion_byte(int engine, bit [47:0] address);
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      if (tb_hooks::cq_valid[engine][cq]) begin
        bit [47:0] base = tb_hooks::cq_base[engine][cq];
        bit [47:0] ring_end = base + (48'(CQE_BYTES) << tb_hooks::cq_log2[engine][cq]) - 1;
        bit [47:0] msi = tb_hooks::msi_addr[engine][cq];
        if (address >= base && address <= ring_end || address >= msi && address <= msi + 3) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  virtual function void mem_write_data(int engine, tb_mem_write write);
    bit completion = touches_completion(engine, write);
    int stray = 0;
    int wrong = 0;
    int twice = 0;
    int forbidden = 0;
    int placed = 0;
    bit [47:0] example;
    string detail = "";

    for (int beat = 0; beat < write.strb.size(); beat++) begin
      if (write.strb[beat] == 0) begin
        continue;
      end
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        bit [47:0] address;
        tsh_ref_wr wr;
        tsh_ref_line line;
        int offset;
        if (!write.strb[beat][lane]) begin
          continue;
        end
        address = write.addr + 48'(beat * BEAT_BYTES + lane);
        if (completion && is_completion_byte(engine, address)) begin
          continue;
        end
        wr = message_at(engine, address);
        if (wr == null) begin
          if (stray == 0) begin
            example = address;
          end
          stray++;
          continue;
        end
        placed++;
        offset = int'(address - wr.remote_addr);
        line = line_of(engine, address);
        if (write.data[beat][lane*8+:8] != wr.payload[offset]) begin
          if (wrong == 0) begin
            detail = $sformatf("%s byte %0d is 0x%02h, expected 0x%02h", wr.describe(), offset,
                               write.data[beat][lane*8+:8], wr.payload[offset]);
          end
          wrong++;
        end
        if (line.placed[lane]) begin
          if (twice == 0 && detail == "") begin
            detail = $sformatf("%s byte %0d placed again", wr.describe(), offset);
          end
          twice++;
        end
        line.placed[lane] = 1'b1;
        if (offset >= wr.untouched_from) begin
          if (forbidden == 0 && detail == "") begin
            detail = $sformatf("%s byte %0d placed, but the WR fails before it", wr.describe(), offset);
          end
          forbidden++;
        end
      end
    end
    if (placed == 0 && stray == 0) begin
      return;
    end
    write_checks++;
    tb_env::check(stray == 0, $sformatf("engine %s wrote %0d bytes outside every message, first at 0x%012h (burst at 0x%012h)",
                                        name(engine), stray, example, write.addr));
    tb_env::check(wrong == 0 && twice == 0 && forbidden == 0,
                  $sformatf("engine %s placement at 0x%012h: %0d wrong, %0d repeated, %0d forbidden bytes (%s)",
                            name(engine), write.addr, wrong, twice, forbidden, detail));
  endfunction

  virtual function void mem_write_resp(int engine, tb_mem_write write);
    if (write.resp != RESP_OKAY || touches_completion(engine, write)) begin
      return;
    end
    for (int beat = 0; beat < write.strb.size(); beat++) begin
      tsh_ref_line line;
      bit [63:0] fresh;
      if (write.strb[beat] == 0) begin
        continue;
      end
      line = line_of(engine, write.addr + 48'(beat * BEAT_BYTES));
      fresh = write.strb[beat] & ~line.covered;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        if (fresh[lane]) begin
          line.first[lane] = write.b_time;
        end
      end
      line.covered |= fresh;
    end
  endfunction

  // Every byte of the WR had its write response at the partner by the given time
  function void check_written(int engine, tsh_ref_wr wr, realtime limit, string what);
    int missing = 0;
    int late = 0;
    for (int i = 0; i < int'(wr.length); i++) begin
      bit [47:0] address = wr.remote_addr + 48'(i);
      bit [41:0] key = address[47:6];
      int lane = int'(address[5:0]);
      if (!lines[engine].exists(key) || !lines[engine][key].covered[lane]) begin
        missing++;
      end else if (lines[engine][key].first[lane] > limit) begin
        late++;
      end
    end
    tb_env::check(missing == 0 && late == 0,
                  $sformatf("%s: %s written at %0t with %0d bytes not yet written and %0d answered later",
                            wr.describe(), what, limit, missing, late));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Completions

  function void start_dynamic_failure(tsh_ref_qp q, tsh_ref_wr wr, bit [7:0] status);
    tsh_ref_qp peer = model.find_qp(1 - q.engine, q.cfg.dest_qp);
    q.dynamic_failure = 1;
    q.fail_position = wr.send_position;
    q.fail_status = status;
    q.error_cqe_expected = 1;
    if (peer == null) begin
      return;
    end
    foreach (peer.recvs[i]) begin
      if (peer.recvs[i].engine == q.engine && peer.recvs[i].qp == q.qp &&
          peer.recvs[i].send_position >= wr.send_position) begin
        peer.recvs[i].recv_required = 0;
      end
    end
  endfunction

  // An error or flushed send completion of the QP is already in its ring
  function bit send_error_seen(tsh_ref_qp q);
    for (int i = 0; i < q.send_next; i++) begin
      if (q.sends[i].send_done && q.sends[i].send_status != ST_OK) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // A dead last path or a move to ERROR by firmware may end a QP the model expected to finish
  function bit failure_allowed(tsh_ref_qp q, bit [7:0] status);
    if (status == ST_RETRY_EXCEEDED && model.all_paths_dead(q)) begin
      return 1;
    end
    return q.firmware_error && (status == ST_FIRMWARE || status == ST_FLUSHED);
  endfunction

  function bit [7:0] expected_send_status(tsh_ref_qp q, tsh_ref_wr wr, bit [7:0] seen,
                                          tb_mem_write write);
    // A WR ahead of the failing one that the partner had not acknowledged when the QP
    // entered ERROR is flushed, by the specification's error rule. Its packets may never
    // have left, so its receive completion is no longer owed.
    if (!q.dynamic_failure && q.fail_position >= 0 && wr.send_position < q.fail_position &&
        wr.status == ST_OK && seen == ST_FLUSHED) begin
      wr.recv_required = 0;
      return ST_FLUSHED;
    end
    if (q.dynamic_failure && wr.send_position > q.fail_position) begin
      return ST_FLUSHED;
    end
    if (wr.status != ST_OK) begin
      if (!q.dynamic_failure && seen != wr.status && failure_allowed(q, seen)) begin
        start_dynamic_failure(q, wr, seen);
        return seen;
      end
      return wr.status;
    end
    // A WR that the partner acknowledged before a firmware move to ERROR completes with
    // success, and its CQE may land after the command is done, but never after the QP's
    // first error completion. Its data must then be at the partner (check_written).
    if (seen == ST_OK) begin
      if (q.firmware_error && write.aw_time > q.firmware_error_time && send_error_seen(q)) begin
        return ST_FIRMWARE;
      end
      return ST_OK;
    end
    if (!q.dynamic_failure && failure_allowed(q, seen)) begin
      start_dynamic_failure(q, wr, seen);
      return seen;
    end
    return ST_OK;
  endfunction

  function void send_cqe(int engine, int cq, tb_cqe cqe, tb_mem_write write, tsh_ref_qp q);
    tsh_ref_wr wr;
    bit [7:0] status;
    bit opcode_free;
    tb_env::check(cq == q.cfg.send_cq, $sformatf("engine %s: send CQE of QP %0d on CQ %0d, its send CQ is %0d",
                                                 name(engine), q.qp, cq, q.cfg.send_cq));
    if (q.send_next >= q.sends.size()) begin
      tb_env::error($sformatf("engine %s: unexpected send CQE %s (all %0d WRs of the QP already completed)",
                              name(engine), cqe.describe(), q.sends.size()));
      return;
    end
    wr = q.sends[q.send_next];
    status = expected_send_status(q, wr, cqe.status, write);

    // The specification does not say which opcode a WR gets when the engine never read a
    // good WQE for it (flushed, unreadable or malformed), so either send opcode passes there.
    opcode_free = status == ST_FLUSHED || wr.wqe_failed;
    tb_env::check((cqe.opcode == (wr.is_imm() ? CQE_WRITE_IMM_SENT : CQE_WRITE_SENT) ||
                   opcode_free && cqe.opcode <= CQE_WRITE_IMM_SENT) &&
                  cqe.sq_index == wr.sq_index && cqe.status == status && cqe.imm == 0 &&
                  cqe.byte_len == 0 && cqe.psn == 0,
                  $sformatf("engine %s: send CQE %s, expected opcode %0d sq_index %0d status %0d for %s",
                            name(engine), cqe.describe(), wr.is_imm() ? 1 : 0, wr.sq_index, status,
                            wr.describe()));
    wr.send_done = 1;
    wr.send_status = cqe.status;
    wr.send_time = write.aw_time;
    q.send_next++;
    if (cqe.status == ST_OK) begin
      check_written(1 - engine, wr, write.aw_time, "send completion");
    end else begin
      q.state = QPS_ERROR;
    end
  endfunction

  function void recv_cqe(int engine, int cq, tb_cqe cqe, tb_mem_write write, tsh_ref_qp q);
    tsh_ref_wr wr;
    tsh_ref_qp sender;
    longint key;
    tb_env::check(cq == q.cfg.recv_cq, $sformatf("engine %s: receive CQE of QP %0d on CQ %0d, its receive CQ is %0d",
                                                 name(engine), q.qp, cq, q.cfg.recv_cq));
    if (q.recv_next >= q.recvs.size()) begin
      tb_env::error($sformatf("engine %s: unexpected receive CQE %s (%0d write-imm messages expected)",
                              name(engine), cqe.describe(), q.recvs.size()));
      return;
    end
    wr = q.recvs[q.recv_next];
    q.recv_next++;

    // A failed message may be reported with an error status, never as a success
    if (wr.recv_forbidden || q.error_cqes > 0) begin
      tb_env::check(cqe.status != ST_OK,
                    $sformatf("engine %s: receive CQE %s reports success for %s, which fails",
                              name(engine), cqe.describe(), wr.describe()));
      return;
    end
    tb_env::check(cqe.opcode == CQE_WRITE_IMM_RECV && cqe.status == ST_OK && cqe.imm == wr.imm &&
                  cqe.byte_len == wr.length && cqe.psn == 32'(wr.last_psn) && cqe.sq_index == 0,
                  $sformatf("engine %s: receive CQE %s, expected imm 0x%08h len %0d psn %0d for %s",
                            name(engine), cqe.describe(), wr.imm, wr.length, wr.last_psn,
                            wr.describe()));
    q.recv_completed++;
    wr.recv_done = 1;
    tb_env::check(q.recv_completed <= q.recv_posted,
                  $sformatf("engine %s QP %0d: %0d receive completions with %0d slots posted",
                            name(engine), q.qp, q.recv_completed, q.recv_posted));

    // Played packets: this one and every earlier accepted one of the QP
    if (wr.played) begin
      foreach (q.played[i]) begin
        if (24'(wr.last_psn - q.played[i].last_psn) < 24'(REF_WINDOW)) begin
          check_written(engine, q.played[i], write.aw_time, "receive completion");
        end
      end
      return;
    end

    // This message and every earlier one of the sending QP is written before its CQE
    sender = model.find_qp(wr.engine, wr.qp);
    if (sender == null) begin
      return;
    end
    key = (longint'(wr.engine) << 16) | longint'(wr.qp);
    if (!recv_verified.exists(key)) begin
      recv_verified[key] = 0;
    end
    for (int i = recv_verified[key]; i <= wr.send_position; i++) begin
      check_written(engine, sender.sends[i], write.aw_time, "receive completion");
    end
    recv_verified[key] = wr.send_position + 1;
  endfunction

  function void error_cqe(int engine, int cq, tb_cqe cqe, tsh_ref_qp q);
    bit allowed = q.error_cqe_expected || model.all_paths_dead(q) || q.firmware_error;
    tb_env::check(cq == q.cfg.recv_cq, $sformatf("engine %s: QP error CQE of QP %0d on CQ %0d, its receive CQ is %0d",
                                                 name(engine), q.qp, cq, q.cfg.recv_cq));
    q.error_cqes++;
    tb_env::check(q.error_cqes == 1, $sformatf("engine %s: QP error CQE %0d of QP %0d: %s",
                                               name(engine), q.error_cqes, q.qp, cqe.describe()));
    tb_env::check(allowed, $sformatf("engine %s: unexpected QP error CQE %s", name(engine), cqe.describe()));
    tb_env::check(cqe.status != ST_OK && cqe.imm == 0 && cqe.byte_len == 0 && cqe.sq_index == 0 &&
                  cqe.psn == 0,
                  $sformatf("engine %s: QP error CQE %s, expected an error status and zero fields",
                            name(engine), cqe.describe()));
    q.error_cqe_expected = 1;
    q.state = QPS_ERROR;
  endfunction

  virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
    int count = cq_written[engine][cq];
    int size = model.cq_size(engine, cq);
    bit phase = ((count / size) % 2) == 0;
    tsh_ref_qp q;

    cqe_checks++;
    tb_env::check(index == count % size && cqe.phase == phase,
                  $sformatf("engine %s CQ %0d: CQE number %0d written at entry %0d with phase %0d, expected entry %0d phase %0d",
                            name(engine), cq, count, index, cqe.phase, count % size, phase));
    model.follow_consumer(engine, cq);
    tb_env::check(count - model.cq_consumed[engine][cq] < size,
                  $sformatf("engine %s CQ %0d: CQE number %0d overwrote an entry firmware has not read (%0d consumed)",
                            name(engine), cq, count, model.cq_consumed[engine][cq]));
    tb_env::check(cqe.reserved_clear, $sformatf("engine %s: CQE %s has reserved bytes set", name(engine),
                                                cqe.describe()));
    cq_written[engine][cq]++;
    cqe_writes[engine][cq].push_back(write);

    q = model.find_qp(engine, int'(cqe.qp));
    if (q == null) begin
      tb_env::error($sformatf("engine %s: CQE %s for a QP the model does not know", name(engine),
                              cqe.describe()));
      return;
    end
    case (cqe.opcode)
      CQE_WRITE_SENT, CQE_WRITE_IMM_SENT: send_cqe(engine, cq, cqe, write, q);
      CQE_WRITE_IMM_RECV: recv_cqe(engine, cq, cqe, write, q);
      CQE_QP_ERROR: error_cqe(engine, cq, cqe, q);
      default: tb_env::error($sformatf("engine %s: CQE %s has an unknown opcode", name(engine), cqe.describe()));
    endcase
  endfunction

  virtual function void msi_write(int engine, int cq, bit [31:0] value, tb_mem_write write);
    int answered = 0;
    for (int i = 0; i < cqe_writes[engine][cq].size(); i++) begin
      if (cqe_writes[engine][cq][i].done && cqe_writes[engine][cq][i].b_time <= write.aw_time) begin
        answered++;
      end
    end
    msis[engine][cq]++;
    tb_env::check(value == 32'(cq) && msis[engine][cq] <= answered,
                  $sformatf("engine %s CQ %0d: MSI %0d with value %0d after %0d answered CQE writes",
                            name(engine), cq, msis[engine][cq], value, answered));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Frames

  function bit [7:0] expected_opcode(tsh_ref_wr wr, int packet);
    if (wr.packets == 1) begin
      return wr.is_imm() ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    end
    if (packet == 0) begin
      return OP_WRITE_FIRST;
    end
    if (packet == wr.packets - 1) begin
      return wr.is_imm() ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
    end
    return OP_WRITE_MIDDLE;
  endfunction

  function void tx_data(int engine, tb_frame captured);
    tsh_ref_wr wr = model.wr_of_packet(engine, captured.dest_qp(), captured.psn());
    tsh_ref_qp q;
    int packet;
    int count;
    int start;
    int wrong = 0;
    longint key = model.packet_key(engine, captured.dest_qp(), captured.psn());
    bit [31:0] immediate;

    tx_data_frames[engine]++;
    if (wr == null) begin
      tb_env::error($sformatf("engine %s sent data packet %s, which no taken WR contains",
                              name(engine), captured.describe()));
      return;
    end
    q = model.find_qp(engine, wr.qp);
    packet = int'(24'(captured.psn() - wr.first_psn));
    count = wr.packet_bytes(packet);
    start = captured.transport_offset() + TRANSPORT_HEADER_BYTES;
    immediate = wr.is_imm() && packet == wr.packets - 1 ? wr.imm : 0;
    frame_checks++;
    if (captured.payload_len() == count && captured.data.size() >= start + count + 4) begin
      for (int i = 0; i < count; i++) begin
        if (captured.data[start + i] != wr.payload[packet * wr.mtu + i]) begin
          wrong++;
        end
      end
    end
    tb_env::check(captured.opcode() == expected_opcode(wr, packet) && captured.payload_len() == count &&
                  captured.remote_addr() == wr.remote_addr + 48'(packet * wr.mtu) &&
                  captured.rkey() == wr.rkey && captured.message_len() == wr.length &&
                  captured.immediate() == immediate && wrong == 0 &&
                  (q == null || captured.path() < q.cfg.num_paths),
                  $sformatf("engine %s data packet %s (%0d payload bytes wrong), expected opcode 0x%02h, %0d bytes, packet %0d of %s",
                            name(engine), captured.describe(), wrong, expected_opcode(wr, packet), count,
                            packet, wr.describe()));
    tb_env::check(packet * wr.mtu < wr.unsent_from,
                  $sformatf("engine %s sent packet %0d of %s, which fails before it",
                            name(engine), packet, wr.describe()));

    if (!transmissions.exists(key)) begin
      transmissions[key] = 0;
    end
    transmissions[key]++;
    if (transmissions[key] > 1) begin
      tx_repeats[engine]++;
    end

    // A write-with-immediate starts only within the partner's posted receive total
    if (wr.is_imm() && !wr.imm_started && q != null) begin
      tsh_ref_qp peer = model.find_qp(1 - engine, wr.dest_qp);
      wr.imm_started = 1;
      q.imm_started++;
      if (peer != null) begin
        tb_env::check(q.imm_started <= peer.recv_posted,
                      $sformatf("engine %s QP %0d started write-imm number %0d with %0d receive slots posted",
                                name(engine), q.qp, q.imm_started, peer.recv_posted));
      end
    end
  endfunction

  // First arrival of each data packet, for throughput
  function void rx_data(int engine, tb_frame captured);
    int sender = 1 - engine;
    longint key = model.packet_key(sender, captured.dest_qp(), captured.psn());
    if (rx_seen.exists(key) || captured.corrupted || captured.tuser) begin
      return;
    end
    rx_seen[key] = 1;
    rx_first_time[engine].push_back(captured.t_end);
    rx_first_bytes[engine].push_back(captured.payload_len());
  endfunction

  virtual function void frame(int engine, int dir, tb_frame captured);
    if (!captured.has_transport() || !captured.is_data()) begin
      return;
    end
    if (dir == TB_DIR_TX) begin
      tx_data(engine, captured);
    end else begin
      rx_data(engine, captured);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // End of test

  function void final_qp(tsh_ref_qp q);
    int missing = 0;
    for (int i = q.recv_next; i < q.recvs.size(); i++) begin
      if (q.recvs[i].recv_required) begin
        missing++;
      end
    end
    tb_env::check(q.send_next == q.sends.size(),
                  $sformatf("engine %s QP %0d: %0d of %0d send completions written",
                            name(q.engine), q.qp, q.send_next, q.sends.size()));
    tb_env::check(missing == 0, $sformatf("engine %s QP %0d: %0d receive completions missing",
                                          name(q.engine), q.qp, missing));
    tb_env::check(q.error_cqes == (q.error_cqe_expected ? 1 : 0),
                  $sformatf("engine %s QP %0d: %0d QP error CQEs, expected %0d", name(q.engine),
                            q.qp, q.error_cqes, q.error_cqe_expected ? 1 : 0));
  endfunction

  function void final_memory(tsh_ref_wr wr);
    int receiver = 1 - wr.engine;
    int length = wr.payload.size();
    int exact_from = 0;
    int wrong = 0;
    int first_bad = -1;
    tb_memory memory = tb_env::mem[receiver];
    bit exact = wr.taken && wr.send_done && wr.send_status == ST_OK;
    int untouched_from = !wr.taken ? 0 : wr.untouched_from;

    for (int i = -REF_GUARD_BYTES; i < length + REF_GUARD_BYTES; i++) begin
      byte unsigned value = memory.read_byte(wr.remote_addr + 48'(i));
      byte unsigned expected;
      bit compare = 1;
      if (i < 0 || i >= length || !exact && i >= untouched_from) begin
        expected = wr.prior[i + REF_GUARD_BYTES];
      end else if (exact) begin
        expected = wr.payload[i];
      end else begin
        compare = 0;
      end
      if (compare && value != expected) begin
        if (first_bad < 0) begin
          first_bad = i;
        end
        wrong++;
      end
    end
    tb_env::check(wrong == 0, $sformatf("%s: %0d bytes of the destination and guards wrong at the end, first at offset %0d (%s)",
                                        wr.describe(), wrong, first_bad,
                                        exact ? "completed" : "must stay untouched from offset"));
  endfunction

  function void final_check();
    tb_env::check(cqe_checks > 0, "the scoreboard compared no CQE");
    foreach (model.qps[engine]) foreach (model.qps[engine][qp]) begin
      final_qp(model.qps[engine][qp]);
    end
    foreach (model.closed[i]) begin
      final_qp(model.closed[i]);
    end
    foreach (model.all_wrs[i]) begin
      final_memory(model.all_wrs[i]);
    end
    $display("scoreboard: %0d CQEs, %0d placement writes, %0d data frames compared; %0d firmware calls predicted",
             cqe_checks, write_checks, frame_checks, model.predictions);
  endfunction
endclass
