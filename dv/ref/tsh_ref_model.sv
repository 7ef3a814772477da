// Transaction-level model of the firmware-visible behaviour of a pair of engines.
// It follows every firmware call and predicts, per QP, the send completions, the receive
// completions at the partner, the QP error entries and the bytes each WR leaves in the
// partner's memory. Error outcomes are decided when a doorbell is taken, from the MR table,
// the memory models' error ranges and the WQE contents; dead paths are read at completion time.

localparam int REF_GUARD_BYTES = 64;
localparam int REF_PSN_MASK = 24'hFF_FFFF;
localparam int REF_NO_LIMIT = 32'h7FFF_FFFF;

// Receive limits of the specification's numbers table
localparam int REF_NUM_QP = 1024;
localparam int REF_WINDOW = 256;
localparam int REF_BITMAPS = 64;
localparam int REF_HELD_POOL = 256;

// One posted work request and what the model expects of it
class tsh_ref_wr;
  int id;
  int engine;
  int qp;
  int dest_qp;
  int position;
  bit [15:0] sq_index;
  bit [7:0] opcode;
  bit [31:0] imm;
  bit [63:0] local_addr;
  bit [47:0] remote_addr;
  bit [31:0] rkey;
  bit [31:0] length;
  byte unsigned payload[];
  byte unsigned prior[];

  // Set when a doorbell takes it
  bit taken;
  int send_position;
  int mtu;
  int packets;
  bit [23:0] first_psn;
  bit [23:0] last_psn;

  // Prediction
  bit [7:0] status;
  bit recv_required;
  bit recv_forbidden;
  int untouched_from = REF_NO_LIMIT;
  int unsent_from = REF_NO_LIMIT;
  bit wqe_failed;

  // Observation
  bit send_done;
  bit [7:0] send_status;
  realtime send_time;
  bit recv_done;
  bit imm_started;

  // A packet that a test played as the partner, with no sending QP in the model
  bit played;

  function bit is_imm();
    return opcode == WR_WRITE_IMM;
  endfunction

  function int packet_bytes(int packet);
    int remaining = int'(length) - packet * mtu;
    return remaining < mtu ? remaining : mtu;
  endfunction

  function string describe();
    if (played) begin
      return $sformatf("played packet to QP %0d (%s, %0d bytes, PSN %0d)", dest_qp,
                       is_imm() ? "write-imm" : "write", length, first_psn);
    end
    return $sformatf("engine %s QP %0d WR %0d (%s, %0d bytes, PSN %0d to %0d)",
                     engine == 0 ? "A" : "B", qp, sq_index, is_imm() ? "write-imm" : "write",
                     length, first_psn, last_psn);
  endfunction
endclass

// Model state of one QP on one engine
class tsh_ref_qp;
  int engine;
  int qp;
  int state;
  tb_qp_cfg cfg;
  bit [23:0] next_psn;
  bit [15:0] producer;
  int posted;
  tsh_ref_wr wrs[$];
  tsh_ref_wr sends[$];
  int send_next;
  tsh_ref_wr recvs[$];
  int recv_next;
  int recv_posted;
  int recv_completed;

  // Failure bookkeeping: the send position of the failing WR, or -1
  int fail_position = -1;
  bit [7:0] fail_status;
  bit dynamic_failure;
  bit error_cqe_expected;
  int error_cqes;
  bit firmware_error;
  realtime firmware_error_time;
  bit peer_failed;
  int imm_started;

  // Every path of the QP silenced by a test's filter rather than by the fabric's dead paths
  bit paths_cut;

  // Responder state for packets that a test plays as the partner
  bit played_started;
  bit [23:0] played_epsn;
  tsh_ref_wr played_ahead[bit [23:0]];
  tsh_ref_wr played[$];

  function new(int engine_index, int qp_index);
    engine = engine_index;
    qp = qp_index;
  endfunction

  function int ring_size();
    return 1 << cfg.sq_log2;
  endfunction

  function bit done();
    return send_next >= sends.size();
  endfunction
endclass

class tsh_ref_model extends tb_observer;
  tsh_ref_qp qps[2][int];
  tsh_ref_qp closed[$];
  tsh_ref_wr all_wrs[$];

  // Data packets by sender engine, destination QP and PSN
  tsh_ref_wr packet_wr[longint];

  // Destination pages of messages, per receiving engine
  int page_wrs[2][bit [35:0]][$];

  // Firmware tables
  bit mr_valid[2][256];
  bit mr_write[2][256];
  bit [47:0] mr_base[2][256];
  bit [31:0] mr_length[2][256];
  bit [23:0] mr_tag[2][256];
  bit cq_valid[2][NUM_CQ];
  int cq_log2[2][NUM_CQ];
  int cq_reserved[2][NUM_CQ];
  int cq_consumed[2][NUM_CQ];
  bit [15:0] cq_last_ci[2][NUM_CQ];
  bit engine_was_reset[2];

  int predictions;

  // Bitmaps held by QPs that played packets reached out of order, and their held immediates
  int played_bitmaps;
  int played_held;

  function string name(int engine);
    return engine == 0 ? "A" : "B";
  endfunction

  // Payload rate of a QP paced at rate (below 0xFFFF), in Gb/s. At full rate and
  // the 200 Gb/s base the bucket gains 512 tokens a tick, and a token pays for
  // 128/21 bytes, against the 3,125 bytes a tick that the base carries.
  function real paced_gbps(bit [15:0] rate, bit pace_200g);
    real base_gbps = pace_200g ? 200.0 : 100.0;
    return base_gbps * real'(rate) / 65536.0 * (512.0 * 128.0 / 21.0) / 3125.0;
  endfunction

  function tsh_ref_qp find_qp(int engine, int qp);
    if (qps[engine].exists(qp)) begin
      return qps[engine][qp];
    end
    return null;
  endfunction

  function longint packet_key(int engine, int dest_qp, bit [23:0] psn);
    return (longint'(engine) << 40) | (longint'(dest_qp & 16'hFFFF) << 24) | longint'(psn);
  endfunction

  function tsh_ref_wr wr_of_packet(int engine, int dest_qp, bit [23:0] psn);
    longint key = packet_key(engine, dest_qp, psn);
    if (packet_wr.exists(key)) begin
      return packet_wr[key];
    end
    return null;
  endfunction

  // ------------------------------------------------------------------------------------------
  // CQ space

  function void follow_consumer(int engine, int cq);
    bit [15:0] ci = tb_env::fw[engine].cq_ci[cq];
    cq_consumed[engine][cq] += int'(16'(ci - cq_last_ci[engine][cq]));
    cq_last_ci[engine][cq] = ci;
  endfunction

  function int cq_used(int engine, int cq);
    follow_consumer(engine, cq);
    return cq_reserved[engine][cq] - cq_consumed[engine][cq];
  endfunction

  function int cq_size(int engine, int cq);
    return 1 << cq_log2[engine][cq];
  endfunction

  function bit cq_can_reserve(int engine, int cq, int count);
    if (!cq_valid[engine][cq]) begin
      return 0;
    end
    return cq_used(engine, cq) + count <= cq_size(engine, cq);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Fabric and memory facts

  function bit all_paths_dead(tsh_ref_qp q);
    if (q.paths_cut) begin
      return 1;
    end
    for (int path = 0; path < q.cfg.num_paths; path++) begin
      if (!tb_env::fabric.dead_path[path]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Packets reach the partner once each and in order
  function bit fabric_in_order();
    for (int d = 0; d < 2; d++) begin
      if (tb_env::fabric.drop_ppm[d] != 0 || tb_env::fabric.burst_ppm[d] != 0 ||
          tb_env::fabric.dup_ppm[d] != 0 || tb_env::fabric.drop_next_data[d] != 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Bursts are whole 64-byte lines, so an error range hits every burst that touches its lines
  function bit slverr_hit(int engine, bit [47:0] address, int count, bit is_write);
    tb_memory memory = tb_env::mem[engine];
    bit [47:0] last = address + 48'(count > 0 ? count - 1 : 0);
    bit [47:0] low = {address[47:6], 6'h0};
    bit [47:0] high = {last[47:6], 6'h3F};
    foreach (memory.slverr_low[i]) begin
      if (memory.slverr_is_write[i] == is_write && low <= memory.slverr_high[i] &&
          high >= memory.slverr_low[i]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit key_ok(int engine, bit [31:0] rkey, bit [47:0] address, int count);
    int index = int'(rkey[7:0]);
    if (!mr_valid[engine][index] || !mr_write[engine][index] || mr_tag[engine][index] != rkey[31:8]) begin
      return 0;
    end
    if (count == 0) begin
      return 1;
    end
    return address >= mr_base[engine][index] &&
           49'(address) + 49'(count) <= 49'(mr_base[engine][index]) + 49'(mr_length[engine][index]);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Firmware calls

  virtual function void mr_set(int engine, int index, bit [47:0] base, bit [31:0] length,
                               bit [23:0] tag, bit write_enable, bit valid);
    mr_valid[engine][index] = valid;
    mr_write[engine][index] = write_enable;
    mr_base[engine][index] = base;
    mr_length[engine][index] = length;
    mr_tag[engine][index] = tag;
  endfunction

  virtual function void cq_set(int engine, int cq, bit [47:0] base, int log2_size);
    cq_valid[engine][cq] = 1;
    cq_log2[engine][cq] = log2_size;
    cq_reserved[engine][cq] = 0;
    cq_consumed[engine][cq] = 0;
    cq_last_ci[engine][cq] = tb_env::fw[engine].cq_ci[cq];
  endfunction

  virtual function void reset(int engine);
    engine_was_reset[engine] = 1;
    qps[engine].delete();
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      cq_valid[engine][cq] = 0;
    end
    for (int index = 0; index < 256; index++) begin
      mr_valid[engine][index] = 0;
    end
  endfunction

  function int expected_modify(int engine, tsh_ref_qp q, int state, tb_qp_cfg cfg, output bit known);
    int current = q == null ? QPS_RESET : q.state;
    known = 1;
    if (current == QPS_RESET) begin
      if (state != QPS_INIT && state != QPS_RTR && state != QPS_RTS) begin
        return MOD_BAD_STATE;
      end
      // The staging registers keep what was last written, which the model does not follow
      if (cfg == null || !cq_valid[engine][cfg.recv_cq]) begin
        known = 0;
        return MOD_OK;
      end
      if (cfg.mtu_code == 3 || cfg.sq_log2 == 0 || cfg.rto_us == 0) begin
        return MOD_BAD_CONFIG;
      end
      return MOD_OK;
    end
    if (state == QPS_ERROR) begin
      return MOD_OK;
    end
    if (current == QPS_INIT && state == QPS_RTR || current == QPS_RTR && state == QPS_RTS) begin
      return MOD_OK;
    end
    if (current == QPS_ERROR && state == QPS_RESET) begin
      return MOD_OK;
    end
    return MOD_BAD_STATE;
  endfunction

  virtual function void qp_modified(int engine, int qp, int state, tb_qp_cfg cfg, int result);
    tsh_ref_qp q = find_qp(engine, qp);
    bit known;
    int expected = expected_modify(engine, q, state, cfg, known);
    int current = q == null ? QPS_RESET : q.state;

    // Leaving RESET also needs the error entry on the receive CQ
    if (known && expected == MOD_OK && current == QPS_RESET && !cq_can_reserve(engine, cfg.recv_cq, 1)) begin
      expected = MOD_CQ_FULL;
    end
    if (current == QPS_ERROR && state == QPS_RESET) begin
      if (result == MOD_FLUSH_PENDING) begin
        return;
      end
      tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: ERROR to RESET gave %0d",
                                                name(engine), qp, result));
      if (result == MOD_OK) begin
        tb_env::check(q.done() && q.error_cqes == 1,
                      $sformatf("engine %s QP %0d: ERROR to RESET taken with %0d of %0d send completions and %0d error entries written",
                                name(engine), qp, q.send_next, q.sends.size(), q.error_cqes));
        close_qp(q);
      end
      return;
    end
    if (known) begin
      predictions++;
      tb_env::check(result == expected, $sformatf("engine %s QP %0d: qp_modify %0d to %0d gave %0d, expected %0d",
                                                  name(engine), qp, current, state, result,
                                                  expected));
    end
    if (result != MOD_OK) begin
      return;
    end
    if (current == QPS_RESET) begin
      q = new(engine, qp);
      q.cfg = cfg;
      q.state = state;
      q.next_psn = cfg.sq_psn;
      qps[engine][qp] = q;
      cq_reserved[engine][cfg.recv_cq]++;
      return;
    end
    if (state == QPS_ERROR && current != QPS_ERROR) begin
      q.firmware_error = 1;
      q.firmware_error_time = $realtime;
      q.error_cqe_expected = 1;
    end
    q.state = state;
  endfunction

  // Unused receive reservations go back to the CQ when a QP returns to RESET
  function void close_qp(tsh_ref_qp q);
    int unused = q.recv_posted - q.recv_completed;
    if (unused > 0) begin
      cq_reserved[q.engine][q.cfg.recv_cq] -= unused;
    end
    closed.push_back(q);
    qps[q.engine].delete(q.qp);
  endfunction

  virtual function void wr_posted(int engine, int qp, int index, tb_wqe wqe);
    tsh_ref_qp q = find_qp(engine, qp);
    tsh_ref_wr wr = new();
    int receiver = 1 - engine;
    int length;
    if (q == null) begin
      tb_env::error($sformatf("engine %s: WR posted on QP %0d, which the model has not seen leave RESET",
                              name(engine), qp));
      return;
    end
    wr.id = all_wrs.size();
    wr.engine = engine;
    wr.qp = qp;
    wr.dest_qp = q.cfg.dest_qp;
    wr.position = q.posted;
    wr.sq_index = 16'(index);
    wr.opcode = wqe.opcode;
    wr.imm = wqe.imm;
    wr.local_addr = wqe.local_addr;
    wr.remote_addr = wqe.remote_addr[47:0];
    wr.rkey = wqe.rkey;
    wr.length = wqe.length;
    q.posted++;
    q.wrs.push_back(wr);
    all_wrs.push_back(wr);

    // Snapshots of the source and of the destination with its guards
    length = wr.length > 32'h0100_0000 ? 0 : int'(wr.length);
    wr.payload = new[length];
    for (int i = 0; i < length; i++) begin
      wr.payload[i] = tb_env::mem[engine].read_byte(wr.local_addr[47:0] + 48'(i));
    end
    wr.prior = new[length + 2 * REF_GUARD_BYTES];
    for (int i = 0; i < length + 2 * REF_GUARD_BYTES; i++) begin
      wr.prior[i] = tb_env::mem[receiver].read_byte(wr.remote_addr - 48'(REF_GUARD_BYTES) + 48'(i));
    end
    for (bit [47:0] page = wr.remote_addr >> 12; page <= (wr.remote_addr + 48'(length)) >> 12; page++) begin
      page_wrs[receiver][page[35:0]].push_back(wr.id);
    end
  endfunction

  virtual function void doorbell(int engine, int qp, int producer_index, bit [1:0] resp);
    tsh_ref_qp q = find_qp(engine, qp);
    int count;
    bit refuse;
    if (q == null) begin
      return;
    end
    count = int'(16'(producer_index - int'(q.producer)));
    if (q.state != QPS_RTS) begin
      predictions++;
      tb_env::check(resp == RESP_OKAY, $sformatf("engine %s QP %0d: doorbell in state %0d answered %0d, expected it ignored",
                                                 name(engine), qp, q.state, resp));
      return;
    end
    refuse = count > q.ring_size() || !cq_can_reserve(engine, q.cfg.send_cq, count);
    predictions++;
    tb_env::check(resp == (refuse ? RESP_SLVERR : RESP_OKAY),
                  $sformatf("engine %s QP %0d: doorbell of %0d WRs answered %0d, expected %0d (send CQ holds %0d of %0d)",
                            name(engine), qp, count, resp, refuse ? RESP_SLVERR : RESP_OKAY,
                            cq_used(engine, q.cfg.send_cq), cq_size(engine, q.cfg.send_cq)));
    if (resp != RESP_OKAY) begin
      return;
    end
    if (count > q.wrs.size() - q.sends.size()) begin
      tb_env::error($sformatf("engine %s QP %0d: doorbell names %0d WRs, firmware wrote %0d",
                              name(engine), qp, count, q.wrs.size() - q.sends.size()));
      count = q.wrs.size() - q.sends.size();
    end
    q.producer = 16'(producer_index);
    cq_reserved[engine][q.cfg.send_cq] += count;
    for (int i = 0; i < count; i++) begin
      take(q, q.wrs[q.sends.size()]);
    end
  endfunction

  // A doorbell took the WR: PSNs, packets and the outcome
  function void take(tsh_ref_qp q, tsh_ref_wr wr);
    tsh_ref_qp peer = find_qp(1 - q.engine, q.cfg.dest_qp);
    bit [7:0] status = ST_OK;
    int failing_packet = 0;
    bit [47:0] slot;

    wr.taken = 1;
    wr.send_position = q.sends.size();
    wr.mtu = q.cfg.mtu_bytes();
    wr.packets = wr.length == 0 ? 1 : int'((wr.length + 32'(wr.mtu) - 1) / 32'(wr.mtu));
    wr.first_psn = q.next_psn;
    wr.last_psn = 24'(q.next_psn + 24'(wr.packets - 1));
    q.sends.push_back(wr);
    q.next_psn = 24'(q.next_psn + 24'(wr.packets));
    for (int packet = 0; packet < wr.packets; packet++) begin
      packet_wr[packet_key(q.engine, q.cfg.dest_qp, 24'(wr.first_psn + 24'(packet)))] = wr;
    end
    if (peer == null) begin
      tb_env::error($sformatf("%s: the partner has no QP %0d", wr.describe(), q.cfg.dest_qp));
    end

    // Later WRs of a failed QP are flushed
    if (q.fail_position >= 0) begin
      wr.status = ST_FLUSHED;
      wr.recv_forbidden = 1;
      if (q.fail_status == ST_LOCAL_READ_ERR || q.fail_status == ST_MALFORMED_WQE) begin
        wr.unsent_from = 0;
        wr.untouched_from = 0;
      end else if (q.fail_status == ST_REMOTE_ACCESS_ERR && fabric_in_order()) begin
        wr.untouched_from = 0;
      end
      if (wr.is_imm() && peer != null) begin
        peer.recvs.push_back(wr);
      end
      return;
    end

    // Checks in the order the engines meet them
    slot = q.cfg.sq_base + 48'(WQE_BYTES) * 48'(wr.position % q.ring_size());
    if (slverr_hit(q.engine, slot, WQE_BYTES, 1'b0)) begin
      status = ST_LOCAL_READ_ERR;
      wr.wqe_failed = 1;
    end else if (wr.opcode > WR_WRITE_IMM || wr.length > 32'h8000_0000 || wr.local_addr[63:48] != 0) begin
      status = ST_MALFORMED_WQE;
      wr.wqe_failed = 1;
    end else begin
      for (int packet = 0; packet < wr.packets && status == ST_OK; packet++) begin
        int count = wr.packet_bytes(packet);
        bit [47:0] remote = wr.remote_addr + 48'(packet * wr.mtu);
        failing_packet = packet;
        if (count > 0 && slverr_hit(q.engine, wr.local_addr[47:0] + 48'(packet * wr.mtu), count, 1'b0)) begin
          status = ST_LOCAL_READ_ERR;
        end else if (!key_ok(1 - q.engine, wr.rkey, remote, count)) begin
          status = ST_REMOTE_ACCESS_ERR;
        end else if (count > 0 && slverr_hit(1 - q.engine, remote, count, 1'b1)) begin
          status = ST_REMOTE_OP_ERR;
        end
      end
    end
    wr.status = status;
    if (wr.is_imm() && peer != null) begin
      peer.recvs.push_back(wr);
    end
    if (status == ST_OK) begin
      wr.recv_required = wr.is_imm();
      return;
    end

    // The WR fails: the sender QP goes to ERROR, and the partner's too for a NAK it sent
    q.fail_position = wr.send_position;
    q.fail_status = status;
    q.error_cqe_expected = 1;
    wr.recv_forbidden = 1;
    case (status)
      ST_LOCAL_READ_ERR: begin
        wr.unsent_from = failing_packet * wr.mtu;
        wr.untouched_from = wr.unsent_from;
      end
      ST_MALFORMED_WQE: begin
        wr.unsent_from = 0;
        wr.untouched_from = 0;
      end
      ST_REMOTE_ACCESS_ERR: begin
        wr.untouched_from = failing_packet * wr.mtu;
        if (peer != null) begin
          peer.error_cqe_expected = 1;
          peer.peer_failed = 1;
        end
      end
      default: begin
        if (peer != null) begin
          peer.error_cqe_expected = 1;
          peer.peer_failed = 1;
        end
      end
    endcase
  endfunction

  virtual function void recv_posted(int engine, int qp, int count, bit [1:0] resp);
    tsh_ref_qp q = find_qp(engine, qp);
    bit refuse;
    count = count & 12'hFFF;
    if (q == null || q.state == QPS_RESET || q.state == QPS_ERROR) begin
      return;
    end
    refuse = !cq_can_reserve(engine, q.cfg.recv_cq, count);
    predictions++;
    tb_env::check(resp == (refuse ? RESP_SLVERR : RESP_OKAY),
                  $sformatf("engine %s QP %0d: receive post of %0d answered %0d, expected %0d",
                            name(engine), qp, count, resp, refuse ? RESP_SLVERR : RESP_OKAY));
    if (resp == RESP_OKAY) begin
      q.recv_posted += count;
      cq_reserved[engine][q.cfg.recv_cq] += count;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Packets played as the partner

  // Receive slots of a QP not yet taken by a write-with-immediate
  function int slots_free(tsh_ref_qp q);
    int used = 0;
    foreach (q.recvs[i]) begin
      used += !q.recvs[i].recv_forbidden;
    end
    foreach (q.played_ahead[psn]) begin
      used += q.played_ahead[psn].is_imm();
    end
    return q.recv_posted - used;
  endfunction

  // ePSN passes a packet: a write-with-immediate then needs its receive completion
  function void played_in_order(tsh_ref_qp q, tsh_ref_wr wr);
    if (wr.is_imm()) begin
      wr.recv_required = 1;
      q.recvs.push_back(wr);
    end
    q.played_epsn = 24'(q.played_epsn + 24'd1);
  endfunction

  // A single-packet message that a test sends as engine 1 - receiver straight into the
  // receiver's port. Its outcome follows the receive rules of the specification: frames to
  // QP 1,024 or above, to a QP not in RTR or RTS, duplicates, PSNs past the window, an
  // immediate with no receive slot and an out-of-order packet with no bitmap or held
  // immediate left are dropped, and a packet outside the memory region is refused with a
  // NAK. An accepted packet must land byte for byte, and a write-with-immediate completes
  // once ePSN passes it. Played QPs must carry no traffic of the engines' own, and the
  // bitmap count covers played packets alone, so played out-of-order packets must not be
  // mixed with lossy traffic between the engines.
  virtual function void played_packet(int receiver, tb_frame packet);
    int dest = packet.dest_qp();
    bit [7:0] opcode = packet.opcode();
    bit imm = opcode == OP_WRITE_ONLY_IMM;
    int length = packet.payload_len();
    int start = packet.transport_offset() + TRANSPORT_HEADER_BYTES;
    tsh_ref_qp q = dest < REF_NUM_QP ? find_qp(receiver, dest) : null;
    tsh_ref_wr wr;
    bit [23:0] offset;

    if (opcode != OP_WRITE_ONLY && opcode != OP_WRITE_ONLY_IMM || packet.message_len() != 32'(length)) begin
      tb_env::error($sformatf("played packet %s: the model takes single-packet messages only",
                              packet.describe()));
      return;
    end
    predictions++;
    if (q == null || q.state != QPS_RTR && q.state != QPS_RTS || q.error_cqe_expected) begin
      return;
    end
    if (!q.played_started) begin
      q.played_started = 1;
      q.played_epsn = q.cfg.rq_psn;
    end
    offset = 24'(packet.psn() - q.played_epsn);
    if (offset >= 24'(REF_WINDOW) || q.played_ahead.exists(packet.psn())) begin
      return;
    end
    if (!key_ok(receiver, packet.rkey(), packet.remote_addr(), length)) begin
      q.error_cqe_expected = 1;
      return;
    end
    if (imm && slots_free(q) == 0) begin
      return;
    end
    if (offset != 0 && (q.played_ahead.size() == 0 && played_bitmaps >= REF_BITMAPS ||
                        imm && played_held >= REF_HELD_POOL)) begin
      return;
    end

    // Accepted: the bytes to expect at the remote address
    wr = new();
    wr.id = all_wrs.size();
    wr.played = 1;
    wr.engine = 1 - receiver;
    wr.qp = -1;
    wr.dest_qp = dest;
    wr.opcode = imm ? WR_WRITE_IMM : WR_WRITE;
    wr.imm = packet.immediate();
    wr.remote_addr = packet.remote_addr();
    wr.rkey = packet.rkey();
    wr.length = 32'(length);
    wr.taken = 1;
    wr.send_done = 1;
    wr.send_status = ST_OK;
    wr.packets = 1;
    wr.mtu = length;
    wr.first_psn = packet.psn();
    wr.last_psn = packet.psn();
    wr.payload = new[length];
    for (int i = 0; i < length; i++) begin
      wr.payload[i] = packet.data[start + i];
    end
    wr.prior = new[length + 2 * REF_GUARD_BYTES];
    for (int i = 0; i < length + 2 * REF_GUARD_BYTES; i++) begin
      wr.prior[i] = tb_env::mem[receiver].read_byte(wr.remote_addr - 48'(REF_GUARD_BYTES) + 48'(i));
    end
    for (bit [47:0] page = wr.remote_addr >> 12; page <= (wr.remote_addr + 48'(length)) >> 12; page++) begin
      page_wrs[receiver][page[35:0]].push_back(wr.id);
    end
    all_wrs.push_back(wr);
    q.played.push_back(wr);

    // Out of order: held in the QP's bitmap until ePSN reaches it
    if (offset != 0) begin
      if (q.played_ahead.size() == 0) begin
        played_bitmaps++;
      end
      played_held += imm;
      q.played_ahead[packet.psn()] = wr;
      return;
    end
    played_in_order(q, wr);
    while (q.played_ahead.exists(q.played_epsn)) begin
      tsh_ref_wr next = q.played_ahead[q.played_epsn];
      q.played_ahead.delete(q.played_epsn);
      played_held -= next.is_imm();
      played_in_order(q, next);
      if (q.played_ahead.size() == 0) begin
        played_bitmaps--;
      end
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Queries for tests

  function int send_cqes_missing();
    int missing = 0;
    foreach (qps[engine]) foreach (qps[engine][qp]) begin
      missing += qps[engine][qp].sends.size() - qps[engine][qp].send_next;
    end
    return missing;
  endfunction

  function int recv_cqes_missing();
    int missing = 0;
    foreach (qps[engine]) foreach (qps[engine][qp]) begin
      tsh_ref_qp q = qps[engine][qp];
      for (int i = q.recv_next; i < q.recvs.size(); i++) begin
        if (q.recvs[i].recv_required) begin
          missing++;
        end
      end
    end
    return missing;
  endfunction

  function int error_cqes_missing();
    int missing = 0;
    foreach (qps[engine]) foreach (qps[engine][qp]) begin
      if (qps[engine][qp].error_cqe_expected && qps[engine][qp].error_cqes == 0) begin
        missing++;
      end
    end
    return missing;
  endfunction

  function bit all_complete();
    return send_cqes_missing() == 0 && recv_cqes_missing() == 0 && error_cqes_missing() == 0;
  endfunction

  function int count_status(int engine, int qp, bit [7:0] status);
    tsh_ref_qp q = find_qp(engine, qp);
    int count = 0;
    if (q == null) begin
      return 0;
    end
    for (int i = 0; i < q.send_next; i++) begin
      if (q.sends[i].send_status == status) begin
        count++;
      end
    end
    return count;
  endfunction
endclass
