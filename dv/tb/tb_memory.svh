// Host memory behind one engine: sparse storage, timing settings and the access logs
class tb_memory;
  int engine;
  bit [511:0] lines[bit [41:0]];

  // Timing and backpressure; 100 percent means no backpressure
  int latency_mean_ns = 100;
  int latency_jitter_pct = 50;
  int ready_pct[3] = '{100, 100, 100};
  int rvalid_pct = 100;
  int bvalid_pct = 100;

  // Error injection
  bit [47:0] slverr_low[$];
  bit [47:0] slverr_high[$];
  bit slverr_is_write[$];
  bit [47:0] late_error_low[$];
  bit [47:0] late_error_high[$];
  realtime late_error_from[$];
  int slverr_read_ppm;
  int slverr_write_ppm;

  tb_rng rng;
  bit keep_log = 1;
  tb_mem_write writes[$];
  tb_mem_read reads[$];

  // Outstanding transactions, kept by the port model
  int reads_outstanding[4];
  int writes_outstanding;
  int placement_writes_outstanding;
  int cqe_bursts_outstanding;
  int msi_writes_outstanding;
  int slverr_reads;
  int slverr_writes;

  function new(int engine_index, bit [63:0] seed);
    engine = engine_index;
    rng = new(seed);
  endfunction

  function byte unsigned read_byte(bit [47:0] address);
    bit [41:0] key = address[47:6];
    if (!lines.exists(key)) begin
      return 8'h00;
    end
    return lines[key][address[5:0]*8+:8];
  endfunction

  function void write_byte(bit [47:0] address, byte unsigned value);
    bit [41:0] key = address[47:6];
    bit [511:0] line = lines.exists(key) ? lines[key] : '0;
    line[address[5:0]*8+:8] = value;
    lines[key] = line;
  endfunction

  function bit [511:0] read_line(bit [47:0] address);
    bit [41:0] key = address[47:6];
    return lines.exists(key) ? lines[key] : '0;
  endfunction

  function void write_line(bit [47:0] address, bit [511:0] data, bit [63:0] strb);
    bit [41:0] key = address[47:6];
    bit [511:0] line = lines.exists(key) ? lines[key] : '0;
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (strb[lane]) begin
        line[lane*8+:8] = data[lane*8+:8];
      end
    end
    lines[key] = line;
  endfunction

  function void read_bytes(bit [47:0] address, int count, ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < count; i++) begin
      bytes.push_back(read_byte(address + 48'(i)));
    end
  endfunction

  function void write_bytes(bit [47:0] address, byte unsigned bytes[$]);
    foreach (bytes[i]) begin
      write_byte(address + 48'(i), bytes[i]);
    end
  endfunction

  // Whole lines are written at once, the ragged ends byte by byte
  function void fill(bit [47:0] address, int count, byte unsigned value);
    int i = 0;
    bit [511:0] line = {BEAT_BYTES{value}};
    while (i < count) begin
      bit [47:0] at = address + 48'(i);
      if (at[5:0] == 0 && count - i >= BEAT_BYTES) begin
        lines[at[47:6]] = line;
        i += BEAT_BYTES;
      end else begin
        write_byte(at, value);
        i++;
      end
    end
  endfunction

  function void fill_random(bit [47:0] address, int count, bit [63:0] seed);
    tb_rng fill_rng = new(seed);
    int i = 0;
    while (i < count) begin
      bit [47:0] at = address + 48'(i);
      if (at[5:0] == 0 && count - i >= BEAT_BYTES) begin
        bit [511:0] line;
        for (int word = 0; word < 16; word++) begin
          line[word*32+:32] = fill_rng.next();
        end
        lines[at[47:6]] = line;
        i += BEAT_BYTES;
      end else begin
        bit [31:0] word = fill_rng.next();
        write_byte(at, word[7:0]);
        i++;
      end
    end
  endfunction

  // Count of bytes in [a, a + count) that differ from [b, b + count) of another memory
  function int compare(bit [47:0] address, tb_memory other, bit [47:0] other_address, int count,
                       output bit [47:0] first_bad);
    int mismatches = 0;
    for (int i = 0; i < count; i++) begin
      if (read_byte(address + 48'(i)) != other.read_byte(other_address + 48'(i))) begin
        if (mismatches == 0) begin
          first_bad = address + 48'(i);
        end
        mismatches++;
      end
    end
    return mismatches;
  endfunction

  function void slverr_add_range(bit [47:0] low, bit [47:0] high, bit is_write);
    slverr_low.push_back(low);
    slverr_high.push_back(high);
    slverr_is_write.push_back(is_write);
  endfunction

  // Reads of a range answered from a time on fail, as when firmware has unmapped a buffer
  // that a read already in flight still names
  function void late_error_add(bit [47:0] low, bit [47:0] high, realtime from);
    late_error_low.push_back(low);
    late_error_high.push_back(high);
    late_error_from.push_back(from);
  endfunction

  function bit late_error_for(bit [47:0] address, int beats, realtime now);
    bit [47:0] last = address + 48'(beats * BEAT_BYTES) - 1;
    foreach (late_error_low[i]) begin
      if (now >= late_error_from[i] && address <= late_error_high[i] && last >= late_error_low[i]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function void slverr_clear();
    slverr_low.delete();
    slverr_high.delete();
    slverr_is_write.delete();
    late_error_low.delete();
    late_error_high.delete();
    late_error_from.delete();
    slverr_read_ppm = 0;
    slverr_write_ppm = 0;
  endfunction

  function bit slverr_for(bit [47:0] address, int beats, bit is_write);
    if (slverr_in_range(address, beats, is_write)) begin
      return 1;
    end
    return rng.chance_ppm(is_write ? slverr_write_ppm : slverr_read_ppm);
  endfunction

  function bit slverr_in_range(bit [47:0] address, int beats, bit is_write);
    bit [47:0] last = address + 48'(beats * BEAT_BYTES) - 1;
    foreach (slverr_low[i]) begin
      if (slverr_is_write[i] == is_write && address <= slverr_high[i] && last >= slverr_low[i]) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // Latency drawn evenly within the mean plus or minus the jitter (50% by default)
  function realtime draw_latency();
    int mean_ps = latency_mean_ns * 1000;
    int spread_ps = mean_ps / 100 * latency_jitter_pct;
    return realtime'(rng.range(mean_ps - spread_ps, mean_ps + spread_ps));
  endfunction
endclass
