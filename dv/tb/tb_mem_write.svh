// One write burst on a memory port, with the times of its three phases
class tb_mem_write;
  int id;
  bit [47:0] addr;
  int beats;
  bit [511:0] data[$];
  bit [63:0] strb[$];
  realtime aw_time;
  realtime w_time;
  realtime b_time;
  bit [1:0] resp;
  bit slverr_injected;
  bit completion;
  bit done;

  function int byte_count();
    int count = 0;
    foreach (strb[i]) begin
      count += $countones(strb[i]);
    end
    return count;
  endfunction

  function bit overlaps(bit [47:0] low, bit [47:0] high);
    bit [47:0] last = addr + 48'(beats * BEAT_BYTES) - 1;
    return addr <= high && last >= low;
  endfunction

  // Data byte at an address inside the burst, when its strobe is set
  function bit byte_at(bit [47:0] address, output byte unsigned value);
    int beat;
    int lane;
    if (address < addr || address >= addr + 48'(beats * BEAT_BYTES)) begin
      return 0;
    end
    beat = int'((address - addr) >> 6);
    lane = int'(address[5:0]);
    if (beat >= strb.size() || !strb[beat][lane]) begin
      return 0;
    end
    value = data[beat][lane*8+:8];
    return 1;
  endfunction
endclass
