// Top-level tests, chosen with +TEST=<name>
`timescale 1ps / 1ps
module tsh_tests
  import tb_pkg::*;
(
  input logic i_clk
);
  // Addresses and identities
  localparam bit [47:0] MAC_A = 48'h02_00_00_00_00_0A;
  localparam bit [47:0] MAC_B = 48'h02_00_00_00_00_0B;
  localparam bit [31:0] IPV4_A = 32'h0A00_0101;
  localparam bit [31:0] IPV4_B = 32'h0A00_0102;
  localparam bit [127:0] IPV6_A = 128'hFD00_0000_0000_0000_0000_0000_0001_0001;
  localparam bit [127:0] IPV6_B = 128'hFD00_0000_0000_0000_0000_0000_0001_0002;

  // Host memory map, the same on both engines
  localparam bit [47:0] SQ_REGION = 48'h1_0000_0000;
  localparam bit [47:0] SQ_STRIDE = 48'h4_0000;
  localparam bit [47:0] CQ_REGION = 48'h2_0000_0000;
  localparam bit [47:0] CQ_STRIDE = 48'h10_0000;
  localparam bit [47:0] MSI_REGION = 48'h3_0000_0000;
  localparam bit [47:0] SRC_REGION = 48'h8000_0000;
  localparam bit [47:0] DST_REGION = 48'h2_4000_0000;
  localparam bit [31:0] MR_LENGTH_BYTES = 32'h4000_0000;
  localparam int MR_INDEX = 8'h31;
  localparam bit [31:0] RKEY = 32'h0000_0031;
  localparam int SEND_CQ = 0;
  localparam int RECV_CQ = 1;
  localparam bit [15:0] SPORT_0 = 16'hC101;
  localparam bit [15:0] SPORT_1 = 16'hC102;
  localparam byte unsigned GUARD = 8'hEE;
  localparam int GUARD_BYTES = 64;
  localparam int POLL_CYCLES = 500;

  tb_fw fw[2];
  tb_memory mem[2];
  tb_sys sys;
  tb_rng test_rng;

  // Firmware's QP settings and next send PSN, per engine
  tb_qp_cfg qp_cfg[2][int];
  bit [23:0] next_psn[2][int];
  bit [23:0] psn_start[2][int];
  int wr_next[2][int];

  // Messages posted and not yet checked
  int msg_engine[$];
  int msg_qp[$];
  int msg_index[$];
  bit [47:0] msg_src[$];
  bit [47:0] msg_dst[$];
  int msg_len[$];
  bit msg_imm[$];
  bit [31:0] msg_imm_value[$];
  bit [23:0] msg_last_psn[$];

  bit [47:0] next_src[2];
  bit [47:0] next_dst[2];

  // Every CQE firmware has taken, per engine and CQ
  tb_cqe got[2][NUM_CQ][$];

  // Set-up

  task automatic setup_engine(int engine, int cq_log2, bit arm_recv);
    bit [47:0] own_mac = engine == 0 ? MAC_A : MAC_B;
    bit [47:0] peer_mac = engine == 0 ? MAC_B : MAC_A;
    bit [31:0] own_ipv4 = engine == 0 ? IPV4_A : IPV4_B;
    bit [31:0] peer_ipv4 = engine == 0 ? IPV4_B : IPV4_A;
    bit [127:0] own_ipv6 = engine == 0 ? IPV6_A : IPV6_B;
    bit [127:0] peer_ipv6 = engine == 0 ? IPV6_B : IPV6_A;

    fw[engine].wait_clear_done();
    fw[engine].port_setup(own_mac, own_ipv4, own_ipv6, 1'b1);

    // Routes 0 and 1 reach the peer over IPv4, 2 and 3 over IPv6
    fw[engine].route_setup(0, peer_mac, {96'h0, peer_ipv4});
    fw[engine].route_setup(1, peer_mac, {96'h0, peer_ipv4});
    fw[engine].route_setup(2, peer_mac, peer_ipv6);
    fw[engine].route_setup(3, peer_mac, peer_ipv6);

    fw[engine].cq_setup(SEND_CQ, CQ_REGION + CQ_STRIDE * SEND_CQ, cq_log2,
                        MSI_REGION + 48'(64 * SEND_CQ), 1'b0);
    fw[engine].cq_setup(RECV_CQ, CQ_REGION + CQ_STRIDE * RECV_CQ, cq_log2,
                        MSI_REGION + 48'(64 * RECV_CQ), arm_recv);
    fw[engine].mr_setup(MR_INDEX, DST_REGION, MR_LENGTH_BYTES, 24'h0, 1'b1);
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      got[engine][cq].delete();
    end
    next_src[engine] = SRC_REGION;
    next_dst[1-engine] = DST_REGION + 48'h1000;
  endtask

  task automatic setup_pair(int cq_log2 = 10, bit arm_recv = 0);
    fork
      setup_engine(0, cq_log2, arm_recv);
      setup_engine(1, cq_log2, arm_recv);
    join
  endtask

  // PSNs start at different places per QP; QP 4 starts just below the wrap
  function automatic bit [23:0] first_psn(int engine, int qp);
    if (qp == 4) begin
      return 24'hFF_FFFA - 24'(engine);
    end
    return 24'((qp * 24'h01_0203 + engine * 24'h40_0000) & 24'hFF_FFFF);
  endfunction

  function automatic tb_qp_cfg make_cfg(int engine, int qp, int mtu_code, bit ipv6, int prio,
                                        bit gbn, int num_paths, int sq_log2, int rto_us,
                                        int retry_limit);
    tb_qp_cfg cfg = new();
    cfg.mtu_code = mtu_code;
    cfg.ipv6 = ipv6;
    cfg.prio = prio;
    cfg.gbn = gbn;
    cfg.num_paths = num_paths;
    cfg.sq_log2 = sq_log2;
    cfg.rto_us = rto_us;
    cfg.retry_limit = retry_limit;
    cfg.send_cq = SEND_CQ;
    cfg.recv_cq = RECV_CQ;
    cfg.dest_qp = qp;
    cfg.sq_base = SQ_REGION + SQ_STRIDE * 48'(qp);
    cfg.sport[0] = SPORT_0;
    cfg.sport[1] = SPORT_1;
    cfg.sport[2] = SPORT_0 + 2;
    cfg.sport[3] = SPORT_0 + 3;
    cfg.route[0] = ipv6 ? 2 : 0;
    cfg.route[1] = ipv6 ? 3 : 1;
    cfg.route[2] = ipv6 ? 2 : 0;
    cfg.route[3] = ipv6 ? 3 : 1;
    cfg.sq_psn = first_psn(engine, qp);
    cfg.rq_psn = first_psn(1 - engine, qp);
    return cfg;
  endfunction

  // Both ends of one QP, RESET to RTS
  task automatic connect(int qp, int mtu_code, bit ipv6, int prio = 0, bit gbn = 0,
                         int num_paths = 2, int sq_log2 = 8, int rto_us = 40,
                         int retry_limit = 3, bit [1:0] engines = 2'b11);
    for (int engine = 0; engine < 2; engine++) begin
      tb_qp_cfg cfg;
      int result;
      if (!engines[engine]) begin
        continue;
      end
      cfg = make_cfg(engine, qp, mtu_code, ipv6, prio, gbn, num_paths, sq_log2, rto_us,
                     retry_limit);
      fw[engine].qp_modify(qp, QPS_RTS, cfg, result);
      tb_env::check(result == MOD_OK, $sformatf("engine %s: QP %0d RESET to RTS gave result %0d",
                                                tb_env::engine_name(engine), qp, result));
      qp_cfg[engine][qp] = cfg;
      next_psn[engine][qp] = cfg.sq_psn;
      psn_start[engine][qp] = cfg.sq_psn;
      wr_next[engine][qp] = 0;
    end
  endtask

  task automatic post_recv_ok(int engine, int qp, int count);
    bit [1:0] resp;
    fw[engine].post_recv(qp, count, resp);
    tb_env::check(resp == RESP_OKAY, $sformatf("engine %s: receive post of %0d on QP %0d answered %0d",
                                               tb_env::engine_name(engine), count, qp, resp));
  endtask

  // Messages

  function automatic bit [47:0] round_up_4k(bit [47:0] value);
    return (value + 48'hFFF) & ~48'hFFF;
  endfunction

  // Source filled with random bytes, destination and a guard either side with a marker
  function automatic int add_message(int engine, int qp, int length, bit imm, bit [31:0] imm_value,
                                     bit [47:0] src = 0, bit [47:0] dst = 0);
    int mtu = qp_cfg[engine][qp].mtu_bytes();
    int packets = length == 0 ? 1 : (length + mtu - 1) / mtu;
    int receiver = 1 - engine;
    if (src == 0) begin
      src = next_src[engine];
      next_src[engine] = round_up_4k(src + 48'(length)) + 48'h1000;
    end
    if (dst == 0) begin
      dst = next_dst[receiver];
      next_dst[receiver] = round_up_4k(dst + 48'(length)) + 48'h1000;
    end
    mem[engine].fill_random(src, length, tb_env::seed ^ 64'(msg_src.size() * 7919 + 1));
    mem[receiver].fill(dst - GUARD_BYTES, length + 2 * GUARD_BYTES, GUARD);
    msg_engine.push_back(engine);
    msg_qp.push_back(qp);
    msg_index.push_back(wr_next[engine][qp]);
    wr_next[engine][qp]++;
    msg_src.push_back(src);
    msg_dst.push_back(dst);
    msg_len.push_back(length);
    msg_imm.push_back(imm);
    msg_imm_value.push_back(imm_value);
    msg_last_psn.push_back(next_psn[engine][qp] + 24'(packets - 1));
    next_psn[engine][qp] += 24'(packets);
    return msg_engine.size() - 1;
  endfunction

  function automatic tb_wqe message_wqe(int message);
    tb_wqe wqe = new();
    wqe.opcode = msg_imm[message] ? WR_WRITE_IMM : WR_WRITE;
    wqe.imm = msg_imm[message] ? msg_imm_value[message] : 0;
    wqe.local_addr = 64'(msg_src[message]);
    wqe.remote_addr = 64'(msg_dst[message]);
    wqe.rkey = RKEY;
    wqe.length = 32'(msg_len[message]);
    return wqe;
  endfunction

  // Posts messages of one QP with a single doorbell
  task automatic send_messages(int engine, int qp, int lengths[$], bit imms[$]);
    tb_wqe wqes[$];
    bit [1:0] resp;
    foreach (lengths[i]) begin
      int message = add_message(engine, qp, lengths[i], imms[i], 32'h5A00_0000 | 32'(msg_engine.size()));
      wqes.push_back(message_wqe(message));
    end
    fw[engine].post_wrs(qp, wqes, resp);
    tb_env::check(resp == RESP_OKAY, $sformatf("engine %s: doorbell of QP %0d answered %0d",
                                               tb_env::engine_name(engine), qp, resp));
  endtask

  task automatic send_one(int engine, int qp, int length, bit imm, bit [31:0] imm_value = 0);
    tb_wqe wqes[$];
    bit [1:0] resp;
    int message = add_message(engine, qp, length, imm, imm_value);
    wqes.push_back(message_wqe(message));
    fw[engine].post_wrs(qp, wqes, resp);
    tb_env::check(resp == RESP_OKAY, $sformatf("engine %s: doorbell of QP %0d answered %0d",
                                               tb_env::engine_name(engine), qp, resp));
  endtask

  // Completions

  task automatic poll_all();
    tb_cqe cqes[$];
    for (int engine = 0; engine < 2; engine++) begin
      for (int cq = 0; cq < 2; cq++) begin
        if (!tb_hooks::cq_valid[engine][cq]) begin
          continue;
        end
        fw[engine].cq_poll(cq, cqes);
        foreach (cqes[i]) begin
          got[engine][cq].push_back(cqes[i]);
        end
      end
    end
  endtask

  function automatic int expected_send_cqes(int engine);
    int count = 0;
    foreach (msg_engine[m]) begin
      if (msg_engine[m] == engine) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int expected_recv_cqes(int engine);
    int count = 0;
    foreach (msg_engine[m]) begin
      if (msg_engine[m] != engine && msg_imm[m]) begin
        count++;
      end
    end
    return count;
  endfunction

  // Polls until every posted message has its completions, or the time runs out
  task automatic wait_completions(real timeout_us, output bit complete);
    real deadline = sys.now_ns() + timeout_us * 1000.0;
    complete = 0;
    while (sys.now_ns() < deadline) begin
      poll_all();
      complete = 1;
      for (int engine = 0; engine < 2; engine++) begin
        if (got[engine][SEND_CQ].size() < expected_send_cqes(engine) ||
            got[engine][RECV_CQ].size() < expected_recv_cqes(engine)) begin
          complete = 0;
        end
      end
      if (complete) begin
        return;
      end
      sys.wait_cycles(POLL_CYCLES);
    end
  endtask

  function automatic void pick_cqes(int engine, int cq, int qp, output tb_cqe list[$]);
    list.delete();
    for (int i = 0; i < got[engine][cq].size(); i++) begin
      if (got[engine][cq][i].qp == qp) begin
        list.push_back(got[engine][cq][i]);
      end
    end
  endfunction

  task automatic wait_qp_cqes(int engine, int cq, int qp, int count, real timeout_us);
    real deadline = sys.now_ns() + timeout_us * 1000.0;
    tb_cqe list[$];
    pick_cqes(engine, cq, qp, list);
    while (sys.now_ns() < deadline && list.size() < count) begin
      sys.wait_cycles(POLL_CYCLES);
      poll_all();
      pick_cqes(engine, cq, qp, list);
    end
  endtask

  // Time at which the CQE of a receive completion was issued on the memory port, or -1
  function automatic realtime cqe_issue_time(int engine, int qp, bit [23:0] psn);
    bit [47:0] base = tb_hooks::cq_base[engine][RECV_CQ];
    bit [47:0] ring_end = base + (48'(CQE_BYTES) << tb_hooks::cq_log2[engine][RECV_CQ]) - 1;
    for (int w = 0; w < mem[engine].writes.size(); w++) begin
      tb_mem_write write = mem[engine].writes[w];
      byte unsigned value;
      if (!write.overlaps(base, ring_end)) begin
        continue;
      end
      for (bit [47:0] address = base; address <= ring_end; address += CQE_BYTES) begin
        if (write.byte_at(address, value)) begin
          byte unsigned bytes[$];
          tb_cqe cqe = new();
          for (int i = 0; i < CQE_BYTES; i++) begin
            void'(write.byte_at(address + 48'(i), value));
            bytes.push_back(value);
          end
          cqe.from_bytes(bytes);
          if (cqe.qp == qp && cqe.opcode == CQE_WRITE_IMM_RECV && cqe.psn == 32'(psn)) begin
            return write.aw_time;
          end
        end
      end
    end
    return -1;
  endfunction

  // Every data write of this and earlier messages of the QP has its response before the CQE
  task automatic check_cqe_after_data(int message);
    int receiver = 1 - msg_engine[message];
    realtime issued = cqe_issue_time(receiver, msg_qp[message], msg_last_psn[message]);
    int late = 0;
    tb_env::check(issued >= 0, $sformatf("no CQE write found for message %0d", message));
    if (issued < 0) begin
      return;
    end
    for (int m = 0; m <= message; m++) begin
      bit [47:0] low;
      bit [47:0] high;
      if (msg_engine[m] != msg_engine[message] || msg_qp[m] != msg_qp[message] || msg_len[m] == 0) begin
        continue;
      end
      low = msg_dst[m];
      high = msg_dst[m] + 48'(msg_len[m]) - 1;
      for (int w = 0; w < mem[receiver].writes.size(); w++) begin
        tb_mem_write write = mem[receiver].writes[w];
        if (write.overlaps(low, high) && (!write.done || write.b_time > issued)) begin
          late++;
        end
      end
    end
    tb_env::check(late == 0, $sformatf("QP %0d: %0d data writes answered after the CQE at %0t",
                                       msg_qp[message], late, issued));
  endtask

  function automatic void check_memory(int message);
    int receiver = 1 - msg_engine[message];
    bit [47:0] first_bad;
    int mismatches = mem[receiver].compare(msg_dst[message], mem[msg_engine[message]],
                                           msg_src[message], msg_len[message], first_bad);
    int guard_bad = 0;
    tb_env::check(mismatches == 0, $sformatf("QP %0d message %0d: %0d of %0d bytes differ, first at 0x%012h",
                                             msg_qp[message], message, mismatches,
                                             msg_len[message], first_bad));
    for (int i = 1; i <= GUARD_BYTES; i++) begin
      if (mem[receiver].read_byte(msg_dst[message] - 48'(i)) != GUARD ||
          mem[receiver].read_byte(msg_dst[message] + 48'(msg_len[message] - 1 + i)) != GUARD) begin
        guard_bad++;
      end
    end
    tb_env::check(guard_bad == 0, $sformatf("QP %0d message %0d: %0d bytes written outside the message",
                                            msg_qp[message], message, guard_bad));
  endfunction

  // The message's destination and guards still hold the marker
  function automatic void check_untouched(int message);
    int receiver = 1 - msg_engine[message];
    int touched = 0;
    for (int i = -GUARD_BYTES; i < msg_len[message] + GUARD_BYTES; i++) begin
      if (mem[receiver].read_byte(msg_dst[message] + 48'(i)) != GUARD) begin
        touched++;
      end
    end
    tb_env::check(touched == 0, $sformatf("QP %0d message %0d: %0d bytes placed that must not be",
                                          msg_qp[message], message, touched));
  endfunction

  // Completions of every message exactly once and in order, memory byte-exact
  task automatic check_all_delivered();
    for (int engine = 0; engine < 2; engine++) begin
      int receiver = 1 - engine;
      int qps[$];
      foreach (msg_engine[m]) begin
        int found[$];
        if (msg_engine[m] != engine) begin
          continue;
        end
        found = qps.find_index(x) with (x == msg_qp[m]);
        if (found.size() == 0) begin
          qps.push_back(msg_qp[m]);
        end
      end
      tb_env::check(got[engine][SEND_CQ].size() == expected_send_cqes(engine),
                    $sformatf("engine %s: %0d send CQEs, expected %0d", tb_env::engine_name(engine),
                              got[engine][SEND_CQ].size(), expected_send_cqes(engine)));
      tb_env::check(got[receiver][RECV_CQ].size() == expected_recv_cqes(receiver),
                    $sformatf("engine %s: %0d receive CQEs, expected %0d",
                              tb_env::engine_name(receiver), got[receiver][RECV_CQ].size(),
                              expected_recv_cqes(receiver)));
      foreach (qps[qp_at]) begin
        int qp = qps[qp_at];
        tb_cqe sends[$];
        tb_cqe recvs[$];
        int send_at = 0;
        int recv_at = 0;
        pick_cqes(engine, SEND_CQ, qp, sends);
        pick_cqes(receiver, RECV_CQ, qp, recvs);
        foreach (msg_engine[m]) begin
          if (msg_engine[m] != engine || msg_qp[m] != qp) begin
            continue;
          end
          check_memory(m);
          if (send_at < sends.size()) begin
            tb_cqe cqe = sends[send_at];
            tb_env::check(cqe.opcode == (msg_imm[m] ? CQE_WRITE_IMM_SENT : CQE_WRITE_SENT) &&
                          cqe.status == ST_OK && cqe.sq_index == 16'(msg_index[m]) &&
                          cqe.imm == 0 && cqe.byte_len == 0 && cqe.psn == 0 && cqe.reserved_clear,
                          $sformatf("engine %s QP %0d WR %0d: send CQE %s", tb_env::engine_name(engine),
                                    qp, msg_index[m], cqe.describe()));
          end else begin
            tb_env::error($sformatf("engine %s QP %0d WR %0d: no send CQE",
                                    tb_env::engine_name(engine), qp, msg_index[m]));
          end
          send_at++;
          if (msg_imm[m]) begin
            if (recv_at < recvs.size()) begin
              tb_cqe cqe = recvs[recv_at];
              tb_env::check(cqe.opcode == CQE_WRITE_IMM_RECV && cqe.status == ST_OK &&
                            cqe.imm == msg_imm_value[m] && cqe.byte_len == 32'(msg_len[m]) &&
                            cqe.psn == 32'(msg_last_psn[m]) && cqe.sq_index == 0 &&
                            cqe.reserved_clear,
                            $sformatf("engine %s QP %0d: receive CQE %s, expected imm 0x%08h len %0d psn %0d",
                                      tb_env::engine_name(receiver), qp, cqe.describe(),
                                      msg_imm_value[m], msg_len[m], msg_last_psn[m]));
              check_cqe_after_data(m);
            end else begin
              tb_env::error($sformatf("engine %s QP %0d: no receive CQE for imm 0x%08h",
                                      tb_env::engine_name(receiver), qp, msg_imm_value[m]));
            end
            recv_at++;
          end
        end
        tb_env::check(sends.size() == send_at, $sformatf("engine %s QP %0d: %0d send CQEs, expected %0d",
                                                        tb_env::engine_name(engine), qp, sends.size(),
                                                        send_at));
        tb_env::check(recvs.size() == recv_at, $sformatf("engine %s QP %0d: %0d receive CQEs, expected %0d",
                                                        tb_env::engine_name(receiver), qp, recvs.size(),
                                                        recv_at));
      end
    end
  endtask

  // Waits, then checks; a further quiet period shows that nothing completes twice
  task automatic finish_traffic(real timeout_us, real settle_us = 20.0);
    bit complete;
    wait_completions(timeout_us, complete);
    tb_env::check(complete, $sformatf("traffic did not complete within %0.1f us", timeout_us));
    sys.wait_cycles(int'(settle_us * 480.0));
    poll_all();
    check_all_delivered();
  endtask

  function automatic void clear_messages();
    msg_engine.delete();
    msg_qp.delete();
    msg_index.delete();
    msg_src.delete();
    msg_dst.delete();
    msg_len.delete();
    msg_imm.delete();
    msg_imm_value.delete();
    msg_last_psn.delete();
  endfunction

  task automatic expect_counter(int engine, int index, string relation, int value);
    bit [31:0] count;
    bit pass;
    fw[engine].counter_read(index, count);
    case (relation)
      "==": pass = count == 32'(value);
      ">=": pass = count >= 32'(value);
      default: pass = 0;
    endcase
    tb_env::check(pass, $sformatf("engine %s counter %0d is %0d, expected %s %0d",
                                  tb_env::engine_name(engine), index, count, relation, value));
  endtask

  // Data frames a QP sent, from the capture at the sender's MAC
  function automatic int data_frames(int engine, int qp, output tb_frame list[$]);
    list.delete();
    for (int i = 0; i < tb_env::frames[engine][TB_DIR_TX].size(); i++) begin
      tb_frame captured = tb_env::frames[engine][TB_DIR_TX][i];
      if (captured.is_data() && captured.dest_qp() == qp) begin
        list.push_back(captured);
      end
    end
    return list.size();
  endfunction

  // Completions of one QP on one CQ with the given opcode and status (-1 takes any)
  function automatic int count_cqes(int engine, int cq, int qp, int opcode, int status);
    int count = 0;
    for (int i = 0; i < got[engine][cq].size(); i++) begin
      tb_cqe cqe = got[engine][cq][i];
      if (cqe.qp == qp && (opcode < 0 || cqe.opcode == opcode) &&
          (status < 0 || cqe.status == status)) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic wait_for_cqes(int engine, int cq, int count, real timeout_us);
    real deadline = sys.now_ns() + timeout_us * 1000.0;
    while (sys.now_ns() < deadline && got[engine][cq].size() < count) begin
      poll_all();
      sys.wait_cycles(POLL_CYCLES);
    end
    poll_all();
  endtask

  // ERROR to RESET is refused until the flush is done, and from any state but ERROR
  task automatic expect_qp_in_error(int engine, int qp);
    int result = MOD_FLUSH_PENDING;
    int tries = 0;
    while (result == MOD_FLUSH_PENDING && tries < 200) begin
      fw[engine].qp_modify(qp, QPS_RESET, null, result);
      tries++;
      if (result == MOD_FLUSH_PENDING) begin
        sys.wait_cycles(1000);
      end
    end
    tb_env::check(result == MOD_OK, $sformatf("engine %s QP %0d: ERROR to RESET gave %0d",
                                              tb_env::engine_name(engine), qp, result));
  endtask

  // Tests

  task automatic test_e2e_one_qp();
    localparam int LENGTH = 1 << 20;
    tb_frame frames[$];
    int seen[int];
    realtime cqe_done;
    int msi_seen = 0;

    setup_pair(10, 1'b1);
    connect(17, MTU_4096, 1'b0);
    post_recv_ok(1, 17, 64);
    void'(add_message(0, 17, LENGTH, 1'b1, 32'h5A01, SRC_REGION, DST_REGION));
    begin
      tb_wqe wqes[$];
      bit [1:0] resp;
      wqes.push_back(message_wqe(0));
      fw[0].post_wrs(17, wqes, resp);
      tb_env::check(resp == RESP_OKAY, "doorbell refused");
    end
    finish_traffic(400.0);

    // Packets: 256 of 4,096 bytes, FIRST, MIDDLE and LAST_IMM with the immediate
    void'(data_frames(0, 17, frames));
    foreach (frames[i]) begin
      int offset = int'(frames[i].psn() - psn_start[0][17]);
      seen[offset] = 1;
      tb_env::check(frames[i].payload_len() == 4096 &&
                    frames[i].remote_addr() == DST_REGION + 48'(offset * 4096) &&
                    frames[i].rkey() == RKEY && frames[i].message_len() == LENGTH &&
                    frames[i].opcode() == (offset == 0 ? OP_WRITE_FIRST :
                                           offset == 255 ? OP_WRITE_LAST_IMM : OP_WRITE_MIDDLE) &&
                    frames[i].immediate() == (offset == 255 ? 32'h5A01 : 0),
                    $sformatf("data packet %s at offset %0d", frames[i].describe(), offset));
    end
    tb_env::check(seen.size() == 256, $sformatf("%0d distinct PSNs sent, expected 256", seen.size()));

    // MSI after the receive CQE on the armed CQ
    cqe_done = cqe_issue_time(1, 17, msg_last_psn[0]);
    for (int w = 0; w < mem[1].writes.size(); w++) begin
      byte unsigned value;
      tb_mem_write write = mem[1].writes[w];
      if (write.byte_at(MSI_REGION + 48'(64 * RECV_CQ), value)) begin
        msi_seen++;
        tb_env::check(value == RECV_CQ && write.aw_time > cqe_done,
                      $sformatf("MSI value %0d at %0t, CQE issued at %0t", value, write.aw_time,
                                cqe_done));
      end
    end
    tb_env::check(msi_seen == 1, $sformatf("%0d MSI writes, expected 1", msi_seen));
  endtask

  task automatic test_e2e_mtu();
    int qps[4] = '{1, 2, 3, 4};
    int mtus[4] = '{MTU_1024, MTU_4096, MTU_1024, MTU_4096};
    bit v6[4] = '{0, 0, 1, 1};

    setup_pair();
    for (int i = 0; i < 4; i++) begin
      connect(qps[i], mtus[i], v6[i]);
      post_recv_ok(1, qps[i], 8);
    end
    for (int i = 0; i < 4; i++) begin
      int mtu = 1024 << mtus[i];
      int lengths[$] = '{3 * mtu + 100, 2 * mtu + 1, 0, mtu};
      bit imms[$] = '{1'b0, 1'b1, 1'b1, 1'b1};
      send_messages(0, qps[i], lengths, imms);
    end
    finish_traffic(300.0);

    // Packet sizes, IP version and count, with no loss in the fabric
    for (int i = 0; i < 4; i++) begin
      tb_frame frames[$];
      int mtu = 1024 << mtus[i];
      int bad = 0;
      void'(data_frames(0, qps[i], frames));
      tb_env::check(frames.size() == 4 + 3 + 1 + 1,
                    $sformatf("QP %0d sent %0d data packets, expected 9", qps[i], frames.size()));
      foreach (frames[f]) begin
        if (frames[f].ipv6() != v6[i] || frames[f].payload_len() > mtu) begin
          bad++;
        end
      end
      tb_env::check(bad == 0, $sformatf("QP %0d: %0d packets with the wrong IP version or over the MTU",
                                        qps[i], bad));
    end
  endtask

  task automatic test_perf_64qp();
    localparam int QPS = 64;
    localparam int FIRST_QP = 100;
    localparam real TARGET_GBPS = 190.0;
    int per_wr = 16384;
    int wrs = 4;
    int jitter_pct;
    longint total = 0;
    longint sent = 0;
    realtime start_time = -1;
    realtime end_time = -1;
    real gbps;

    void'($value$plusargs("PERF_WR_BYTES=%d", per_wr));
    void'($value$plusargs("PERF_WRS=%d", wrs));
    mem[0].latency_mean_ns = 1000;
    mem[1].latency_mean_ns = 1000;
    if ($value$plusargs("MEM_JITTER_PCT=%d", jitter_pct)) begin
      mem[0].latency_jitter_pct = jitter_pct;
      mem[1].latency_jitter_pct = jitter_pct;
    end
    setup_pair(12);
    for (int q = 0; q < QPS; q++) begin
      connect(FIRST_QP + q, MTU_4096, 1'b0);
      post_recv_ok(1, FIRST_QP + q, wrs);
    end
    for (int q = 0; q < QPS; q++) begin
      int lengths[$];
      bit imms[$];
      for (int w = 0; w < wrs; w++) begin
        lengths.push_back(per_wr);
        imms.push_back(1'b1);
      end
      send_messages(0, FIRST_QP + q, lengths, imms);
    end
    finish_traffic(2000.0, 10.0);

    // Steady window: from 10 to 90 percent of the payload leaving engine A
    total = 64'(QPS) * 64'(wrs) * 64'(per_wr);
    for (int i = 0; i < tb_env::frames[0][TB_DIR_TX].size(); i++) begin
      tb_frame captured = tb_env::frames[0][TB_DIR_TX][i];
      if (!captured.is_data()) begin
        continue;
      end
      sent += captured.payload_len();
      if (start_time < 0 && sent >= total / 10) begin
        start_time = captured.t_end;
        sent = 0;
      end else if (start_time >= 0 && end_time < 0 && sent >= total * 8 / 10) begin
        end_time = captured.t_end;
        break;
      end
    end
    if (start_time < 0 || end_time <= start_time) begin
      tb_env::error("throughput window not reached");
      return;
    end
    gbps = real'(sent) * 8.0 / ((end_time - start_time) / 1000.0);
    $display("PERF payload_gbps=%0.1f target=%0.0f", gbps, TARGET_GBPS);
    tb_env::check(gbps >= TARGET_GBPS, $sformatf("payload rate %0.1f Gb/s under the target %0.0f",
                                                 gbps, TARGET_GBPS));
  endtask

  task automatic test_backpressure();
    for (int engine = 0; engine < 2; engine++) begin
      mem[engine].ready_pct = '{40, 50, 40};
      mem[engine].rvalid_pct = 60;
      mem[engine].bvalid_pct = 60;
      mem[engine].latency_mean_ns = 300;
      tb_env::mac[engine].tx_ready_pct = 50;
    end
    setup_pair();
    connect(5, MTU_4096, 1'b0);
    connect(6, MTU_1024, 1'b1);
    connect(7, MTU_2048, 1'b0);
    for (int qp = 5; qp <= 7; qp++) begin
      post_recv_ok(0, qp, 8);
      post_recv_ok(1, qp, 8);
    end
    for (int qp = 5; qp <= 7; qp++) begin
      for (int engine = 0; engine < 2; engine++) begin
        int lengths[$];
        bit imms[$];
        for (int w = 0; w < 3; w++) begin
          lengths.push_back(int'(test_rng.range(1, 20000)));
          imms.push_back(w != 1);
        end
        send_messages(engine, qp, lengths, imms);
      end
    end
    finish_traffic(600.0);
  endtask

  task automatic test_xoff();
    localparam int PAUSED_PRIO = 3;
    localparam int OTHER_PRIO = 5;
    tb_mac_ctrl mac = tb_env::mac[0];
    int busy_pauses = 0;
    int others_in_pause = 0;
    bit complete = 0;

    setup_pair();
    connect(8, MTU_4096, 1'b0, PAUSED_PRIO);
    connect(9, MTU_4096, 1'b0, OTHER_PRIO);
    post_recv_ok(1, 8, 4);
    post_recv_ok(1, 9, 4);
    send_one(0, 8, 256 * 1024, 1'b1, 32'h0800);
    send_one(0, 9, 256 * 1024, 1'b1, 32'h0900);

    // Pauses of random length while both QPs send
    while (!complete) begin
      int paused_count = mac.frames_started[PAUSED_PRIO];
      int others_count;
      sys.wait_cycles(int'(test_rng.range(50, 400)));
      if (mac.frames_started[PAUSED_PRIO] > paused_count) begin
        busy_pauses++;
      end
      mac.pause(PAUSED_PRIO);
      others_count = mac.frames_started[OTHER_PRIO];
      sys.wait_cycles(int'(test_rng.range(100, 600)));
      if (mac.frames_started[OTHER_PRIO] > others_count) begin
        others_in_pause++;
      end
      mac.resume(PAUSED_PRIO);
      poll_all();
      complete = got[0][SEND_CQ].size() >= 2 && got[1][RECV_CQ].size() >= 2;
      if (sys.now_ns() > 400_000.0) begin
        break;
      end
    end
    tb_env::check(busy_pauses > 0, "no pause fell in the middle of traffic");
    tb_env::check(others_in_pause > 0, "the unpaused priority sent nothing during any pause");
    tb_env::check(mac.xoff_violations == 0,
                  $sformatf("%0d frames started after the pause reaction time", mac.xoff_violations));
    finish_traffic(100.0);
  endtask

  // The first access after reset: the address handshake at the first edge after it is driven
  task automatic first_cycle_access(int engine);
    bit [31:0] data;
    bit [1:0] resp;
    fw[engine].reg_read(REG_ID, data, resp);
    tb_env::check(fw[engine].last_address_wait == 1 && data == ID_VALUE && resp == RESP_OKAY,
                  $sformatf("engine %s: first read after reset took %0d cycles, ID 0x%08h resp %0d",
                            tb_env::engine_name(engine), fw[engine].last_address_wait, data, resp));
  endtask

  task automatic first_cycle_write(int engine);
    bit [1:0] resp;
    bit [31:0] data;
    fw[engine].reg_write(REG_DSCP, 32'h2E, resp);
    tb_env::check(fw[engine].last_address_wait == 1 && resp == RESP_OKAY,
                  $sformatf("engine %s: first write after reset took %0d cycles, resp %0d",
                            tb_env::engine_name(engine), fw[engine].last_address_wait, resp));
    fw[engine].read_ok(REG_DSCP, data);
    tb_env::check(data == 32'h2E, $sformatf("engine %s: DSCP reads 0x%08h after the first write",
                                            tb_env::engine_name(engine), data));
  endtask

  task automatic test_reset_mid_traffic();
    setup_pair();
    connect(17, MTU_4096, 1'b0);
    post_recv_ok(1, 17, 8);
    send_one(0, 17, 1 << 20, 1'b1, 32'h1717);
    sys.wait_cycles(8000);
    tb_env::check(tb_env::frames[0][TB_DIR_TX].size() > 0, "no traffic before the reset");

    sys.reset(2'b11, 1'b1, 20);
    fork
      first_cycle_access(0);
      first_cycle_write(1);
    join

    // Both engines start over; old frames still in the fabric meet QPs in RESET
    fw[0].forget();
    fw[1].forget();
    clear_messages();
    setup_pair();
    connect(18, MTU_4096, 1'b0);
    post_recv_ok(1, 18, 8);
    post_recv_ok(0, 18, 8);
    send_one(0, 18, 256 * 1024, 1'b1, 32'h1818);
    send_one(1, 18, 64 * 1024, 1'b1, 32'h1819);
    finish_traffic(300.0);
  endtask

  task automatic test_quiesce();
    bit idle;
    int reads_seen;
    int writes_seen;

    setup_pair();
    connect(17, MTU_4096, 1'b0);
    connect(18, MTU_4096, 1'b0);
    post_recv_ok(1, 17, 8);
    post_recv_ok(0, 18, 8);
    send_one(0, 17, 1 << 20, 1'b1, 32'h1717);
    send_one(1, 18, 256 * 1024, 1'b1, 32'h1818);
    sys.wait_cycles(6000);

    fw[0].write_ok(REG_CTRL, CTRL_ENABLE | CTRL_QUIESCE | CTRL_PACE_200G);
    fw[0].wait_idle(200_000, idle);
    tb_env::check(idle, "engine A never reported idle under quiesce");
    tb_env::check(mem[0].writes_outstanding == 0 &&
                  mem[0].reads_outstanding[0] + mem[0].reads_outstanding[1] == 0,
                  $sformatf("idle with %0d writes and %0d reads outstanding",
                            mem[0].writes_outstanding,
                            mem[0].reads_outstanding[0] + mem[0].reads_outstanding[1]));

    // Quiesced: no new memory traffic, though frames keep arriving from B
    reads_seen = mem[0].reads.size();
    writes_seen = mem[0].writes.size();
    sys.wait_cycles(4000);
    tb_env::check(mem[0].reads.size() == reads_seen && mem[0].writes.size() == writes_seen,
                  $sformatf("quiesced engine issued %0d reads and %0d writes",
                            mem[0].reads.size() - reads_seen, mem[0].writes.size() - writes_seen));

    // Engine A alone; its memory keeps running
    sys.reset(2'b01, 1'b0, 20);
    first_cycle_access(0);
    fw[0].forget();
    clear_messages();
    setup_engine(0, 10, 1'b0);
    connect(20, MTU_4096, 1'b0);
    post_recv_ok(1, 20, 4);
    send_one(0, 20, 64 * 1024, 1'b1, 32'h2020);
    wait_qp_cqes(0, SEND_CQ, 20, 1, 200.0);
    wait_qp_cqes(1, RECV_CQ, 20, 1, 50.0);
    sys.wait_cycles(5000);
    poll_all();

    // B still completes the old traffic's remains or flushes them; only QP 20 is judged here
    begin
      tb_cqe sends[$];
      tb_cqe recvs[$];
      pick_cqes(0, SEND_CQ, 20, sends);
      pick_cqes(1, RECV_CQ, 20, recvs);
      tb_env::check(sends.size() == 1 && sends[0].status == ST_OK &&
                    sends[0].opcode == CQE_WRITE_IMM_SENT,
                    $sformatf("QP 20: %0d send CQEs after the reset of A", sends.size()));
      tb_env::check(recvs.size() == 1 && recvs[0].status == ST_OK && recvs[0].imm == 32'h2020 &&
                    recvs[0].byte_len == 64 * 1024,
                    $sformatf("QP 20: %0d receive CQEs after the reset of A", recvs.size()));
      check_memory(0);
    end
  endtask

  // ACKs that reach a quiesced engine are dropped and counted as buffer full,
  // and the engine starts no memory transfer after STATUS.idle read 1. Once
  // quiesce is cleared the WR completes once, through its resend.
  task automatic test_quiesce_ack();
    bit idle;
    int reads_seen;
    int writes_seen;
    int released;
    bit [31:0] status;

    setup_pair();
    connect(23, MTU_4096, 1'b0);
    post_recv_ok(1, 23, 4);
    tb_env::fabric.hold_qp[1][23] = 1'b1;
    send_one(0, 23, 1024, 1'b1, 32'h2323);

    // B has the write, and its ACKs are held
    wait_qp_cqes(1, RECV_CQ, 23, 1, 50.0);
    sys.wait_cycles(12000);
    tb_env::check(tb_env::fabric.held[1].size() != 0, "no ACK of QP 23 held");

    fw[0].write_ok(REG_CTRL, CTRL_ENABLE | CTRL_QUIESCE | CTRL_PACE_200G);
    fw[0].wait_idle(200_000, idle);
    tb_env::check(idle, "engine A never reported idle under quiesce");
    reads_seen = mem[0].reads.size();
    writes_seen = mem[0].writes.size();

    // The held ACKs arrive under quiesce
    tb_env::fabric.hold_qp[1].delete(23);
    released = tb_env::fabric.release_held(1, $realtime);
    sys.wait_cycles(4000);
    tb_env::check(mem[0].reads.size() == reads_seen && mem[0].writes.size() == writes_seen,
                  $sformatf("after idle the quiesced engine issued %0d reads and %0d writes",
                            mem[0].reads.size() - reads_seen, mem[0].writes.size() - writes_seen));
    fw[0].read_ok(REG_STATUS, status);
    tb_env::check(status[0], $sformatf("STATUS 0x%0h after the ACK under quiesce", status));
    expect_counter(0, CNT_RX_DROP_FULL, ">=", released);

    // Resumed: the resend is acknowledged and the WR completes once
    fw[0].write_ok(REG_CTRL, CTRL_ENABLE | CTRL_PACE_200G);
    wait_qp_cqes(0, SEND_CQ, 23, 1, 400.0);
    sys.wait_cycles(5000);
    poll_all();
    begin
      tb_cqe sends[$];
      tb_cqe recvs[$];
      pick_cqes(0, SEND_CQ, 23, sends);
      pick_cqes(1, RECV_CQ, 23, recvs);
      tb_env::check(sends.size() == 1 && sends[0].status == ST_OK,
                    $sformatf("QP 23: %0d send CQEs after quiesce", sends.size()));
      tb_env::check(recvs.size() == 1 && recvs[0].imm == 32'h2323,
                    $sformatf("QP 23: %0d receive CQEs", recvs.size()));
    end
  endtask

  task automatic test_bad_key();
    tb_wqe wqes[$];
    bit [1:0] resp;
    int message;
    tb_frame naks = null;

    setup_pair();
    connect(17, MTU_4096, 1'b0);
    post_recv_ok(1, 17, 8);
    message = add_message(0, 17, 8192, 1'b1, 32'hBAD0);
    wqes.push_back(message_wqe(message));
    wqes[0].rkey = 32'h0000_0131;
    fw[0].post_wrs(17, wqes, resp);
    tb_env::check(resp == RESP_OKAY, "doorbell refused");

    wait_for_cqes(0, SEND_CQ, 1, 200.0);
    wait_for_cqes(0, RECV_CQ, 1, 50.0);
    wait_for_cqes(1, RECV_CQ, 1, 50.0);
    sys.wait_cycles(10_000);
    poll_all();

    tb_env::check(count_cqes(0, SEND_CQ, 17, CQE_WRITE_IMM_SENT, ST_REMOTE_ACCESS_ERR) == 1 &&
                  got[0][SEND_CQ].size() == 1,
                  $sformatf("sender: %0d send CQEs, expected one with status 3",
                            got[0][SEND_CQ].size()));
    tb_env::check(count_cqes(0, RECV_CQ, 17, CQE_QP_ERROR, -1) == 1,
                  "sender: no single QP error CQE");
    tb_env::check(count_cqes(1, RECV_CQ, 17, CQE_QP_ERROR, -1) == 1,
                  "responder: no single QP error CQE");
    tb_env::check(count_cqes(1, RECV_CQ, 17, CQE_WRITE_IMM_RECV, ST_OK) == 0,
                  "responder completed a write with a bad key");
    check_untouched(message);
    for (int i = 0; i < tb_env::frames[1][TB_DIR_TX].size(); i++) begin
      tb_frame captured = tb_env::frames[1][TB_DIR_TX][i];
      if (captured.opcode() == OP_NAK && captured.syndrome() == 2) begin
        naks = captured;
      end
    end
    tb_env::check(naks != null, "responder sent no remote access NAK");
    expect_counter(1, CNT_NAK_SENT, ">=", 1);
    expect_counter(1, CNT_QP_ERROR, "==", 1);
    expect_counter(0, CNT_QP_ERROR, "==", 1);
    expect_qp_in_error(0, 17);
    expect_qp_in_error(1, 17);
  endtask

  task automatic test_crc_error();
    setup_pair();
    connect(17, MTU_4096, 1'b0);
    post_recv_ok(1, 17, 8);
    tb_env::fabric.corrupt_next[0] = 1;
    send_one(0, 17, 64 * 1024, 1'b1, 32'hC4C0);
    finish_traffic(300.0);
    tb_env::check(tb_env::fabric.corrupted[0] == 1, "the fabric corrupted no frame");
    expect_counter(1, CNT_RX_DROP_CRC, "==", 1);
  endtask

  task automatic test_rx_buffer_full();
    // Slow placement at B fills its receive buffer; the sender recovers the drops
    mem[1].ready_pct = '{100, 8, 100};
    mem[1].latency_mean_ns = 2000;
    setup_pair();
    connect(21, MTU_4096, 1'b0, 0, 0, 2, 8, 20);
    connect(22, MTU_4096, 1'b0, 0, 0, 2, 8, 20);
    post_recv_ok(1, 21, 4);
    post_recv_ok(1, 22, 4);
    send_one(0, 21, 128 * 1024, 1'b1, 32'h2121);
    send_one(0, 22, 128 * 1024, 1'b1, 32'h2222);
    finish_traffic(1500.0);
    expect_counter(1, CNT_RX_DROP_FULL, ">=", 1);
  endtask

  task automatic test_cq_full();
    bit [1:0] resp;
    bit [31:0] data;
    int result;
    int message_five;
    tb_cqe cqes[$];
    real deadline;

    // Four-entry CQs on A; B's receive CQ is also four entries
    fork
      setup_engine(0, 2, 1'b0);
      setup_engine(1, 2, 1'b0);
    join
    connect(17, MTU_4096, 1'b0);
    begin
      int lengths[$] = '{4096, 4096, 4096, 4096};
      bit imms[$] = '{0, 0, 0, 0};
      send_messages(0, 17, lengths, imms);
    end
    message_five = add_message(0, 17, 4096, 1'b0, 0);
    fw[0].write_wqe(17, message_wqe(message_five));
    fw[0].doorbell(17, resp);
    tb_env::check(resp == RESP_SLVERR, $sformatf("doorbell past the CQ answered %0d", resp));
    expect_counter(0, CNT_DB_REFUSED, "==", 1);

    // Wait for the four completions without consuming them
    deadline = sys.now_ns() + 100_000.0;
    while (sys.now_ns() < deadline &&
           mem[0].read_byte(fw[0].cq_base[SEND_CQ] + 48'(3 * CQE_BYTES + 31)) == 0) begin
      sys.wait_cycles(POLL_CYCLES);
    end
    sys.wait_cycles(10_000);
    fw[0].doorbell(17, resp);
    tb_env::check(resp == RESP_SLVERR, "doorbell on a full CQ was taken");
    expect_counter(0, CNT_DB_REFUSED, "==", 2);
    begin
      tb_frame frames[$];
      tb_env::check(data_frames(0, 17, frames) == 4,
                    $sformatf("%0d data packets sent, expected 4", frames.size()));
    end
    check_untouched(message_five);

    // Consuming returns the space and the same doorbell is taken
    fw[0].cq_poll(SEND_CQ, cqes);
    foreach (cqes[i]) begin
      got[0][SEND_CQ].push_back(cqes[i]);
    end
    tb_env::check(cqes.size() == 4, $sformatf("%0d CQEs before the retry, expected 4", cqes.size()));
    fw[0].doorbell(17, resp);
    tb_env::check(resp == RESP_OKAY, $sformatf("doorbell after consuming answered %0d", resp));

    // A ring-size overrun is refused too
    fw[0].reg_write(REG_SQ_DOORBELL + 20'(4 * 17), 32'(fw[0].sq_written[17] + 16'd300), resp);
    tb_env::check(resp == RESP_SLVERR, "doorbell beyond the ring size was taken");

    // Receive CQ of B: one entry for the QP error, three posts fit, the fourth does not
    post_recv_ok(1, 17, 3);
    fw[1].post_recv(17, 1, resp);
    tb_env::check(resp == RESP_SLVERR, "receive post past the CQ was taken");
    expect_counter(1, CNT_DB_REFUSED, "==", 1);
    begin
      tb_qp_cfg cfg = make_cfg(1, 23, MTU_4096, 1'b0, 0, 0, 1, 8, 40, 3);
      fw[1].qp_modify(23, QPS_RTS, cfg, result);
      tb_env::check(result == MOD_CQ_FULL, $sformatf("QP on a full receive CQ gave %0d", result));
    end
    finish_traffic(100.0);
  endtask

  task automatic test_slverr_read();
    int bad_payload;
    int flushed;
    int bad_wqe;
    int good;
    tb_wqe wqes[$];
    bit [1:0] resp;

    setup_pair();
    connect(17, MTU_4096, 1'b0);
    connect(18, MTU_4096, 1'b0);
    connect(19, MTU_4096, 1'b0);
    post_recv_ok(1, 17, 4);
    post_recv_ok(1, 18, 4);
    post_recv_ok(1, 19, 4);

    bad_payload = add_message(0, 17, 16384, 1'b1, 32'h1701);
    flushed = add_message(0, 17, 4096, 1'b1, 32'h1702);
    mem[0].slverr_add_range(msg_src[bad_payload], msg_src[bad_payload] + 48'(msg_len[bad_payload] - 1),
                            1'b0);
    wqes.push_back(message_wqe(bad_payload));
    wqes.push_back(message_wqe(flushed));
    fw[0].post_wrs(17, wqes, resp);

    bad_wqe = add_message(0, 18, 4096, 1'b1, 32'h1801);
    mem[0].slverr_add_range(qp_cfg[0][18].sq_base, qp_cfg[0][18].sq_base + 48'(WQE_BYTES - 1), 1'b0);
    wqes.delete();
    wqes.push_back(message_wqe(bad_wqe));
    fw[0].post_wrs(18, wqes, resp);

    good = add_message(0, 19, 65536, 1'b1, 32'h1901);
    wqes.delete();
    wqes.push_back(message_wqe(good));
    fw[0].post_wrs(19, wqes, resp);

    wait_for_cqes(0, SEND_CQ, 4, 300.0);
    wait_for_cqes(1, RECV_CQ, 1, 100.0);
    sys.wait_cycles(10_000);
    poll_all();
    begin
      tb_cqe list[$];
      pick_cqes(0, SEND_CQ, 17, list);
      tb_env::check(list.size() == 2 && list[0].status == ST_LOCAL_READ_ERR && list[0].sq_index == 0 &&
                    list[1].status == ST_FLUSHED && list[1].sq_index == 1,
                    $sformatf("QP 17: %0d send CQEs, expected status 1 then 6", list.size()));
      pick_cqes(0, SEND_CQ, 18, list);
      tb_env::check(list.size() == 1 && list[0].status == ST_LOCAL_READ_ERR,
                    $sformatf("QP 18: %0d send CQEs, expected one with status 1", list.size()));
      pick_cqes(0, SEND_CQ, 19, list);
      tb_env::check(list.size() == 1 && list[0].status == ST_OK,
                    $sformatf("QP 19: %0d send CQEs, expected one good", list.size()));
      pick_cqes(1, RECV_CQ, 19, list);
      tb_env::check(list.size() == 1 && list[0].status == ST_OK && list[0].imm == 32'h1901,
                    $sformatf("QP 19: %0d receive CQEs, expected one good", list.size()));
    end
    tb_env::check(count_cqes(0, RECV_CQ, 17, CQE_QP_ERROR, -1) == 1, "QP 17: no single QP error CQE");
    tb_env::check(count_cqes(0, RECV_CQ, 18, CQE_QP_ERROR, -1) == 1, "QP 18: no single QP error CQE");
    tb_env::check(count_cqes(0, RECV_CQ, 19, -1, -1) == 0, "QP 19 got an error CQE");
    // The flushed WR may have been on the wire before the failed read came back, so only the
    // WR whose WQE could not be read is sure to have placed nothing
    check_untouched(bad_wqe);
    check_memory(good);
    expect_counter(0, CNT_QP_ERROR, "==", 2);
  endtask

  task automatic test_slverr_write();
    int failing;
    int later;
    tb_cqe list[$];

    setup_pair();
    connect(17, MTU_4096, 1'b0);
    connect(19, MTU_4096, 1'b0);
    post_recv_ok(1, 17, 4);
    post_recv_ok(1, 19, 4);
    failing = add_message(0, 17, 65536, 1'b1, 32'h1701);
    later = add_message(0, 17, 4096, 1'b1, 32'h1702);
    begin
      tb_wqe wqes[$];
      bit [1:0] resp;
      wqes.push_back(message_wqe(failing));
      wqes.push_back(message_wqe(later));
      fw[0].post_wrs(17, wqes, resp);
    end
    // The third packet's placement fails
    mem[1].slverr_add_range(msg_dst[failing] + 48'(2 * 4096), msg_dst[failing] + 48'(3 * 4096 - 1), 1'b1);
    send_one(0, 19, 32768, 1'b1, 32'h1901);

    wait_for_cqes(0, SEND_CQ, 3, 300.0);
    sys.wait_cycles(20_000);
    poll_all();

    pick_cqes(0, SEND_CQ, 17, list);
    tb_env::check(list.size() == 2 && list[0].status == ST_REMOTE_OP_ERR && list[0].sq_index == 0 &&
                  list[1].status == ST_FLUSHED && list[1].sq_index == 1,
                  $sformatf("QP 17: %0d send CQEs, expected status 4 then 6", list.size()));
    tb_env::check(count_cqes(1, RECV_CQ, 17, CQE_QP_ERROR, -1) == 1,
                  "responder: no single QP error CQE");
    tb_env::check(count_cqes(1, RECV_CQ, 17, -1, ST_OK) == 0,
                  "responder reported a completion of the failed QP as successful");
    tb_env::check(count_cqes(0, RECV_CQ, 17, CQE_QP_ERROR, -1) == 1, "sender: no single QP error CQE");
    pick_cqes(1, RECV_CQ, 19, list);
    tb_env::check(list.size() == 1 && list[0].status == ST_OK && list[0].imm == 32'h1901,
                  "QP 19 did not complete beside the failed QP");
    check_memory(2);
    expect_counter(1, CNT_NAK_SENT, ">=", 1);
    expect_counter(1, CNT_QP_ERROR, "==", 1);
  endtask

  // Dispatch

  initial begin
    repeat (24) @(posedge i_clk);
    fw[0] = tb_env::fw[0];
    fw[1] = tb_env::fw[1];
    mem[0] = tb_env::mem[0];
    mem[1] = tb_env::mem[1];
    sys = tb_env::sys;
    test_rng = new(tb_env::seed ^ 64'h7E57);
    $display("test %s, seed 0x%016h", tb_env::test_name, tb_env::seed);
    case (tb_env::test_name)
      "e2e_one_qp": test_e2e_one_qp();
      "e2e_mtu": test_e2e_mtu();
      "perf_64qp": test_perf_64qp();
      "backpressure": test_backpressure();
      "xoff": test_xoff();
      "reset_mid_traffic": test_reset_mid_traffic();
      "quiesce": test_quiesce();
      "quiesce_ack": test_quiesce_ack();
      "bad_key": test_bad_key();
      "crc_error": test_crc_error();
      "rx_buffer_full": test_rx_buffer_full();
      "cq_full": test_cq_full();
      "slverr_read": test_slverr_read();
      "slverr_write": test_slverr_write();
      default: begin
        bit known;
        tsh_tests_ref_pkg::tsh_ref_tests::run(tb_env::test_name, known);
        tsh_tests_cases_pkg::tsh_case_tests::run(tb_env::test_name, known);
        tsh_tests_cover_pkg::tsh_cover_tests::run(tb_env::test_name, known);
        tsh_tests_sched_pkg::tsh_sched_tests::run(tb_env::test_name, known);
        tsh_tests_pipe_pkg::tsh_pipe_tests::run(tb_env::test_name, known);
        tsh_tests_scale_pkg::tsh_scale_tests::run(tb_env::test_name, known);
        tsh_tests_recovery_pkg::tsh_recovery_tests::run(tb_env::test_name, known);
        tsh_tests_edges_pkg::tsh_edge_tests::run(tb_env::test_name, known);
        tsh_tests_imm_pkg::tsh_imm_tests::run(tb_env::test_name, known);
        tsh_tests_flow_pkg::tsh_flow_tests::run(tb_env::test_name, known);
        tsh_tests_ports_pkg::tsh_port_tests::run(tb_env::test_name, known);
        tsh_tests_rnr_pkg::tsh_rnr_tests::run(tb_env::test_name, known);
        tsh_tests_ackload_pkg::tsh_ackload_tests::run(tb_env::test_name, known);
        tsh_tests_dbload_pkg::tsh_dbload_tests::run(tb_env::test_name, known);
        if (!known) begin
          tb_env::error($sformatf("unknown test '%s'", tb_env::test_name));
        end
      end
    endcase
    tb_env::finish();
  end
endmodule
