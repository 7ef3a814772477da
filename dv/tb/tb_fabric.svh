// Network between the two MACs. Direction 0 carries frames from engine A to B, direction 1 from
// B to A. The path of a frame is the path index in its transport header flags (bits 7:6), which
// data packets and the ACKs they cause share, so a dead path silences both directions.
class tb_fabric;
  realtime delay_ns[2][4];
  int drop_ppm[2];
  bit drop_data_only = 1;
  int burst_ppm[2];
  int burst_len[2];
  int dup_ppm[2];
  int ecn_ppm[2];
  bit ecn_by_pin;
  int corrupt_next[2];
  int mac_error_next[2];
  bit dead_path[4];
  int drop_next_data[2];

  // Data frames from one UDP source port are marked from one time up to another
  int ecn_window_sport = -1;
  realtime ecn_window_from;
  realtime ecn_window_until;
  tb_frame_filter filters[$];

  // Control frames of the QPs in hold_qp wait in held, per direction, until released
  bit hold_qp[2][int];
  tb_frame held[2][$];

  tb_rng drop_rng[2];
  tb_rng burst_rng[2];
  tb_rng dup_rng[2];
  tb_rng ecn_rng[2];
  tb_rng corrupt_rng[2];

  tb_frame queue[2][$];
  realtime due[2][$];
  int burst_left[2];

  int sent[2];
  int dropped_random[2];
  int dropped_burst[2];
  int dropped_dead[2];
  int dropped_directed[2];
  int duplicated[2];
  int marked[2];
  int marked_in_window[2];
  int corrupted[2];
  int delivered[2];

  function new(bit [63:0] seed);
    for (int d = 0; d < 2; d++) begin
      drop_rng[d] = new(seed ^ (64'h1000 + 64'(d)));
      burst_rng[d] = new(seed ^ (64'h2000 + 64'(d)));
      dup_rng[d] = new(seed ^ (64'h3000 + 64'(d)));
      ecn_rng[d] = new(seed ^ (64'h4000 + 64'(d)));
      corrupt_rng[d] = new(seed ^ (64'h5000 + 64'(d)));
      burst_len[d] = 4;
      for (int p = 0; p < 4; p++) begin
        delay_ns[d][p] = 1000.0;
      end
    end
  endfunction

  function void set_delay(int direction, realtime one_way_ns);
    for (int p = 0; p < 4; p++) begin
      delay_ns[direction][p] = one_way_ns;
    end
  endfunction

  function int dropped(int direction);
    return dropped_random[direction] + dropped_burst[direction] + dropped_dead[direction] +
           dropped_directed[direction];
  endfunction

  function void mark_sport(int sport, realtime from, realtime stop);
    ecn_window_sport = sport;
    ecn_window_from = from;
    ecn_window_until = stop;
  endfunction

  function bit in_ecn_window(tb_frame item, realtime now);
    return ecn_window_sport >= 0 && item.is_data() && int'(item.udp_sport()) == ecn_window_sport &&
           now >= ecn_window_from && now < ecn_window_until;
  endfunction

  function void insert(int direction, tb_frame item, realtime when);
    int position = due[direction].size();
    while (position > 0 && due[direction][position-1] > when) begin
      position--;
    end
    queue[direction].insert(position, item);
    due[direction].insert(position, when);
  endfunction

  function void push(int direction, tb_frame sent_frame, realtime now);
    tb_frame item;
    bit lossy = !drop_data_only || sent_frame.is_data();
    realtime when = now + delay_ns[direction][sent_frame.path()] * 1000.0;

    sent[direction]++;
    foreach (filters[i]) begin
      if (filters[i].drop(direction, sent_frame)) begin
        dropped_directed[direction]++;
        return;
      end
    end
    if (dead_path[sent_frame.path()]) begin
      dropped_dead[direction]++;
      return;
    end
    if (sent_frame.is_data() && drop_next_data[direction] > 0) begin
      drop_next_data[direction]--;
      dropped_directed[direction]++;
      return;
    end
    if (lossy && burst_left[direction] > 0) begin
      burst_left[direction]--;
      dropped_burst[direction]++;
      return;
    end
    if (lossy && burst_rng[direction].chance_ppm(burst_ppm[direction])) begin
      burst_left[direction] = burst_len[direction] - 1;
      dropped_burst[direction]++;
      return;
    end
    if (lossy && drop_rng[direction].chance_ppm(drop_ppm[direction])) begin
      dropped_random[direction]++;
      return;
    end

    item = sent_frame.copy();
    item.dir = TB_DIR_RX;
    item.engine = 1 - direction;
    if (ecn_rng[direction].chance_ppm(ecn_ppm[direction]) || in_ecn_window(item, now)) begin
      if (in_ecn_window(item, now)) begin
        marked_in_window[direction]++;
      end
      if (ecn_by_pin) begin
        item.ecn_pin = 1'b1;
      end else begin
        item.set_ecn_ce();
      end
      marked[direction]++;
    end
    if (!item.is_data() && item.has_transport() && hold_qp[direction].exists(item.dest_qp())) begin
      held[direction].push_back(item);
      return;
    end

    // Corrupt one byte after the UDP header, so only the transport CRC catches it
    if (corrupt_next[direction] > 0 && item.is_data() && item.has_transport()) begin
      int first = item.transport_offset() + TRANSPORT_HEADER_BYTES;
      int position = (item.payload_len() > 0)
                     ? int'(corrupt_rng[direction].range(first, first + item.payload_len() - 1))
                     : item.transport_offset() + 10;
      item.data[position] = item.data[position] ^ 8'h5A;
      item.corrupted = 1'b1;
      corrupt_next[direction]--;
      corrupted[direction]++;
    end
    if (mac_error_next[direction] > 0) begin
      item.tuser = 1'b1;
      mac_error_next[direction]--;
    end
    insert(direction, item, when);

    if (dup_rng[direction].chance_ppm(dup_ppm[direction])) begin
      tb_frame twin = item.copy();
      twin.duplicate = 1'b1;
      duplicated[direction]++;
      insert(direction, twin, when + 100_000.0);
    end
  endfunction

  // Next frame due on a direction, or null; frames on a path that died in flight are dropped
  function tb_frame pop(int direction, realtime now);
    tb_frame item;
    while (due[direction].size() > 0 && due[direction][0] <= now) begin
      item = queue[direction].pop_front();
      void'(due[direction].pop_front());
      if (dead_path[item.path()]) begin
        dropped_dead[direction]++;
        continue;
      end
      delivered[direction]++;
      return item;
    end
    return null;
  endfunction

  // Held frames leave in the order they were held, gap_ns apart from now, and again in
  // each further round as duplicates
  function int release_held(int direction, realtime now, realtime gap_ns = 0, int rounds = 1);
    int count = held[direction].size();
    for (int round = 0; round < rounds; round++) begin
      foreach (held[direction][i]) begin
        tb_frame item = held[direction][i];
        if (round > 0) begin
          item = item.copy();
          item.duplicate = 1'b1;
          duplicated[direction]++;
        end
        insert(direction, item, now + gap_ns * 1000.0 * (round * count + i));
      end
    end
    held[direction].delete();
    return count;
  endfunction

  function int in_flight(int direction);
    return queue[direction].size();
  endfunction
endclass
