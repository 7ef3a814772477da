// libpcap writer (nanosecond timestamps, LINKTYPE_ETHERNET, frames stored without FCS)
class tb_pcap;
  int fd;
  string path;
  int frames;

  function bit open(string file_path);
    path = file_path;
    fd = $fopen(file_path, "wb");
    if (fd == 0) begin
      return 0;
    end
    put32(32'hA1B2_3C4D);
    put16(16'd2);
    put16(16'd4);
    put32(0);
    put32(0);
    put32(32'd65535);
    put32(32'd1);
    return 1;
  endfunction

  // Little-endian fields, byte by byte, so no simulator's %u byte order matters
  function void put16(bit [15:0] value);
    $fwrite(fd, "%c%c", value[7:0], value[15:8]);
  endfunction

  function void put32(bit [31:0] value);
    $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
  endfunction

  function void write(tb_frame captured);
    longint unsigned time_ns;
    if (fd == 0) begin
      return;
    end
    time_ns = longint'(captured.t_start / 1000.0);
    put32(32'(time_ns / 1_000_000_000));
    put32(32'(time_ns % 1_000_000_000));
    put32(32'(captured.data.size()));
    put32(32'(captured.data.size()));
    foreach (captured.data[i]) begin
      $fwrite(fd, "%c", captured.data[i]);
    end
    frames++;
  endfunction

  function void close();
    if (fd != 0) begin
      $fclose(fd);
      fd = 0;
    end
  endfunction
endclass
